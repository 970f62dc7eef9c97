// Free-running phase counter of the five-cycle shared-port frame.
module srg_frame (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output srg_pkg::frame_phase_t phase_o
);

  import srg_pkg::*;

  localparam frame_phase_t LAST_PHASE = frame_phase_t'(FRAME_LEN - 1);

  frame_phase_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
    end
  end

  assign phase_o = phase_q;

  // ASSERTIONS
  phase_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q <= LAST_PHASE);

  // The edge on which reset is released may or may not advance the counter, so the step checks
  // start one cycle later.
  phase_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && phase_q != LAST_PHASE |=> phase_q == $past(
      phase_q
  ) + 1'b1);

  phase_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && phase_q == LAST_PHASE |=> phase_q == '0);

endmodule
