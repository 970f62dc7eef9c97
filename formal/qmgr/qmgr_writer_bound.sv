// Stage proof of the writer: results and ended jobs are taken, bursts issued and jobs retired in bounds.
module qmgr_writer_bound
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
  import srg_qmgr_writer_pkg::*;
(
    input logic                            clk_i,
    input ring_idx_t  [1:0]                cq_tail_i,
    input logic       [1:0]                divert_i,
    input logic                            rec_valid_i,
    input part_id_t                        rec_part_i,
    input job_idx_t                        rec_job_i,
    input job_rec_t                        rec_i,
    input logic       [1:0][JOB_SLOTS-1:0] run_i,             // the scheduler takes a job
    input logic       [1:0][JOB_SLOTS-1:0] end_i,             // a job ends on chip
    input status_e                         end_status_i,
    input logic                            result_valid_i,
    input result_t                         result_i,
    input logic                            ovf_push_ready_i,
    input host_word_t                      slot_read_data_i,
    input logic                            m_axi_awready_i,
    input logic                            m_axi_wready_i,
    input logic                            m_axi_bvalid_i,
    input logic       [1:0]                m_axi_bresp_i
);

  localparam int unsigned NumParts = 2;
  localparam int unsigned NumWindows = 4;
  localparam srg_cfg_t CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: NumParts,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: NumWindows
  };
  localparam int unsigned Tracked = 2;
  localparam int unsigned Entries = WRITER_ENTRIES;

`ifndef PATIENCE
  `define PATIENCE 2
`endif
  localparam int unsigned Patience = `PATIENCE;

  localparam int unsigned BoundAccept = 4;
  localparam int unsigned BoundBurst = 4 + Patience + MAX_BURST_BEATS * (Patience + 1);
  localparam int unsigned BoundStart = Patience + 2;
  localparam int unsigned BoundRetire = Patience + 1;

  typedef logic [7:0] age_t;
  typedef logic [5:0] count_t;

  // RESET
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = started;

  // MANAGEMENT SETTINGS
  window_t   [NumParts-1:0][NumWindows-1:0] windows;
  axi_addr_t [NumParts-1:0]                 cq_base;
  logic      [NumParts-1:0][           3:0] cq_log2;
  ring_cfg_t [NumParts-1:0]                 ring_cfg;

  always_ff @(posedge clk_i) begin
    windows <= windows;
    cq_base <= cq_base;
    cq_log2 <= cq_log2;
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ring_cfg[p] = '{
          enable: 1'b1,
          sq_base: '0,
          sq_log2: 4'd1,
          sq_tail: '0,
          cq_base: cq_base[p],
          cq_log2: cq_log2[p],
          cq_head: '0
      };
      assume (cq_log2[p] >= 1 && cq_log2[p] <= 2);
    end
  end

  // JOB TABLE
  // Entries 0 and 1 of each partition, as a quota of two fills them. A validated entry is run by
  // the scheduler or ends on chip, is taken by the writer and retires, and the end arbiter of the
  // queue manager offers ended entries to the writer.
  typedef enum logic [2:0] {
    T_IDLE,
    T_CHECKED,
    T_RUN,
    T_END,
    T_WRITE
  } table_e;

  table_e   [NumParts-1:0][JOB_SLOTS-1:0] table_q;
  logic     [NumParts-1:0][JOB_SLOTS-1:0] written_q;  // the validator wrote the job's record
  logic     [NumParts-1:0]                end_request;
  logic     [ PART_ID_W:0]                end_pick;
  part_id_t                               end_rr_q;
  logic                                   end_valid;
  part_id_t                               end_part;
  job_idx_t                               end_job;
  logic                                   end_ready;
  logic                                   result_ready;
  retire_t                                retire;
  logic     [NumParts-1:0][JOB_SLOTS-1:0] in_end;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) in_end[p][j] = table_q[p][j] == T_END;
      end_request[p] = |in_end[p];
    end
    end_pick = rr_pick(MAX_PARTITIONS'(end_request), end_rr_q, NumParts);
  end

  assign end_valid = end_pick[PART_ID_W];
  assign end_part  = end_pick[PART_ID_W-1:0];
  assign end_job   = first_job(in_end[end_part]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q   <= '{default: '{default: T_IDLE}};
      written_q <= '0;
      end_rr_q  <= '0;
    end else begin
      if (rec_valid_i) written_q[rec_part_i[0]][rec_job_i] <= 1'b1;
      if (end_valid && end_ready) end_rr_q <= end_part;
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (rec_valid_i && rec_part_i == part_id_t'(p) && rec_job_i == job_idx_t'(j)) begin
            table_q[p][j] <= T_CHECKED;
          end
          if (run_i[p][j]) table_q[p][j] <= T_RUN;
          if (end_i[p][j]) table_q[p][j] <= T_END;
          if (result_valid_i && result_ready && result_i.part == part_id_t'(p)
              && result_i.job_id == 4'(j)) begin
            table_q[p][j] <= T_WRITE;
          end
          if (end_valid && end_ready && end_part == part_id_t'(p) && end_job == job_idx_t'(j)) begin
            table_q[p][j] <= T_WRITE;
          end
          if (retire.valid && retire.part == part_id_t'(p) && retire.job == job_idx_t'(j)) begin
            table_q[p][j] <= T_IDLE;
          end
        end
      end
    end
  end

  // The validator leaves at most 32 result words in each used buffer of the 2,048-bit build, a
  // second buffer as long as the first, and both 8-byte aligned.
  always_comb begin
    if (rec_valid_i) begin
      assume (rec_part_i < NumParts && rec_job_i < Tracked);
      assume (table_q[rec_part_i[0]][rec_job_i] == T_IDLE);
      assume (rec_i.dst0_words <= 8'd32);
      assume (rec_i.dst1_words == '0 || rec_i.dst1_words == rec_i.dst0_words);
      assume (rec_i.dst0_words == '0 || rec_i.dst0[2:0] == '0);
      assume (rec_i.dst1_words == '0 || rec_i.dst1[2:0] == '0);
    end
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (run_i[p][j] || end_i[p][j]) assume (table_q[p][j] == T_CHECKED && j < Tracked);
        if (run_i[p][j]) assume (!end_i[p][j]);
      end
    end
  end

  // GUARD
  // A result names a job the scheduler runs and holds until it is taken.
  logic    result_hold_q;
  result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_hold_q <= 1'b0;
      result_q <= '0;
    end else begin
      result_hold_q <= result_valid_i && !result_ready;
      result_q <= result_i;
    end
  end

  always_comb begin
    if (result_valid_i) begin
      assume (result_i.part < NumParts && result_i.job_id < Tracked && result_i.core == '0);
      assume (table_q[result_i.part[0]][result_i.job_id[2:0]] == T_RUN);
    end
    if (result_hold_q) assume (result_valid_i && result_i == result_q);
  end

  // DEVICE
  key_use_t                    key_done;
  key_install_t                key_install;
  logic                        ovf_push_valid;
  ovf_push_t                   ovf_push;
  logic         [NumParts-1:0] busy;
  logic         [NumParts-1:0] cpl_busy;
  out_req_t                    slot_read;
  core_id_t                    slot_read_core;
  logic                        slot_read_slot;
  logic                        slot_release_valid;
  core_id_t                    slot_release_core;
  logic                        slot_release_slot;
  logic                        awvalid;
  axi_addr_t                   awaddr;
  logic         [         7:0] awlen;
  logic                        wvalid;
  host_word_t                  wdata;
  logic         [         7:0] wstrb;
  logic                        wlast;
  logic                        bready;

  srg_qmgr_writer #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .windows_i           (windows),
      .ring_cfg_i          (ring_cfg),
      .part_reset_i        ('0),
      .cq_tail_i           (cq_tail_i),
      .divert_i            (divert_i),
      .rec_valid_i         (rec_valid_i),
      .rec_part_i          (rec_part_i),
      .rec_job_i           (rec_job_i),
      .rec_i               (rec_i),
      .result_valid_i      (result_valid_i),
      .result_ready_o      (result_ready),
      .result_i            (result_i),
      .end_valid_i         (end_valid),
      .end_ready_o         (end_ready),
      .end_part_i          (end_part),
      .end_job_i           (end_job),
      .end_status_i        (end_status_i),
      .retire_o            (retire),
      .key_done_o          (key_done),
      .key_install_o       (key_install),
      .ovf_push_valid_o    (ovf_push_valid),
      .ovf_push_ready_i    (ovf_push_ready_i),
      .ovf_push_o          (ovf_push),
      .busy_o              (busy),
      .cpl_busy_o          (cpl_busy),
      .slot_read_o         (slot_read),
      .slot_read_core_o    (slot_read_core),
      .slot_read_slot_o    (slot_read_slot),
      .slot_read_data_i    (slot_read_data_i),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_core_o (slot_release_core),
      .slot_release_slot_o (slot_release_slot),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_awaddr_o      (awaddr),
      .m_axi_awlen_o       (awlen),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_wdata_o       (wdata),
      .m_axi_wstrb_o       (wstrb),
      .m_axi_wlast_o       (wlast),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (bready),
      .m_axi_bresp_i       (m_axi_bresp_i)
  );

  // WRITE MEMORY AND OVERFLOW FIFO
  // An address or data beat waits at most Patience cycles, a response comes within Patience
  // cycles once its burst's address and last beat have gone, and only then, and the overflow
  // FIFO takes a record within Patience cycles.
  count_t aw_count_q;
  count_t wlast_count_q;
  count_t b_count_q;
  age_t   aw_wait_q;
  age_t   w_wait_q;
  age_t   b_wait_q;
  age_t   ovf_wait_q;
  logic   b_owed;
  logic   b_fire;

  assign b_owed = b_count_q != aw_count_q && b_count_q != wlast_count_q;
  assign b_fire = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      wlast_count_q <= '0;
      b_count_q <= '0;
      aw_wait_q <= '0;
      w_wait_q <= '0;
      b_wait_q <= '0;
      ovf_wait_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + count_t'(awvalid && m_axi_awready_i);
      wlast_count_q <= wlast_count_q + count_t'(wvalid && m_axi_wready_i && wlast);
      b_count_q <= b_count_q + count_t'(b_fire);
      aw_wait_q <= (awvalid && !m_axi_awready_i) ? aw_wait_q + 1'b1 : '0;
      w_wait_q <= (wvalid && !m_axi_wready_i) ? w_wait_q + 1'b1 : '0;
      b_wait_q <= (b_owed && !b_fire) ? b_wait_q + 1'b1 : '0;
      ovf_wait_q <= (ovf_push_valid && !ovf_push_ready_i) ? ovf_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (m_axi_bvalid_i) assume (b_owed);
    if (aw_wait_q >= age_t'(Patience)) assume (m_axi_awready_i);
    if (w_wait_q >= age_t'(Patience)) assume (m_axi_wready_i);
    if (b_wait_q >= age_t'(Patience)) assume (m_axi_bvalid_i);
    if (ovf_wait_q >= age_t'(Patience)) assume (ovf_push_ready_i);
  end

  // AGES
  age_t result_wait_q;
  age_t end_wait_q;
  age_t engine_age_q;
  age_t start_wait_q;
  age_t retire_wait_q;
  logic [1:0] engine;

  assign engine = dut.u_burst.engine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wait_q <= '0;
      end_wait_q <= '0;
      engine_age_q <= '0;
      start_wait_q <= '0;
      retire_wait_q <= '0;
    end else begin
      result_wait_q <= (result_valid_i && !result_ready) ? result_wait_q + 1'b1 : '0;
      end_wait_q <= (end_valid && !end_ready) ? end_wait_q + 1'b1 : '0;
      engine_age_q <= (engine == 2'd0 || engine_age_q == '1) ? '0 : engine_age_q + 1'b1;
      start_wait_q <= (engine == 2'd0 && dut.u_burst.cmd_count_q != '0
          && !dut.u_burst.engine_start) ? start_wait_q + 1'b1 : '0;
      retire_wait_q <= (dut.head_ready && !dut.retire) ? retire_wait_q + 1'b1 : '0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      result_taken_in_bound : assert (result_wait_q < age_t'(BoundAccept));
      end_taken_in_bound : assert (end_wait_q < age_t'(BoundAccept));
      burst_in_bound : assert (engine == 2'd0 || engine_age_q < age_t'(BoundBurst));
      burst_started_in_bound : assert (start_wait_q < age_t'(BoundStart));
      retired_in_bound : assert (retire_wait_q < age_t'(BoundRetire));
    end
  end

  // A job that came back from its core with result data, had its data bursts answered and its
  // record written to the ring, and retired with status OK.
  always_comb begin
    if (rst_ni) begin
      result_data_written :
      cover (dut.retire && dut.head_entry.from_guard
          && dut.head_entry.has_data && dut.head_entry.issued != '0
          && dut.head_entry.done == dut.head_entry.issued && dut.head_entry.cpl_bus
          && dut.retire_o.kind == RETIRE_RING && dut.retire_o.status == ST_OK);
    end
  end

  // The writer's copy of a record, as its information RAM holds it.
  typedef struct packed {
    tag_t       tag;
    opcode_e    opcode;
    axi_addr_t  dst;
    words_t     words;
    axi_addr_t  dst1;
    logic       has_dst1;
    logic       key_use;
    logic       key_write;
    slot_id_t   key_slot;
    size_bits_t size_bits;
  } info_t;

  function automatic logic info_legal(info_t info);
    return info.words <= 8'd32 && (!info.has_dst1 || info.words != '0)
        && (info.words == '0 || info.dst[2:0] == '0) && (!info.has_dst1 || info.dst1[2:0] == '0);
  endfunction

  // INDUCTION INVARIANTS
  // Writer entries are the table's JOB_WRITE entries, at most three while a fourth job waits, in
  // order from the head, and the burst engine's counts agree with the memory's.
  logic [2:0] write_count;
  logic [1:0] entry_count;

  always_comb begin
    write_count = '0;
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) write_count = write_count + 3'(table_q[p][j] == T_WRITE);
    end
    entry_count = dut.tail_q - dut.head_q;
  end

  always_comb begin
    if (rst_ni) begin
      table_known : assert (write_count <= 3'd4);
      entries_counted :
      assert (3'(entry_count) == write_count
          || (write_count == 3'd4 && entry_count == '0 && dut.entry_q[dut.head_q].valid));
      engine_known :
      assert (engine != 2'd3 && dut.u_burst.cmd_count_q <= 2'd2 && dut.u_burst.bcount_q <= 3'd4);
      aw_matches : assert (awvalid == (engine == 2'd1));
      responses_counted : assert (aw_count_q - b_count_q == count_t'(dut.u_burst.bcount_q));
      lasts_counted : assert (aw_count_q - wlast_count_q == count_t'(engine == 2'd2));
      waits_legal :
      assert (aw_wait_q <= age_t'(Patience) && w_wait_q <= age_t'(Patience)
          && b_wait_q <= age_t'(Patience) && ovf_wait_q <= age_t'(Patience));
      info_pending :
      assert (!dut.info_pending_q
          || (dut.info_idx_q + 1'b1 == dut.tail_q && dut.entry_q[dut.info_idx_q].valid
          && !dut.entry_q[dut.info_idx_q].loaded));
      ready_after_reset : assert (dut.ready_q || (write_count == '0 && engine == 2'd0));
      addr_wait : assert (engine != 2'd1 || engine_age_q == aw_wait_q);
      burst_length : assert (engine == 2'd0 || dut.u_burst.cur_q.len < 8'(MAX_BURST_BEATS));
      queued_length :
      assert ((dut.u_burst.cmd_count_q < 2'd1
          || dut.u_burst.cmd_q[0].len < 8'(MAX_BURST_BEATS))
          && (dut.u_burst.cmd_count_q < 2'd2 || dut.u_burst.cmd_q[1].len < 8'(MAX_BURST_BEATS)));
      data_words_left :
      assert (!dut.data_active_q || (dut.data_words_q != '0
          && dut.data_entry.valid && dut.data_entry.loaded && !dut.data_entry.data_done));
      retire_wait_ovf : assert (retire_wait_q == ovf_wait_q);
      info_read_legal : assert (!dut.info_pending_q || info_legal(info_t'(dut.info_rdata)));
      data_words_legal :
      assert (!dut.data_active_q || (dut.data_words_q
          <= dut.data_entry.info.words && dut.data_addr_q[2:0] == '0
          && (!dut.data_second_q || dut.data_entry.info.has_dst1)));
      beats_counted :
      assert (engine != 2'd2 || (9'(dut.u_burst.skid_count_q)
          + 9'(dut.u_burst.fetch_q) + dut.u_burst.sent_beat_q == dut.u_burst.read_beat_q
          && dut.u_burst.read_beat_q <= dut.u_burst.burst_beats
          && dut.u_burst.skid_count_q <= 3'd4
          && (dut.u_burst.w_valid_q || dut.u_burst.sent_beat_q != dut.u_burst.burst_beats)
          && (dut.u_burst.sent_beat_q == '0 || dut.u_burst.sent_beat_q == dut.u_burst.burst_beats
          || dut.u_burst.read_beat_q > dut.u_burst.sent_beat_q)
          && (!dut.u_burst.w_valid_q || (dut.u_burst.sent_beat_q != '0
          && dut.u_burst.w_last_q == (dut.u_burst.sent_beat_q == dut.u_burst.burst_beats)))));
      idle_clear :
      assert (engine != 2'd0 || (!dut.u_burst.w_valid_q && !dut.u_burst.fetch_q
          && dut.u_burst.skid_count_q == '0));
      addr_clear :
      assert (engine != 2'd1 || (!dut.u_burst.w_valid_q && !dut.u_burst.fetch_q
          && dut.u_burst.skid_count_q == '0 && dut.u_burst.read_beat_q == '0
          && dut.u_burst.sent_beat_q == '0));
      data_in_time :
      assert (engine != 2'd2 || 16'(engine_age_q) + 16'(Patience + 1)
          * (16'(dut.u_burst.burst_beats) - 16'(dut.u_burst.sent_beat_q))
          + (dut.u_burst.w_valid_q ? 16'(Patience + 1) - 16'(w_wait_q)
          : (dut.u_burst.skid_count_q != '0 ? 16'd1 : (dut.u_burst.fetch_q ? 16'd2 : 16'd3)))
          <= 16'(BoundBurst));
    end
  end

  // Entries are valid from the head on, their data and records are done in that order, and the
  // data and record pointers stand at the first entry that has not done them.
  logic [2:0] valid_count;
  logic [2:0] data_count;
  logic [2:0] cpl_count;

  always_comb begin
    valid_count = '0;
    data_count  = '0;
    cpl_count   = '0;
    for (int i = 0; i < Entries; i++) begin
      valid_count = valid_count + 3'(dut.entry_q[i].valid);
      data_count  = data_count + 3'(dut.entry_q[i].valid && dut.entry_q[i].data_done);
      cpl_count   = cpl_count + 3'(dut.entry_q[i].valid && dut.entry_q[i].cpl_sent);
    end
  end

  always_comb begin
    if (rst_ni) begin
      tail_counted : assert (dut.tail_q == dut.head_q + 2'(valid_count));
      data_pointer : assert (dut.data_ptr_q == dut.head_q + 2'(data_count));
      record_pointer : assert (dut.cpl_ptr_q == dut.head_q + 2'(cpl_count));
      valid_written : assert (3'(valid_count) == write_count);
    end
  end

  for (genvar k = 0; k < Entries; k++) begin : g_order
    logic [1:0] here;
    logic [1:0] previous;

    assign here = dut.head_q + 2'(k);
    assign previous = dut.head_q + 2'(k) - 2'd1;

    always_comb begin
      if (rst_ni) begin
        if (k > 0) begin
          valid_from_head : assert (!dut.entry_q[here].valid || dut.entry_q[previous].valid);
          data_in_order :
          assert (!dut.entry_q[here].valid || !dut.entry_q[here].data_done
              || dut.entry_q[previous].data_done);
          records_in_order :
          assert (!dut.entry_q[here].valid || !dut.entry_q[here].cpl_sent
              || dut.entry_q[previous].cpl_sent);
        end
      end
    end
  end

  // Every burst of the command queue, the address stage and the response FIFO belongs to a valid
  // entry and is counted in it.
  function automatic logic [2:0] bursts_of(int unsigned index, logic cpl);
    logic [2:0] count;
    count = '0;
    for (int k = 0; k < 2; k++) begin
      if (k < int'(dut.u_burst.cmd_count_q) && dut.u_burst.cmd_q[k].idx == 2'(index)
          && dut.u_burst.cmd_q[k].cpl == cpl) begin
        count = count + 1'b1;
      end
    end
    if (engine == 2'd1 && dut.u_burst.cur_q.idx == 2'(index) && dut.u_burst.cur_q.cpl == cpl) begin
      count = count + 1'b1;
    end
    for (int m = 0; m < 4; m++) begin
      if (m < int'(dut.u_burst.bcount_q)
          && dut.u_burst.bfifo_q[2'(dut.u_burst.bhead_q+2'(m))] == {cpl, 2'(index)}) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_comb begin
      if (rst_ni && dut.entry_q[i].valid) begin
        entry_known :
        assert (dut.entry_q[i].part < NumParts && dut.entry_q[i].job < Tracked
            && !dut.entry_q[i].dropped);
        entry_holds_write : assert (table_q[dut.entry_q[i].part[0]][dut.entry_q[i].job] == T_WRITE);
        entry_bursts :
        assert (dut.entry_q[i].issued - dut.entry_q[i].done == bursts_of(
            i, 1'b0
        ) && bursts_of(
            i, 1'b1
        ) == 3'(dut.entry_q[i].cpl_sent && dut.entry_q[i].cpl_bus && !dut.entry_q[i].cpl_done));
        record_after_data :
        assert (!dut.entry_q[i].cpl_sent || dut.entry_q[i].issued == dut.entry_q[i].done);
        entry_info : assert (!dut.entry_q[i].loaded || info_legal(info_t'(dut.entry_q[i].info)));
        entry_steps :
        assert ((!dut.entry_q[i].cpl_sent || dut.entry_q[i].data_done)
            && (!dut.entry_q[i].cpl_done || dut.entry_q[i].cpl_sent)
            && (!dut.entry_q[i].data_done || dut.entry_q[i].loaded)
            && (dut.entry_q[i].loaded || (dut.info_pending_q
            && dut.info_idx_q == 2'(i))));
      end
    end
    always_comb begin
      if (rst_ni && !dut.entry_q[i].valid) begin
        free_entry_idle : assert (bursts_of(i, 1'b0) == '0 && bursts_of(i, 1'b1) == '0);
      end
    end

    for (genvar k = i + 1; k < Entries; k++) begin : g_pair
      always_comb begin
        if (rst_ni && dut.entry_q[i].valid && dut.entry_q[k].valid) begin
          entries_distinct :
          assert (dut.entry_q[i].part != dut.entry_q[k].part
              || dut.entry_q[i].job != dut.entry_q[k].job);
        end
      end
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_table
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_job
      always_comb begin
        if (rst_ni) begin
          if (j >= Tracked) begin
            spare_idle : assert (table_q[p][j] == T_IDLE && !written_q[p][j]);
          end else begin
            table_legal : assert (table_q[p][j] <= T_WRITE);
            validated : assert (table_q[p][j] == T_IDLE || written_q[p][j]);
            record_legal :
            assert (!written_q[p][j] || info_legal(
                info_t'(dut.u_info_ram.g_memory.memory[p*JOB_SLOTS+j])
            ));
          end
        end
      end
    end
  end

endmodule
