// Testbench of the common cells: FIFO, frame counter and RAM wrappers.
module tb_common;

  import srg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned FIFO_CYCLES = 4000;

  typedef struct packed {
    logic [7:0]  kind;
    logic [15:0] value;
  } item_t;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = ~clk;

  // WATCHDOG
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $fatal(1, "tb_common: watchdog after %0d cycles", cycles);
    end
  end

  // DEVICES UNDER TEST
  logic        wide_flush;
  logic        wide_in_valid;
  logic        wide_in_ready;
  logic [63:0] wide_in_data;
  logic        wide_out_valid;
  logic        wide_out_ready;
  logic [63:0] wide_out_data;
  logic [ 2:0] wide_count;

  srg_fifo #(
      .T    (logic [63:0]),
      .DEPTH(4)
  ) u_fifo_wide (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (wide_flush),
      .in_valid_i (wide_in_valid),
      .in_ready_o (wide_in_ready),
      .in_data_i  (wide_in_data),
      .out_valid_o(wide_out_valid),
      .out_ready_i(wide_out_ready),
      .out_data_o (wide_out_data),
      .count_o    (wide_count)
  );

  logic        item_flush;
  logic        item_in_valid;
  logic        item_in_ready;
  item_t       item_in_data;
  logic        item_out_valid;
  logic        item_out_ready;
  item_t       item_out_data;
  logic  [1:0] item_count;

  srg_fifo #(
      .T    (item_t),
      .DEPTH(3)
  ) u_fifo_item (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (item_flush),
      .in_valid_i (item_in_valid),
      .in_ready_o (item_in_ready),
      .in_data_i  (item_in_data),
      .out_valid_o(item_out_valid),
      .out_ready_i(item_out_ready),
      .out_data_o (item_out_data),
      .count_o    (item_count)
  );

  logic       single_flush;
  logic       single_in_valid;
  logic       single_in_ready;
  logic [7:0] single_in_data;
  logic       single_out_valid;
  logic       single_out_ready;
  logic [7:0] single_out_data;
  logic       single_count;

  srg_fifo #(
      .T    (logic [7:0]),
      .DEPTH(1)
  ) u_fifo_single (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (single_flush),
      .in_valid_i (single_in_valid),
      .in_ready_o (single_in_ready),
      .in_data_i  (single_in_data),
      .out_valid_o(single_out_valid),
      .out_ready_i(single_out_ready),
      .out_data_o (single_out_data),
      .count_o    (single_count)
  );

  frame_phase_t phase;

  srg_frame u_frame (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .phase_o(phase)
  );

  // RAMS
  // Sizes of the design at both operand builds, plus odd shapes that leave part of a tile unused.
  localparam int unsigned RAM_CHECKS = 14;
  int   ram_errors[RAM_CHECKS];
  logic ram_done  [RAM_CHECKS];

  ram_sp_check #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_modulus (
      .clk_i(clk),
      .errors_o(ram_errors[0]),
      .done_o(ram_done[0])
  );
  ram_sp_check #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_operand (
      .clk_i(clk),
      .errors_o(ram_errors[1]),
      .done_o(ram_done[1])
  );
  ram_sp_check #(
      .DEPTH(4096),
      .WIDTH(64)
  ) u_key_store (
      .clk_i(clk),
      .errors_o(ram_errors[2]),
      .done_o(ram_done[2])
  );
  ram_sp_check #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_operand_half (
      .clk_i(clk),
      .errors_o(ram_errors[3]),
      .done_o(ram_done[3])
  );
  ram_sp_check #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_modulus_half (
      .clk_i(clk),
      .errors_o(ram_errors[4]),
      .done_o(ram_done[4])
  );
  ram_sp_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_output_slot (
      .clk_i(clk),
      .errors_o(ram_errors[5]),
      .done_o(ram_done[5])
  );
  ram_sp_check #(
      .DEPTH(300),
      .WIDTH(40)
  ) u_odd_sp (
      .clk_i(clk),
      .errors_o(ram_errors[6]),
      .done_o(ram_done[6])
  );
  ram_1r1w_check #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_result (
      .clk_i(clk),
      .errors_o(ram_errors[7]),
      .done_o(ram_done[7])
  );
  ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_result_half (
      .clk_i(clk),
      .errors_o(ram_errors[8]),
      .done_o(ram_done[8])
  );
  ram_1r1w_check #(
      .DEPTH(1536),
      .WIDTH(64)
  ) u_staging (
      .clk_i(clk),
      .errors_o(ram_errors[9]),
      .done_o(ram_done[9])
  );
  ram_1r1w_check #(
      .DEPTH(384),
      .WIDTH(64)
  ) u_staging_small (
      .clk_i(clk),
      .errors_o(ram_errors[10]),
      .done_o(ram_done[10])
  );
  ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_handover (
      .clk_i(clk),
      .errors_o(ram_errors[11]),
      .done_o(ram_done[11])
  );
  ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(98)
  ) u_job_table (
      .clk_i(clk),
      .errors_o(ram_errors[13]),
      .done_o(ram_done[13])
  );
  ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(48)
  ) u_odd_1r1w (
      .clk_i(clk),
      .errors_o(ram_errors[12]),
      .done_o(ram_done[12])
  );

  // MACRO MAPPING
  // Rows, columns and macro depth and width that each array must take in the macro build.
  task automatic expect_tiling(string name, int unsigned rows, int unsigned columns,
                               int unsigned rows_expected, int unsigned columns_expected,
                               int unsigned depth, int unsigned width, int unsigned depth_expected,
                               int unsigned width_expected);
    if (rows != rows_expected || columns != columns_expected || depth != depth_expected ||
        width != width_expected) begin
      errors++;
      $error("%s: tiled %0dx%0d of %0dx%0d, expected %0dx%0d of %0dx%0d", name, rows, columns,
             depth, width, rows_expected, columns_expected, depth_expected, width_expected);
    end
  endtask

  task automatic check_mapping();
`ifdef SRG_SRAM_MACROS
    expect_tiling("modulus", u_modulus.u_dut.g_macros.ROWS, u_modulus.u_dut.g_macros.COLUMNS, 1, 1,
                  u_modulus.u_dut.g_macros.MACRO_DEPTH, u_modulus.u_dut.g_macros.MACRO_WIDTH, 256,
                  32);
    expect_tiling("operand", u_operand.u_dut.g_macros.ROWS, u_operand.u_dut.g_macros.COLUMNS, 1, 1,
                  u_operand.u_dut.g_macros.MACRO_DEPTH, u_operand.u_dut.g_macros.MACRO_WIDTH, 1024,
                  32);
    expect_tiling("key store", u_key_store.u_dut.g_macros.ROWS, u_key_store.u_dut.g_macros.COLUMNS,
                  2, 1, u_key_store.u_dut.g_macros.MACRO_DEPTH,
                  u_key_store.u_dut.g_macros.MACRO_WIDTH, 2048, 64);
    expect_tiling("operand half", u_operand_half.u_dut.g_macros.ROWS,
                  u_operand_half.u_dut.g_macros.COLUMNS, 1, 1,
                  u_operand_half.u_dut.g_macros.MACRO_DEPTH,
                  u_operand_half.u_dut.g_macros.MACRO_WIDTH, 512, 32);
    expect_tiling("odd sp", u_odd_sp.u_dut.g_macros.ROWS, u_odd_sp.u_dut.g_macros.COLUMNS, 1, 2,
                  u_odd_sp.u_dut.g_macros.MACRO_DEPTH, u_odd_sp.u_dut.g_macros.MACRO_WIDTH, 512,
                  32);
    expect_tiling("result", u_result.u_dut.g_macros.ROWS, u_result.u_dut.g_macros.COLUMNS, 1, 1,
                  u_result.u_dut.g_macros.MACRO_DEPTH, u_result.u_dut.g_macros.MACRO_WIDTH, 512,
                  32);
    expect_tiling("result half", u_result_half.u_dut.g_macros.ROWS,
                  u_result_half.u_dut.g_macros.COLUMNS, 1, 1,
                  u_result_half.u_dut.g_macros.MACRO_DEPTH,
                  u_result_half.u_dut.g_macros.MACRO_WIDTH, 256, 32);
    expect_tiling("staging", u_staging.u_dut.g_macros.ROWS, u_staging.u_dut.g_macros.COLUMNS, 3, 2,
                  u_staging.u_dut.g_macros.MACRO_DEPTH, u_staging.u_dut.g_macros.MACRO_WIDTH, 512,
                  32);
    expect_tiling("staging small", u_staging_small.u_dut.g_macros.ROWS,
                  u_staging_small.u_dut.g_macros.COLUMNS, 1, 2,
                  u_staging_small.u_dut.g_macros.MACRO_DEPTH,
                  u_staging_small.u_dut.g_macros.MACRO_WIDTH, 512, 32);
    expect_tiling("odd 1r1w", u_odd_1r1w.u_dut.g_macros.ROWS, u_odd_1r1w.u_dut.g_macros.COLUMNS, 1,
                  2, u_odd_1r1w.u_dut.g_macros.MACRO_DEPTH, u_odd_1r1w.u_dut.g_macros.MACRO_WIDTH,
                  256, 32);
    expect_tiling("job table", u_job_table.u_dut.g_macros.ROWS, u_job_table.u_dut.g_macros.COLUMNS,
                  1, 4, u_job_table.u_dut.g_macros.MACRO_DEPTH,
                  u_job_table.u_dut.g_macros.MACRO_WIDTH, 64, 32);
    $display("tb_common: macro build, mapping checked");
`else
    $display("tb_common: flop build");
`endif
  endtask

  // FIFO CHECK
  // Reference queues, updated on the handshakes seen at each rising edge.
  logic  [63:0] wide_model  [$];
  item_t        item_model  [$];
  logic  [ 7:0] single_model[$];

  task automatic check_fifos();
    if (wide_count != 3'(wide_model.size())) begin
      errors++;
      $error("wide FIFO count %0d, model %0d", wide_count, wide_model.size());
    end
    if (wide_in_ready != (wide_model.size() < 4)) begin
      errors++;
      $error("wide FIFO ready %b with %0d entries", wide_in_ready, wide_model.size());
    end
    if (wide_out_valid != (wide_model.size() > 0)) begin
      errors++;
      $error("wide FIFO valid %b with %0d entries", wide_out_valid, wide_model.size());
    end else if (wide_out_valid && wide_out_data !== wide_model[0]) begin
      errors++;
      $error("wide FIFO data %h, model %h", wide_out_data, wide_model[0]);
    end
    if (item_count != 2'(item_model.size())) begin
      errors++;
      $error("item FIFO count %0d, model %0d", item_count, item_model.size());
    end
    if (item_in_ready != (item_model.size() < 3)) begin
      errors++;
      $error("item FIFO ready %b with %0d entries", item_in_ready, item_model.size());
    end
    if (item_out_valid != (item_model.size() > 0)) begin
      errors++;
      $error("item FIFO valid %b with %0d entries", item_out_valid, item_model.size());
    end else if (item_out_valid && item_out_data !== item_model[0]) begin
      errors++;
      $error("item FIFO data %h, model %h", item_out_data, item_model[0]);
    end
    if (single_count != 1'(single_model.size()) || single_in_ready != (single_model.size() == 0) ||
        single_out_valid != (single_model.size() == 1)) begin
      errors++;
      $error("single FIFO count %0d, ready %b, valid %b with %0d entries", single_count,
             single_in_ready, single_out_valid, single_model.size());
    end else if (single_out_valid && single_out_data !== single_model[0]) begin
      errors++;
      $error("single FIFO data %h, model %h", single_out_data, single_model[0]);
    end
  endtask

  // Applies the handshakes of the coming rising edge to the models.
  task automatic step_fifo_models();
    if (wide_flush) begin
      wide_model.delete();
    end else begin
      if (wide_out_valid && wide_out_ready) void'(wide_model.pop_front());
      if (wide_in_valid && wide_in_ready) wide_model.push_back(wide_in_data);
    end
    if (item_flush) begin
      item_model.delete();
    end else begin
      if (item_out_valid && item_out_ready) void'(item_model.pop_front());
      if (item_in_valid && item_in_ready) item_model.push_back(item_in_data);
    end
    if (single_flush) begin
      single_model.delete();
    end else begin
      if (single_out_valid && single_out_ready) void'(single_model.pop_front());
      if (single_in_valid && single_in_ready) single_model.push_back(single_in_data);
    end
  endtask

  // FRAME CHECK
  int unsigned phase_model;

  // STIMULUS
  task automatic drive_idle();
    wide_flush = 1'b0;
    wide_in_valid = 1'b0;
    wide_in_data = '0;
    wide_out_ready = 1'b0;
    item_flush = 1'b0;
    item_in_valid = 1'b0;
    item_in_data = '0;
    item_out_ready = 1'b0;
    single_flush = 1'b0;
    single_in_valid = 1'b0;
    single_in_data = '0;
    single_out_ready = 1'b0;
  endtask

  // Offered load and backpressure are set for each run by the two percentages.
  task automatic drive_random(int unsigned push_percent, int unsigned pop_percent);
    wide_flush = $urandom_range(0, 99) == 0;
    wide_in_valid = $urandom_range(0, 99) < push_percent;
    wide_in_data = {$urandom, $urandom};
    wide_out_ready = $urandom_range(0, 99) < pop_percent;
    item_flush = $urandom_range(0, 149) == 0;
    item_in_valid = $urandom_range(0, 99) < push_percent;
    item_in_data = item_t'($urandom);
    item_out_ready = $urandom_range(0, 99) < pop_percent;
    single_flush = $urandom_range(0, 199) == 0;
    single_in_valid = $urandom_range(0, 99) < push_percent;
    single_in_data = 8'($urandom);
    single_out_ready = $urandom_range(0, 99) < pop_percent;
  endtask

  // Reset is released on a falling edge, so the next rising edge is the first one out of reset.
  task automatic reset_all(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    wide_model.delete();
    item_model.delete();
    single_model.delete();
    phase_model = 0;
  endtask

  // Inputs change on the falling edge and are checked once settled, before the rising edge. The
  // first cycle of a run is the one after reset ends.
  task automatic run_traffic(int unsigned length, int unsigned push_percent,
                             int unsigned pop_percent);
    for (int unsigned cycle = 0; cycle < length; cycle++) begin
      drive_random(push_percent, pop_percent);
      #1;
      check_fifos();
      if (32'(phase) != phase_model) begin
        errors++;
        $error("frame phase %0d, expected %0d", phase, phase_model);
      end

      step_fifo_models();
      phase_model = (phase_model + 1) % FRAME_LEN;
      @(negedge clk);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    phase_model = 0;
    check_mapping();

    // First cycle after reset, then light, full and drained traffic.
    reset_all(3);
    run_traffic(FIFO_CYCLES, 30, 80);
    run_traffic(FIFO_CYCLES, 90, 20);
    run_traffic(FIFO_CYCLES, 60, 60);

    // Reset in the middle of traffic, with a push offered in the first cycle after it.
    reset_all(2);
    run_traffic(FIFO_CYCLES, 90, 40);
    run_traffic(200, 50, 50);

    // RAM checks run alongside and end on their own.
    for (int index = 0; index < RAM_CHECKS; index++) begin
      wait (ram_done[index] === 1'b1);
      errors += ram_errors[index];
    end

    if (errors == 0) begin
      $display("tb_common: PASS");
      $finish;
    end else begin
      $fatal(1, "tb_common: FAIL with %0d errors", errors);
    end
  end

endmodule
