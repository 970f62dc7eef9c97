// Divstep pass beside its M036 copy, on the same inputs, with every output compared.
module divstep_pass_miter
  import srg_pkg::*;
  import srg_divstep_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       start_i,
    input div_pass_t  cfg_i,
    input host_word_t x_rdata_i,
    input host_word_t y_rdata_i,
    input host_word_t z_rdata_i
);

  // RESET
  // Reset is held in the first cycle and free after it, so both copies may be reset anywhere.
  logic started = 1'b0;  // formal only: the first cycle is in reset

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // ENVIRONMENT
  // The pass's own assertions on its inputs are taken as given: a pass starts only when idle and
  // with at least one word, which the engine ensures because div_size_ok refuses zero bits.
  always_comb begin
    if (start_i) begin
      assume (cfg_i.words != '0);
      assume (!u_original.running_q);
    end
  end

  // COPIES
  typedef struct packed {
    logic       read_x;
    logic       read_y;
    logic       read_z;
    div_addr_t  read_addr;
    logic       write;
    div_addr_t  write_addr;
    host_word_t out1;
    host_word_t out2;
    logic       last;
    digit_t     low1;
    digit_t     low2;
    logic       negative1;
    logic       negative2;
    logic       unit1;
    digit_t     column1;
    digit_t     column2;
    digit_t     top1;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  srg_keygen_divstep_pass u_original (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .cfg_i       (cfg_i),
      .read_x_o    (original.read_x),
      .read_y_o    (original.read_y),
      .read_z_o    (original.read_z),
      .read_addr_o (original.read_addr),
      .x_rdata_i   (x_rdata_i),
      .y_rdata_i   (y_rdata_i),
      .z_rdata_i   (z_rdata_i),
      .write_o     (original.write),
      .write_addr_o(original.write_addr),
      .out1_o      (original.out1),
      .out2_o      (original.out2),
      .last_o      (original.last),
      .low1_o      (original.low1),
      .low2_o      (original.low2),
      .negative1_o (original.negative1),
      .negative2_o (original.negative2),
      .unit1_o     (original.unit1),
      .column1_o   (original.column1),
      .column2_o   (original.column2),
      .top1_o      (original.top1)
  );

  srg_keygen_divstep_pass_mutant u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .cfg_i       (cfg_i),
      .read_x_o    (mutant.read_x),
      .read_y_o    (mutant.read_y),
      .read_z_o    (mutant.read_z),
      .read_addr_o (mutant.read_addr),
      .x_rdata_i   (x_rdata_i),
      .y_rdata_i   (y_rdata_i),
      .z_rdata_i   (z_rdata_i),
      .write_o     (mutant.write),
      .write_addr_o(mutant.write_addr),
      .out1_o      (mutant.out1),
      .out2_o      (mutant.out2),
      .last_o      (mutant.last),
      .low1_o      (mutant.low1),
      .low2_o      (mutant.low2),
      .negative1_o (mutant.negative1),
      .negative2_o (mutant.negative2),
      .unit1_o     (mutant.unit1),
      .column1_o   (mutant.column1),
      .column2_o   (mutant.column2),
      .top1_o      (mutant.top1)
  );

  // EQUAL OUTPUTS
  always_comb begin
    if (started) begin
      assert (original == mutant);
    end
  end

  // EQUAL STATE
  // These make the proof inductive in one step. Every register pair is equal, but for the sign
  // of y, which may differ only from a clear until the first column is fed. That column is word
  // 0, which a pass with at least one word reads from the RAM, so the sign is never used there.
  logic sign_may_differ;

  assign sign_may_differ = !u_original.running_q
      || (u_original.step_q == 1 && u_original.cfg_q.words != '0);

  always_comb begin
    if (started) begin
      assert (u_original.cfg_q == u_mutant.cfg_q);
      assert (u_original.running_q == u_mutant.running_q);
      assert (u_original.step_q == u_mutant.step_q);
      assert (u_original.x_sign_q == u_mutant.x_sign_q);
      assert (u_original.y_sign_q == u_mutant.y_sign_q || sign_may_differ);
      assert (u_original.column_q == u_mutant.column_q);
      assert (u_original.sum_q == u_mutant.sum_q);
      assert (u_original.carry_q == u_mutant.carry_q);
      assert (u_original.word_q == u_mutant.word_q);
      assert (u_original.previous_q == u_mutant.previous_q);
      assert (u_original.half_q == u_mutant.half_q);
      assert (u_original.low_q == u_mutant.low_q);
      assert (u_original.one_q == u_mutant.one_q);
      assert (u_original.minus_one_q == u_mutant.minus_one_q);
    end
  end

  // MULTIPLIERS
  // Each multiplier of the mutated copy hands on the product of the original's lane. That is
  // sound because both are the same module with the same reset and clear, and their operands are
  // proved equal here in every cycle.
  for (genvar lane = 0; lane < 6; lane++) begin : g_lane
    always_comb begin
      if (started) begin
        assert (u_mutant.g_lane[lane].u_mult.x_i == u_original.g_lane[lane].u_mult.x_i);
        assert (u_mutant.g_lane[lane].u_mult.y_i == u_original.g_lane[lane].u_mult.y_i);
      end
    end
  end

endmodule
