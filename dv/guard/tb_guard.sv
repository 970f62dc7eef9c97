module tb_guard;

  import srg_pkg::*;

  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  typedef logic [out_addr_w(CFG)-1:0] out_addr_t;
  typedef logic [ho_addr_w(CFG)-1:0] ho_addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "tb_guard: watchdog after %0d cycles", cycle);
    end
  end

  task automatic check(logic condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("tb_guard: ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // DEVICE UNDER TEST
  logic       [NC-1:0]      dispatch_valid;
  dispatch_t                dispatch;
  logic                     dispatch_slot;
  logic       [NC-1:0][1:0] slot_free;
  logic       [NC-1:0]      out_wr;
  out_addr_t  [NC-1:0]      out_addr;
  host_word_t [NC-1:0]      out_data;
  logic       [NC-1:0]      ho_wr;
  logic       [NC-1:0]      ho_rd;
  ho_addr_t   [NC-1:0]      ho_addr;
  host_word_t [NC-1:0]      ho_wdata;
  host_word_t [NC-1:0]      ho_rdata;
  ho_free_t                 ho_free;
  logic       [NC-1:0]      ho_ready;
  logic                     end_valid;
  logic                     end_ready;
  job_end_t                 end_event;
  logic       [NP-1:0]      part_reset;
  logic       [NP-1:0]      guard_busy;
  logic                     result_valid;
  logic                     result_ready;
  result_t                  result;
  out_req_t                 slot_read;
  core_id_t                 slot_read_core;
  logic                     slot_read_slot;
  host_word_t               slot_read_data;
  logic                     slot_release_valid;
  core_id_t                 slot_release_core;
  logic                     slot_release_slot;
  alarm_vec_t               alarm;

  srg_guard #(
      .CFG(CFG)
  ) u_guard (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_i          (dispatch),
      .dispatch_slot_i     (dispatch_slot),
      .slot_free_o         (slot_free),
      .out_wr_i            (out_wr),
      .out_addr_i          (out_addr),
      .out_data_i          (out_data),
      .ho_wr_i             (ho_wr),
      .ho_rd_i             (ho_rd),
      .ho_addr_i           (ho_addr),
      .ho_wdata_i          (ho_wdata),
      .ho_rdata_o          (ho_rdata),
      .ho_free_i           (ho_free),
      .ho_ready_o          (ho_ready),
      .end_valid_i         (end_valid),
      .end_ready_o         (end_ready),
      .end_i               (end_event),
      .part_reset_i        (part_reset),
      .guard_busy_o        (guard_busy),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .slot_read_i         (slot_read),
      .slot_read_core_i    (slot_read_core),
      .slot_read_slot_i    (slot_read_slot),
      .slot_read_data_o    (slot_read_data),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_core_i (slot_release_core),
      .slot_release_slot_i (slot_release_slot),
      .alarm_o             (alarm)
  );

  function automatic host_word_t word_of(int core, int slot, int index, int salt);
    return {16'(salt), 8'(core), 8'(slot), 32'(index * 2654435761)};
  endfunction

  // DRIVERS
  // Inputs change half a cycle after the rising edge; outputs are sampled at the edge.
  task automatic idle_inputs();
    dispatch_valid = '0;
    dispatch = '0;
    dispatch_slot = 1'b0;
    out_wr = '0;
    out_addr = '0;
    out_data = '0;
    ho_wr = '0;
    ho_rd = '0;
    ho_addr = '0;
    ho_wdata = '0;
    ho_free = '0;
    end_valid = 1'b0;
    end_event = '0;
    part_reset = '0;
    result_ready = 1'b0;
    slot_read = '0;
    slot_read_core = '0;
    slot_read_slot = 1'b0;
    slot_release_valid = 1'b0;
    slot_release_core = '0;
    slot_release_slot = 1'b0;
  endtask

  task automatic step(int count = 1);
    repeat (count) begin
      @(posedge clk);
      #5;
    end
  endtask

  task automatic give(int core, int slot, int part, int id, crt_half_e half = HALF_NONE,
                      int entry = 0, opcode_e opcode = OP_RSA_MODEXP);
    dispatch_valid = '0;
    dispatch_valid[core] = 1'b1;
    dispatch = '0;
    dispatch.job.part = part_id_t'(part);
    dispatch.job.job_id = 4'(id);
    dispatch.job.opcode = (half == HALF_NONE) ? opcode : OP_RSA_CRT_SIGN;
    dispatch.half = half;
    dispatch.handover = core_id_t'(entry);
    dispatch_slot = 1'(slot);
    step();
    dispatch_valid = '0;
  endtask

  task automatic write_result(int core, int slot, int words);
    for (int index = 0; index < words; index++) begin
      out_wr[core]   = 1'b1;
      out_addr[core] = out_addr_t'(index);
      out_data[core] = word_of(core, slot, index, 2);
      step();
    end
    out_wr[core] = 1'b0;
  endtask

  task automatic send_end(int core, int slot, int part, int id, status_e status,
                          logic has_slot = 1'b1, logic drop = 1'b0, int charged = 100,
                          int result_code = -1);
    end_valid = 1'b1;
    end_event = '{
        part: part_id_t'(part),
        job_id: 4'(id),
        core: core_id_t'(core),
        slot: 1'(slot),
        has_slot: has_slot,
        drop: drop,
        status: status,
        result: result_code_e'(result_code < 0 ? 8'(id) : 8'(result_code)),
        charged: cost_t'(charged)
    };
    @(posedge clk);
    while (!end_ready) begin
      @(posedge clk);
    end
    #5;
    end_valid = 1'b0;
  endtask

  // Takes one result, checks it, reads its words when it has data.
  task automatic take_result(int part, int id, status_e status, logic has_data, int words = 0,
                             int result_code = -1);
    int unsigned waited = 0;
    result_t     taken;
    result_ready = 1'b1;
    @(posedge clk);
    while (!result_valid && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    taken = result;
    check(result_valid, $sformatf("no result for job %0d.%0d", part, id));
    check(result.part == part_id_t'(part) && result.job_id == 4'(id), $sformatf(
          "result for %0d.%0d, expected %0d.%0d", result.part, result.job_id, part, id));
    check(result.status == status, $sformatf("status %0h, expected %0h", result.status, status));
    check(result.has_data == has_data, $sformatf(
          "has_data %0b, expected %0b", result.has_data, has_data));
    if (result_code >= 0) begin
      check(result.result == 8'(result_code), $sformatf(
            "result code %0d, expected %0d", result.result, result_code));
    end
    #5;
    result_ready = 1'b0;
    if (has_data) begin
      read_words(int'(taken.core), int'(taken.slot), words);
    end
  endtask

  // Words from written on are expected to be zero, and a negative written means all were written.
  task automatic read_words(int core, int slot, int words, int written = -1);
    for (int index = 0; index <= words; index++) begin
      slot_read.valid = index < words;
      slot_read.addr  = 7'(index);
      slot_read_core  = core_id_t'(core);
      slot_read_slot  = 1'(slot);
      @(posedge clk);
      if (index > 0) begin
        host_word_t expected = (written < 0 || index - 1 < written) ? word_of(
            core, slot, index - 1, 2
        ) : '0;
        check(slot_read_data == expected, $sformatf(
              "core %0d slot %0d word %0d read %h", core, slot, index - 1, slot_read_data));
      end
      #5;
    end
    slot_read.valid = 1'b0;
  endtask

  task automatic release_slot(int core, int slot);
    slot_release_valid = 1'b1;
    slot_release_core  = core_id_t'(core);
    slot_release_slot  = 1'(slot);
    step();
    slot_release_valid = 1'b0;
  endtask

  task automatic wait_slot_free(int core, int slot, string what);
    int unsigned waited = 0;
    while (!slot_free[core][slot] && waited < 200) begin
      step();
      waited++;
    end
    check(slot_free[core][slot], {what, " not freed"});
  endtask

  `include "tb_guard_tests.svh"

  initial begin
    idle_inputs();
    test_reset_ports();
    test_release_order();
    test_failed_job();
    test_reset_drop();
    test_handover();
    test_alarm();
    test_point_alarm();
    test_slot_cleared();
    if (errors == 0) begin
      $display("guard: %0d passed, 0 failed", checks);
    end else begin
      $display("guard: %0d passed, %0d failed", checks - errors, errors);
      $fatal(1, "tb_guard: %0d errors", errors);
    end
    $finish;
  end

endmodule
