// Result and completion writes: result bursts, completion records, overflow and slot release.
module srg_qmgr_writer
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
  import srg_qmgr_writer_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type result_t = srg_pkg::result_t,
    parameter type out_req_t = srg_pkg::out_req_t,
    parameter type cmd_t = srg_qmgr_writer_pkg::writer_cmd_t
) (
    input logic clk_i,
    input logic rst_ni,

    input window_t   [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input ring_cfg_t [CFG.num_partitions-1:0]                      ring_cfg_i,
    input logic      [CFG.num_partitions-1:0]                      part_reset_i,
    input ring_idx_t [CFG.num_partitions-1:0]                      cq_tail_i,
    input logic      [CFG.num_partitions-1:0]                      divert_i,

    // JOB RECORDS
    input logic     rec_valid_i,
    input part_id_t rec_part_i,
    input job_idx_t rec_job_i,
    // verilator lint_off UNUSEDSIGNAL
    // The writer keeps the fields of the record that the completion needs.
    input job_rec_t rec_i,
    // verilator lint_on UNUSEDSIGNAL

    // SOURCES
    input  logic     result_valid_i,
    output logic     result_ready_o,
    input  result_t  result_i,
    input  logic     end_valid_i,
    output logic     end_ready_o,
    input  part_id_t end_part_i,
    input  job_idx_t end_job_i,
    input  status_e  end_status_i,

    // OUTCOME
    output retire_t                               retire_o,
    output key_use_t                              key_done_o,
    output key_install_t                          key_install_o,
    output logic                                  ovf_push_valid_o,
    input  logic                                  ovf_push_ready_i,
    output ovf_push_t                             ovf_push_o,
    output logic         [CFG.num_partitions-1:0] busy_o,
    output logic         [CFG.num_partitions-1:0] cpl_busy_o,

    // OUTPUT SLOTS
    output out_req_t   slot_read_o,
    output core_id_t   slot_read_core_o,
    output logic       slot_read_slot_o,
    input  host_word_t slot_read_data_i,
    output logic       slot_release_valid_o,
    output core_id_t   slot_release_core_o,
    output logic       slot_release_slot_o,

    // AXI WRITE CHANNELS
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i
);

  localparam int unsigned PartW = clog2_min1(CFG.num_partitions);
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned Entries = WRITER_ENTRIES;
  localparam int unsigned InfoRamDepth = NumParts * JOB_SLOTS;
  localparam int unsigned InfoRamAddrW = clog2_min1(InfoRamDepth);
  localparam int unsigned CplCountW = 3;
  localparam axi_addr_t CplLast = axi_addr_t'(CPL_BYTES) - 1'b1;

  typedef writer_idx_t entry_idx_t;

  typedef struct packed {
    tag_t      tag;
    opcode_e   opcode;
    axi_addr_t dst;
    words_t    words;
    axi_addr_t dst1;        // s of a signature, as long as r and after it in the slot
    logic      has_dst1;
    logic      key_use;
    logic      key_write;
    slot_id_t  key_slot;
    size_bits_t size_bits;
  } info_t;

  typedef struct packed {
    logic       valid;
    logic       loaded;
    part_id_t   part;
    job_idx_t   job;
    logic       from_guard;
    core_id_t   core;
    logic       slot;
    logic       has_data;
    status_e    status;
    result_code_e result;
    cost_t      charged;
    info_t      info;
    logic [2:0] issued;        // data bursts issued
    logic [2:0] done;          // data bursts answered
    logic       data_done;     // no more data bursts
    logic       write_error;
    logic       window_error;
    logic       cpl_sent;      // record handed to the bus
    logic       cpl_bus;       // record went out as a burst
    logic       cpl_done;      // record answered, diverted or dropped
    logic       cpl_error;
    status_e    cpl_cause;
    logic       diverted;
    logic       dropped;
  } entry_t;

  entry_t     [Entries-1:0] entry_q;
  entry_idx_t               tail_q;
  entry_idx_t               data_ptr_q;
  entry_idx_t               cpl_ptr_q;
  entry_idx_t               head_q;
  logic                     ready_q;

  // verilator lint_off UNUSEDSIGNAL
  // Both functions read only the fields that go into the record.
  function automatic status_e record_status(entry_t e);
    status_e status;
    if (e.window_error) status = ST_WINDOW;
    else if (e.write_error) status = ST_WRITE_ERROR;
    else status = e.status;
    return status;
  endfunction

  function automatic cpl_t record(entry_t e);
    cpl_t r;
    r = '0;
    r.tag = e.info.tag;
    r.status = record_status(e);
    r.opcode = e.info.opcode;
    r.result = e.result;
    r.charged = e.charged;
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // JOB INFO
  logic                     info_re;
  logic  [InfoRamAddrW-1:0] info_raddr;
  info_t                    info_rdata;
  info_t                    info_wdata;

  assign info_wdata = '{
          tag: rec_i.tag,
          opcode: rec_i.opcode,
          dst: rec_i.dst0,
          words: rec_i.dst0_words,
          dst1: rec_i.dst1,
          has_dst1: rec_i.dst1_words != '0,
          key_use: rec_i.key_use,
          key_write: rec_i.key_write,
          key_slot: rec_i.key_slot,
          size_bits: rec_i.size_bits
      };

  srg_ram_1r1w #(
      .DEPTH(InfoRamDepth),
      .WIDTH($bits(info_t))
  ) u_info_ram (
      .clk_i  (clk_i),
      .re_i   (info_re),
      .raddr_i(info_raddr),
      .rdata_o(info_rdata),
      .we_i   (rec_valid_i),
      .waddr_i(InfoRamAddrW'({rec_part_i, rec_job_i})),
      .wdata_i(info_wdata)
  );

  // ACCEPT
  logic       full;
  logic       info_pending_q;
  entry_idx_t info_idx_q;
  logic       prefer_guard_q;
  logic       accept_ok;
  logic       take_guard;
  logic       take_end;

  assign full = entry_q[tail_q].valid;
  assign accept_ok = ready_q && !full && !info_pending_q;
  assign take_guard = accept_ok && result_valid_i && (prefer_guard_q || !end_valid_i);
  assign take_end = accept_ok && end_valid_i && !take_guard;
  assign result_ready_o = take_guard;
  assign end_ready_o = take_end;
  assign info_re = take_guard || take_end;
  assign info_raddr = take_guard ? InfoRamAddrW'({result_i.part, job_idx_t'(result_i.job_id)})
                                 : InfoRamAddrW'({end_part_i, end_job_i});

  // DATA BURSTS
  // verilator lint_off UNUSEDSIGNAL
  // The burst and record stages each read a few fields of their entry.
  entry_t          data_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic            data_active_q;
  logic            data_second_q;  // the bursts go to the second buffer
  axi_addr_t       data_addr_q;
  words_t          data_words_q;
  logic      [6:0] data_slot_word_q;
  logic      [9:0] to_boundary;
  words_t          beats;
  axi_addr_t       data_last;
  logic            data_window_ok;
  logic            data_wants;
  logic            data_needed;

  assign data_entry = entry_q[data_ptr_q];
  assign data_wants = data_entry.valid && data_entry.loaded && !data_entry.data_done;
  assign data_needed = data_entry.from_guard && data_entry.has_data && data_entry.status == ST_OK
      && !data_entry.dropped && !part_reset_i[PartW'(data_entry.part)]
      && data_entry.info.words != '0;

  always_comb begin
    to_boundary = 10'((13'(PAGE_BYTES) - 13'(data_addr_q[11:0])) >> 3);
    if (to_boundary > 10'(MAX_BURST_BEATS)) to_boundary = 10'(MAX_BURST_BEATS);
    beats = (10'(data_words_q) < to_boundary) ? data_words_q : words_t'(to_boundary);
    data_last = data_addr_q + (axi_addr_t'(beats) << 3) - 1'b1;
  end

  srg_qmgr_window #(
      .NUM_WINDOWS(CFG.num_windows)
  ) u_data_window (
      .windows_i(windows_i[data_entry.part]),
      .first_i  (data_addr_q),
      .last_i   (data_last),
      .write_i  (1'b1),
      .allowed_o(data_window_ok)
  );

  // COMPLETION RECORDS
  logic      [NumParts-1:0][CplCountW-1:0] cpl_count_q;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                                  cpl_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    cpl_wants;
  ring_idx_t                               cpl_index;
  axi_addr_t                               cpl_addr;
  logic                                    cpl_window_ok;

  assign cpl_entry = entry_q[cpl_ptr_q];
  assign cpl_wants = cpl_entry.valid && cpl_entry.loaded && cpl_entry.data_done
      && !cpl_entry.cpl_sent && (cpl_entry.done == cpl_entry.issued);

  always_comb begin
    cpl_index = (cq_tail_i[cpl_entry.part] + ring_idx_t'(cpl_count_q[cpl_entry.part]))
        & ring_idx_t'((13'd1 << ring_cfg_i[cpl_entry.part].cq_log2) - 13'd1);
    cpl_addr = {ring_cfg_i[cpl_entry.part].cq_base[AXI_ADDR_W-1:4], 4'd0}
        + (axi_addr_t'(cpl_index) << 4);
  end

  srg_qmgr_window #(
      .NUM_WINDOWS(CFG.num_windows)
  ) u_cpl_window (
      .windows_i(windows_i[cpl_entry.part]),
      .first_i  (cpl_addr),
      .last_i   (cpl_addr + CplLast),
      .write_i  (1'b1),
      .allowed_o(cpl_window_ok)
  );

  // COMMANDS
  logic cmd_room;
  logic cpl_push;
  logic data_push;
  cmd_t push_cmd;
  logic cpl_skip;
  logic data_skip;

  // the record takes the queue ahead of result bursts
  assign cpl_skip = cpl_wants && (cpl_entry.dropped || part_reset_i[PartW'(cpl_entry.part)]
      || divert_i[PartW'(cpl_entry.part)] || !cpl_window_ok);
  assign cpl_push = cpl_wants && !cpl_skip && cmd_room;
  assign data_skip = data_wants && (!data_active_q ? !data_needed
      : (part_reset_i[PartW'(data_entry.part)] || !data_window_ok));
  assign data_push = data_wants && data_active_q && !data_skip && cmd_room && !cpl_push;

  always_comb begin
    push_cmd = '0;
    if (cpl_push) begin
      push_cmd.cpl  = 1'b1;
      push_cmd.idx  = cpl_ptr_q;
      push_cmd.part = cpl_entry.part;
      push_cmd.addr = cpl_addr;
      push_cmd.len  = 8'(CPL_WORDS - 1);
    end else begin
      push_cmd.cpl = 1'b0;
      push_cmd.idx = data_ptr_q;
      push_cmd.part = data_entry.part;
      push_cmd.addr = data_addr_q;
      push_cmd.len = 8'(beats - 1'b1);
      push_cmd.slot_word = data_slot_word_q;
      push_cmd.core = data_entry.core;
      push_cmd.slot = data_entry.slot;
    end
  end

  // BURST ENGINE
  entry_idx_t record_idx;
  cpl_t       cur_record;
  logic       drop;
  logic       drop_cpl;
  entry_idx_t drop_idx;
  logic       answer;
  logic       answer_cpl;
  entry_idx_t answer_idx;
  logic       answer_error;

  assign cur_record = record(entry_q[record_idx]);

  srg_qmgr_writer_burst #(
      .CFG      (CFG),
      .cmd_t    (cmd_t),
      .out_req_t(out_req_t)
  ) u_burst (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_q),
      .windows_i       (windows_i),
      .part_reset_i    (part_reset_i),
      .push_i          (cpl_push || data_push),
      .push_cmd_i      (push_cmd),
      .room_o          (cmd_room),
      .record_idx_o    (record_idx),
      .record_i        (cur_record),
      .drop_o          (drop),
      .drop_cpl_o      (drop_cpl),
      .drop_idx_o      (drop_idx),
      .answer_o        (answer),
      .answer_cpl_o    (answer_cpl),
      .answer_idx_o    (answer_idx),
      .answer_error_o  (answer_error),
      .slot_read_o     (slot_read_o),
      .slot_read_core_o(slot_read_core_o),
      .slot_read_slot_o(slot_read_slot_o),
      .slot_read_data_i(slot_read_data_i),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bresp_i   (m_axi_bresp_i)
  );

  // RETIRE
  entry_t       head_entry;
  logic         head_ready;
  retire_kind_e head_kind;
  logic         retire;

  assign head_entry = entry_q[head_q];
  assign head_ready = head_entry.valid && head_entry.cpl_done;

  always_comb begin
    if (head_entry.dropped || part_reset_i[PartW'(head_entry.part)]) head_kind = RETIRE_DROP;
    else if (head_entry.diverted || head_entry.cpl_error || divert_i[PartW'(head_entry.part)]) begin
      head_kind = RETIRE_OVERFLOW;
    end else head_kind = RETIRE_RING;
  end

  assign ovf_push_valid_o = head_ready && head_kind == RETIRE_OVERFLOW;
  assign ovf_push_o = '{part: head_entry.part, record: record(head_entry)};
  assign retire = head_ready && (head_kind != RETIRE_OVERFLOW || ovf_push_ready_i);

  always_comb begin
    retire_o = '{
        valid: retire,
        part: head_entry.part,
        job: head_entry.job,
        kind: head_kind,
        status: record_status(head_entry),
        failed: head_entry.cpl_error,
        cause: head_entry.cpl_cause
    };
  end

  // Jobs of a reset partition give nothing back here, the key store clears their claims.
  assign key_done_o = '{
          valid: retire && head_kind != RETIRE_DROP
              && (head_entry.info.key_use || head_entry.info.key_write),
          slot: head_entry.info.key_slot,
          claim: head_entry.info.key_write ? KEY_CLAIM_WRITE : KEY_CLAIM_USE
      };
  // A successful import makes its record valid once its completion has left. An ECC job's size
  // names its curve.
  logic   ecc_import;
  curve_e import_curve;

  assign ecc_import = head_entry.info.opcode == OP_ECC_IMPORT;
  assign import_curve = bits_curve(head_entry.info.size_bits);
  assign key_install_o = '{
          valid:
          retire
          &&
          head_kind
          !=
          RETIRE_DROP
          &&
          record_status
          (
              head_entry
          ) ==
          ST_OK
          && (
          head_entry.info.opcode == OP_RSA_IMPORT || ecc_import
          ),
          part: head_entry.part,
          slot: head_entry.info.key_slot,
          kind: ecc_import ? curve_key_kind(import_curve) : KEY_KIND_RSA,
          length:
          ecc_import
          ?
          ecc_record_slots(import_curve)
          :
          rsa_record_slots
          (
              head_entry.info.size_bits
          )
      };

  assign slot_release_valid_o = retire && head_entry.from_guard && head_entry.has_data;
  assign slot_release_core_o = head_entry.core;
  assign slot_release_slot_o = head_entry.slot;

  // QUEUE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      tail_q <= '0;
      data_ptr_q <= '0;
      cpl_ptr_q <= '0;
      head_q <= '0;
      ready_q <= 1'b0;
      info_pending_q <= 1'b0;
      info_idx_q <= '0;
      prefer_guard_q <= 1'b1;
      data_active_q <= 1'b0;
      data_second_q <= 1'b0;
      data_addr_q <= '0;
      data_words_q <= '0;
      data_slot_word_q <= '0;
      cpl_count_q <= '0;
    end else begin
      ready_q <= 1'b1;

      // accept
      info_pending_q <= take_guard || take_end;
      if (take_guard || take_end) begin
        entry_t e;
        e = '0;
        e.valid = 1'b1;
        if (take_guard) begin
          e.part = result_i.part;
          e.job = job_idx_t'(result_i.job_id);
          e.from_guard = 1'b1;
          e.core = result_i.core;
          e.slot = result_i.slot;
          e.has_data = result_i.has_data;
          e.status = result_i.status;
          e.result = result_i.result;
          e.charged = result_i.charged;
        end else begin
          e.part = end_part_i;
          e.job = end_job_i;
          e.status = end_status_i;
        end
        e.dropped = part_reset_i[PartW'(e.part)];
        entry_q[tail_q] <= e;
        info_idx_q <= tail_q;
        tail_q <= tail_q + 1'b1;
        prefer_guard_q <= !take_guard;
      end
      if (info_pending_q) begin
        entry_q[info_idx_q].loaded <= 1'b1;
        entry_q[info_idx_q].info   <= info_rdata;
      end

      // data bursts
      if (data_wants) begin
        if (!data_active_q) begin
          if (data_skip) begin
            entry_q[data_ptr_q].data_done <= 1'b1;
            data_ptr_q <= data_ptr_q + 1'b1;
          end else begin
            data_active_q <= 1'b1;
            data_second_q <= 1'b0;
            data_addr_q <= data_entry.info.dst;
            data_words_q <= data_entry.info.words;
            data_slot_word_q <= '0;
          end
        end else if (data_skip) begin
          entry_q[data_ptr_q].data_done <= 1'b1;
          if (!part_reset_i[PartW'(data_entry.part)]) entry_q[data_ptr_q].window_error <= 1'b1;
          data_ptr_q <= data_ptr_q + 1'b1;
          data_active_q <= 1'b0;
        end else if (data_push) begin
          data_addr_q <= data_addr_q + (axi_addr_t'(beats) << 3);
          data_words_q <= data_words_q - beats;
          data_slot_word_q <= data_slot_word_q + 7'(beats);
          if (data_words_q == beats) begin
            if (!data_second_q && data_entry.info.has_dst1) begin
              data_second_q <= 1'b1;
              data_addr_q   <= data_entry.info.dst1;
              data_words_q  <= data_entry.info.words;
            end else begin
              entry_q[data_ptr_q].data_done <= 1'b1;
              data_ptr_q <= data_ptr_q + 1'b1;
              data_active_q <= 1'b0;
            end
          end
        end
      end
      if (data_push) begin
        entry_q[data_ptr_q].issued <= data_entry.issued + 1'b1;
      end

      // completion record
      if (cpl_wants && (cpl_skip || cpl_push)) begin
        entry_q[cpl_ptr_q].cpl_sent <= 1'b1;
        entry_q[cpl_ptr_q].cpl_bus <= cpl_push;
        cpl_ptr_q <= cpl_ptr_q + 1'b1;
        if (cpl_skip) begin
          entry_q[cpl_ptr_q].cpl_done <= 1'b1;
          if (cpl_entry.dropped || part_reset_i[PartW'(cpl_entry.part)]) begin
            entry_q[cpl_ptr_q].dropped <= 1'b1;
          end else if (divert_i[PartW'(cpl_entry.part)]) begin
            entry_q[cpl_ptr_q].diverted <= 1'b1;
          end else begin
            entry_q[cpl_ptr_q].cpl_error <= 1'b1;
            entry_q[cpl_ptr_q].cpl_cause <= ST_WINDOW;
          end
        end
      end

      // answered bursts, a dropped one included
      for (int i = 0; i < Entries; i++) begin
        logic dropped_burst;
        logic answered_burst;
        dropped_burst  = drop && !drop_cpl && drop_idx == entry_idx_t'(i);
        answered_burst = answer && !answer_cpl && answer_idx == entry_idx_t'(i);
        if (dropped_burst || answered_burst) begin
          entry_q[i].done <= entry_q[i].done + 3'(dropped_burst) + 3'(answered_burst);
        end
      end

      if (drop && drop_cpl) begin
        entry_q[drop_idx].cpl_done <= 1'b1;
        entry_q[drop_idx].dropped  <= 1'b1;
      end

      // write responses
      if (answer) begin
        if (answer_cpl) begin
          entry_q[answer_idx].cpl_done <= 1'b1;
          if (answer_error) begin
            entry_q[answer_idx].cpl_error <= 1'b1;
            entry_q[answer_idx].cpl_cause <= ST_WRITE_ERROR;
          end
        end else if (answer_error) begin
          entry_q[answer_idx].write_error <= 1'b1;
        end
      end

      // records on the bus, per partition
      for (int p = 0; p < NumParts; p++) begin
        logic inc;
        logic dec;
        inc = cpl_push && cpl_entry.part == part_id_t'(p);
        dec = retire && head_entry.cpl_bus && head_entry.part == part_id_t'(p);
        cpl_count_q[p] <= cpl_count_q[p] + CplCountW'(inc) - CplCountW'(dec);
      end

      // retire
      if (retire) begin
        entry_q[head_q].valid <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_comb begin
    busy_o = '0;
    cpl_busy_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (entry_q[i].valid) busy_o[PartW'(entry_q[i].part)] = 1'b1;
    end
    for (int p = 0; p < NumParts; p++) cpl_busy_o[p] = (cpl_count_q[p] != '0);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_record_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_push |-> cpl_entry.done == cpl_entry.issued && cpl_entry.data_done);

  a_release_after_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_release_valid_o |-> head_entry.done == head_entry.issued);

  a_dst1_as_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_i && rec_i.dst1_words != '0 |-> rec_i.dst1_words == rec_i.dst0_words);
`endif

endmodule
