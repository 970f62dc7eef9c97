// Multiplier of the mutated copy, which hands on the product of the original's lane.
module srg_mult32_pipe_free
  import srg_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  digit_t               x_i,
    input  digit_t               y_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [2*DIGIT_W-1:0] product_o,
    output digit_t               next_low_o
);

  assign product_o  = divstep_pass_miter.u_original.g_lane[LANE].u_mult.product_o;
  assign next_low_o = divstep_pass_miter.u_original.g_lane[LANE].u_mult.next_low_o;

endmodule
