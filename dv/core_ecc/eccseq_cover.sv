// Cover points of the ECC sequencer's ends, bound into srg_eccseq.
module srg_eccseq_cover
  import srg_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    done_o,
    input status_e status_o
);

  // Every end but OK is an early end, or the FAULT or RETRY of the last check.
  covergroup cg_ecc_end with function sample (status_e status);
    status: coverpoint status {
      bins ok = {ST_OK};
      bins point_invalid = {ST_POINT_INVALID};
      bins key_invalid = {ST_KEY_INVALID};
      bins sig_invalid = {ST_SIG_INVALID};
      bins fault = {ST_FAULT};
      bins retry = {ST_RETRY};
      bins key_slot = {ST_KEY_SLOT};
    }
  endgroup

  cg_ecc_end ecc_end = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && done_o) begin
      ecc_end.sample(status_o);
    end
  end

endmodule

bind srg_eccseq srg_eccseq_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_o  (done_o),
    .status_o(status_o)
);
