// Round-robin arbiter with a one-hot grant.
module srg_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] grant_o
);

  // Requesters at or above the priority pointer, as a mask. The grant is the lowest request inside
  // the mask, or the lowest request overall when the mask holds none.
  logic [N-1:0] priority_q;
  logic [N-1:0] masked;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N-1:0] above_grant;

  assign masked = req_i & priority_q;
  assign masked_grant = masked & (~masked + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);
  assign grant_o = (masked != '0) ? masked_grant : plain_grant;
  assign above_grant = ~(grant_o | (grant_o - 1'b1));

  // POINTER
  // Advancing moves the pointer past the granted requester. After the top one, all are eligible.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && grant_o != '0) begin
      priority_q <= (above_grant != '0) ? above_grant : '1;
    end
  end

  // ASSERTIONS
  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  grant_only_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> grant_o != '0);

  advance_only_on_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> grant_o != '0);

  // The mask is ones from some requester up to the top: adding its lowest one clears it.
  priority_mask_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      priority_q != '0 && N'(priority_q + (priority_q & (~priority_q + 1'b1))) == '0);

endmodule
