// Output slots, CRT hand-over entries, result release and alarm causes.
module srg_guard
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type ho_free_t = srg_pkg::ho_free_t,
    parameter type job_end_t = srg_pkg::job_end_t,
    parameter type result_t = srg_pkg::result_t,
    parameter type out_req_t = srg_pkg::out_req_t,
    parameter type out_addr_t = logic [out_addr_w(CFG)-1:0],
    parameter type ho_addr_t = logic [ho_addr_w(CFG)-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // dispatch, as the scheduler sends it
    input  logic      [CFG.num_cores-1:0]      dispatch_valid_i,
    input  dispatch_t                          dispatch_i,
    input  logic                               dispatch_slot_i,
    output logic      [CFG.num_cores-1:0][1:0] slot_free_o,

    // core result and hand-over ports
    input  logic       [CFG.num_cores-1:0] out_wr_i,
    input  out_addr_t  [CFG.num_cores-1:0] out_addr_i,
    input  host_word_t [CFG.num_cores-1:0] out_data_i,
    input  logic       [CFG.num_cores-1:0] ho_wr_i,
    input  logic       [CFG.num_cores-1:0] ho_rd_i,
    input  ho_addr_t   [CFG.num_cores-1:0] ho_addr_i,
    input  host_word_t [CFG.num_cores-1:0] ho_wdata_i,
    output host_word_t [CFG.num_cores-1:0] ho_rdata_o,

    // hand-over entries
    input  ho_free_t                     ho_free_i,
    output logic     [CFG.num_cores-1:0] ho_ready_o,

    // jobs leaving the scheduler
    input  logic                              end_valid_i,
    output logic                              end_ready_o,
    input  job_end_t                          end_i,
    input  logic     [CFG.num_partitions-1:0] part_reset_i,
    output logic     [CFG.num_partitions-1:0] guard_busy_o,

    // results to the queue manager
    output logic       result_valid_o,
    input  logic       result_ready_i,
    output result_t    result_o,
    input  out_req_t   slot_read_i,
    input  core_id_t   slot_read_core_i,
    input  logic       slot_read_slot_i,
    output host_word_t slot_read_data_o,
    input  logic       slot_release_valid_i,
    input  core_id_t   slot_release_core_i,
    input  logic       slot_release_slot_i,

    // alarm causes, [cause][partition]
    output alarm_vec_t alarm_o
);
  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumEntries = CFG.num_cores;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned EntryW = clog2_min1(NumEntries);
  localparam int unsigned SlotWords = 64;  // 64-bit words of one output slot
  localparam int unsigned SlotAddrW = $clog2(SlotWords);
  localparam int unsigned EntryWords = 32;  // 64-bit words of one hand-over entry
  localparam int unsigned EntryAddrW = $clog2(EntryWords);
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_BUSY  = 2'd1,  // given to a job, result not yet checked
    SLOT_HELD  = 2'd2,  // result waiting for the queue manager or being read by it
    SLOT_CLEAR = 2'd3   // being zeroed before it is given out again
  } slot_state_e;

  // CORE ASSIGNMENT
  // What each core was given at its last dispatch, to route its slot and hand-over accesses.
  logic [NumCores-1:0]    core_slot_q;
  core_id_t [NumCores-1:0] core_entry_q;
  logic [NumCores-1:0]    core_handover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_slot_q <= '0;
      core_entry_q <= '0;
      core_handover_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid_i[core]) begin
          core_slot_q[core] <= dispatch_slot_i;
          core_entry_q[core] <= dispatch_i.handover;
          core_handover_q[core] <= dispatch_i.half != HALF_NONE;
        end
      end
    end
  end

  // RESULT QUEUE
  logic end_push;
  logic end_keeps_slot;
  result_t end_result;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  result_t queue_head;
  logic head_drop;
  logic presented_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [ResultCountW-1:0] queue_count;  // per-partition counts are kept instead
  // verilator lint_on UNUSEDSIGNAL
  logic [NumParts-1:0][ResultCountW-1:0] part_count_q;

  assign end_ready_o = rst_ni && queue_ready;
  assign end_keeps_slot = end_i.has_slot && end_i.status == ST_OK;
  assign end_push = end_valid_i && end_ready_o && !end_i.drop;

  always_comb begin
    end_result = '0;
    end_result.part = end_i.part;
    end_result.job_id = end_i.job_id;
    end_result.core = end_i.core;
    end_result.has_data = end_keeps_slot;
    end_result.slot = end_i.slot;
    end_result.status = end_i.status;
    end_result.result = end_i.result;
    end_result.charged = end_i.charged;
  end

  srg_fifo #(
      .T    (result_t),
      .DEPTH(ResultDepth)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (end_push),
      .in_ready_o (queue_ready),
      .in_data_i  (end_result),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // A result of a partition in reset that was never shown is dropped at the head. Once shown it
  // stays valid until taken, and the queue manager releases its slot.
  assign head_drop = queue_valid && !presented_q && part_reset_i[PartW'(queue_head.part)];
  assign result_valid_o = queue_valid && !head_drop;
  assign result_o = queue_head;
  assign queue_pop = head_drop || (result_valid_o && result_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q  <= 1'b0;
      part_count_q <= '0;
    end else begin
      presented_q <= result_valid_o && !result_ready_i;
      for (int part = 0; part < NumParts; part++) begin
        logic in;
        logic out;
        in  = end_push && 32'(end_i.part) == part;
        out = queue_pop && 32'(queue_head.part) == part;
        part_count_q[part] <= part_count_q[part] + ResultCountW'(in) - ResultCountW'(out);
      end
    end
  end

  // SLOT STATE
  // A slot that a job leaves is zeroed before it is free again, and so is every slot after reset,
  // because RAM contents are not reset.
  function automatic logic ecc_opcode(opcode_e opcode);
    return opcode inside {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT,
                          OP_KG_ECC_PUBLIC};
  endfunction

  slot_state_e [NumCores-1:0][1:0] slot_state_q;
  part_id_t    [NumCores-1:0][1:0] slot_part_q;
  logic        [NumCores-1:0][1:0] slot_ecc_q;  // the job is an ECC operation
  logic        [NumCores-1:0][1:0] slot_reset_q;  // its partition was reset while it ran
  logic        [NumCores-1:0]      clear_done;
  logic        [NumCores-1:0]      clear_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {(NumCores * 2) {SLOT_CLEAR}};
      slot_part_q  <= '0;
      slot_ecc_q   <= '0;
      slot_reset_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        for (int slot = 0; slot < 2; slot++) begin
          logic here_end;
          logic here_release;
          logic here_drop;
          logic here_reset;
          here_end = end_valid_i && end_ready_o && end_i.has_slot
                     && 32'(end_i.core) == core && 32'(end_i.slot) == slot;
          here_release = slot_release_valid_i && 32'(slot_release_core_i) == core
                         && 32'(slot_release_slot_i) == slot;
          here_drop = head_drop && queue_head.has_data && 32'(queue_head.core) == core
                      && 32'(queue_head.slot) == slot;
          here_reset = slot_state_q[core][slot] == SLOT_BUSY
                       && part_reset_i[PartW'(slot_part_q[core][slot])];

          if (dispatch_valid_i[core] && dispatch_i.half != HALF_FIRST
              && 32'(dispatch_slot_i) == slot) begin
            slot_state_q[core][slot] <= SLOT_BUSY;
            slot_part_q[core][slot]  <= dispatch_i.job.part;
            slot_ecc_q[core][slot]   <= ecc_opcode(dispatch_i.job.opcode);
            slot_reset_q[core][slot] <= part_reset_i[PartW'(dispatch_i.job.part)];
          end else if (here_end) begin
            slot_state_q[core][slot] <= (end_keeps_slot && !end_i.drop) ? SLOT_HELD : SLOT_CLEAR;
          end else if (here_release || here_drop) begin
            slot_state_q[core][slot] <= SLOT_CLEAR;
          end else if (clear_done[core] && 32'(clear_slot_q[core]) == slot) begin
            slot_state_q[core][slot] <= SLOT_FREE;
          end
          if (here_reset) slot_reset_q[core][slot] <= 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_slot_free
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign slot_free_o[core][slot] = slot_state_q[core][slot] == SLOT_FREE;
    end
  end

  // SLOT CLEARING
  // One clear a core at a time, one word a cycle. The core's own result writes take the RAM port
  // first, so a clear can take longer than 64 cycles but never delays a result.
  logic [NumCores-1:0]                clear_active_q;
  logic [NumCores-1:0][SlotAddrW-1:0] clear_word_q;
  logic [NumCores-1:0]                clear_write;

  for (genvar core = 0; core < NumCores; core++) begin : g_clear
    logic start;
    logic start_slot;

    assign start = !clear_active_q[core]
                   && (slot_state_q[core][0] == SLOT_CLEAR || slot_state_q[core][1] == SLOT_CLEAR);
    assign start_slot = slot_state_q[core][0] != SLOT_CLEAR;
    assign clear_write[core] = clear_active_q[core] && !out_wr_i[core];
    assign clear_done[core] = clear_write[core] && clear_word_q[core] == SlotAddrW'(SlotWords - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_active_q[core] <= 1'b0;
        clear_slot_q[core]   <= 1'b0;
        clear_word_q[core]   <= '0;
      end else if (start) begin
        clear_active_q[core] <= 1'b1;
        clear_slot_q[core]   <= start_slot;
        clear_word_q[core]   <= '0;
      end else if (clear_write[core]) begin
        clear_word_q[core] <= clear_word_q[core] + 1'b1;
        if (clear_done[core]) begin
          clear_active_q[core] <= 1'b0;
        end
      end
    end
  end

  // OUTPUT SLOT RAMS
  // One RAM a core, the slot bit on top of the word address.
  host_word_t [NumCores-1:0] slot_rdata;
  core_id_t                  read_core_q;

  for (genvar core = 0; core < NumCores; core++) begin : g_slot_ram
    logic                     read;
    logic                     write;
    logic       [SlotAddrW:0] waddr;
    host_word_t               wdata;

    assign read = slot_read_i.valid && 32'(slot_read_core_i) == core;
    assign write = out_wr_i[core] || clear_write[core];
    assign waddr = out_wr_i[core] ? {core_slot_q[core], SlotAddrW'(out_addr_i[core])}
                                  : {clear_slot_q[core], clear_word_q[core]};
    assign wdata = out_wr_i[core] ? out_data_i[core] : '0;

    srg_ram_1r1w #(
        .DEPTH(2 * SlotWords),
        .WIDTH(HOST_WORD_W)
    ) u_slots (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i({slot_read_slot_i, slot_read_i.addr[SlotAddrW-1:0]}),
        .rdata_o(slot_rdata[core]),
        .we_i   (write),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_core_q <= '0;
    end else if (slot_read_i.valid) begin
      read_core_q <= slot_read_core_i;
    end
  end

  assign slot_read_data_o = slot_rdata[read_core_q];

  // HAND-OVER ENTRIES
  // Freed entries are zeroed one at a time, 32 cycles each. Every entry is zeroed after reset,
  // because RAM contents are not reset.
  logic     [NumEntries-1:0] zero_pending_q;
  logic     [NumEntries-1:0] zero_owned_q;
  part_id_t [NumEntries-1:0] zero_part_q;
  logic                      zero_active_q;
  core_id_t                  zero_entry_q;
  logic     [EntryAddrW-1:0] zero_word_q;
  logic                      zero_start;
  core_id_t                  zero_next;

  always_comb begin
    zero_start = 1'b0;
    zero_next  = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (zero_pending_q[entry]) begin
        zero_start = !zero_active_q;
        zero_next  = core_id_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_pending_q <= '1;
      zero_owned_q <= '0;
      zero_part_q <= '0;
      zero_active_q <= 1'b0;
      zero_entry_q <= '0;
      zero_word_q <= '0;
    end else begin
      if (zero_start) begin
        zero_active_q <= 1'b1;
        zero_entry_q  <= zero_next;
        zero_word_q   <= '0;
      end else if (zero_active_q) begin
        zero_word_q <= zero_word_q + 1'b1;
        if (zero_word_q == EntryAddrW'(EntryWords - 1)) begin
          zero_active_q <= 1'b0;
          zero_pending_q[EntryW'(zero_entry_q)] <= 1'b0;
          zero_owned_q[EntryW'(zero_entry_q)] <= 1'b0;
        end
      end
      if (ho_free_i.valid) begin
        zero_pending_q[EntryW'(ho_free_i.entry)] <= 1'b1;
        zero_owned_q[EntryW'(ho_free_i.entry)] <= 1'b1;
        zero_part_q[ho_free_i.entry] <= ho_free_i.part;
      end
    end
  end

  host_word_t [NumEntries-1:0] entry_rdata;

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry
    logic                        write;
    logic       [EntryAddrW-1:0] waddr;
    host_word_t                  wdata;
    logic                        read;
    logic       [EntryAddrW-1:0] raddr;
    logic                        zeroing;

    assign zeroing = zero_active_q && zero_entry_q == core_id_t'(entry);

    always_comb begin
      write = zeroing;
      waddr = zero_word_q;
      wdata = '0;
      read  = 1'b0;
      raddr = '0;
      for (int core = NumCores - 1; core >= 0; core--) begin
        if (core_handover_q[core] && core_entry_q[core] == core_id_t'(entry)) begin
          if (ho_wr_i[core] && !zeroing) begin
            write = 1'b1;
            waddr = EntryAddrW'(ho_addr_i[core]);
            wdata = ho_wdata_i[core];
          end
          if (ho_rd_i[core]) begin
            read  = 1'b1;
            raddr = EntryAddrW'(ho_addr_i[core]);
          end
        end
      end
    end

    srg_ram_1r1w #(
        .DEPTH(EntryWords),
        .WIDTH(HOST_WORD_W)
    ) u_entry (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i(raddr),
        .rdata_o(entry_rdata[entry]),
        .we_i   (write),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    assign ho_ready_o[entry] = !zero_pending_q[entry];
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_ho_rdata
    assign ho_rdata_o[core] = entry_rdata[core_entry_q[core]];
  end

  // PARTITION ACTIVITY
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      guard_busy_o[part] = part_count_q[part] != '0;
      for (int core = 0; core < NumCores; core++) begin
        for (int slot = 0; slot < 2; slot++) begin
          guard_busy_o[part] |= slot_state_q[core][slot] != SLOT_FREE
                                && 32'(slot_part_q[core][slot]) == part;
        end
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        guard_busy_o[part] |= zero_pending_q[entry] && zero_owned_q[entry]
                              && 32'(zero_part_q[entry]) == part;
      end
    end
  end

  // ALARM CAUSES
  // A failed verify-after-sign raises its cause with the job's partition, whether or not the
  // partition is being reset, because the fault is in the engine. A core stopped by a partition
  // reset also ends with FAULT, so FAULT counts as a point fault only for an ECC job whose
  // partition was not reset while it ran.
  logic end_point;

  assign end_point = end_i.has_slot && slot_ecc_q[end_i.core][end_i.slot]
      && !slot_reset_q[end_i.core][end_i.slot] && !part_reset_i[PartW'(end_i.part)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_o <= '0;
    end else begin
      alarm_o <= '0;
      if (end_valid_i && end_ready_o) begin
        if (end_i.status == ST_VERIFY_FAIL) begin
          alarm_o[ALARM_VERIFY][end_i.part] <= 1'b1;
        end
        if (end_i.status == ST_FAULT && end_point) begin
          alarm_o[ALARM_POINT][end_i.part] <= 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o))
  else $error("result changed before it was taken");
  // verilog_format: on

  no_data_without_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o && result_o.has_data |-> result_o.status == ST_OK)
  else $error("result words released for a failed job");

  release_of_held_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_release_valid_i
                   |-> slot_state_q[slot_release_core_i][slot_release_slot_i] == SLOT_HELD)
  else $error("release of a slot that is not held");

  read_of_held_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_read_i.valid
                   |-> slot_state_q[slot_read_core_i][slot_read_slot_i] == SLOT_HELD)
  else $error("read of a slot that holds no result");

  end_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_valid_i && end_ready_o && end_i.has_slot
                   |-> slot_state_q[end_i.core][end_i.slot] == SLOT_BUSY)
  else $error("job end names a slot that was not given to it");

  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    dispatch_to_free_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_valid_i[core] && dispatch_i.half != HALF_FIRST
                     |-> slot_state_q[core][dispatch_slot_i] == SLOT_FREE)
    else $error("dispatch to slot %0d of core %0d, which is not free", dispatch_slot_i, core);

    result_write_to_own_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_wr_i[core] |-> slot_state_q[core][core_slot_q[core]] == SLOT_BUSY)
    else $error("core %0d wrote a result word into a slot it does not hold", core);

    clear_only_clearing_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     clear_active_q[core] |-> slot_state_q[core][clear_slot_q[core]] == SLOT_CLEAR)
    else $error("core %0d zeroes a slot that is not being cleared", core);

    handover_only_with_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ho_wr_i[core] || ho_rd_i[core] |-> core_handover_q[core])
    else $error("core %0d used the hand-over buffer without an entry", core);
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_checks
    entry_free_when_given :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_valid_i != '0 && dispatch_i.half == HALF_FIRST
                     && dispatch_i.handover == core_id_t'(entry)
                     |-> !zero_pending_q[entry])
    else $error("hand-over entry %0d given before it was zeroed", entry);
  end
`endif

endmodule
