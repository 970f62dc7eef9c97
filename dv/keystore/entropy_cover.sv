// Cover points of the entropy paths, bound into srg_entropy.
module srg_entropy_cover
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        entropy_valid_i,
    input logic                                        entropy_ready_o,
    input logic                                        entropy_health_fail_i,
    input logic                                        health_clear_i,
    input logic                                        health_latch_o,
    input logic [CFG.num_cores-1:0]                    core_entropy_valid_o,
    input logic                                        keygen_valid_o,
    input logic                                        keygen_ready_i,
    input logic [CFG.num_cores-1:0][ENTROPY_CNT_W-1:0] count_o
);

  logic any_core_word;
  logic all_counts_full;

  always_comb begin
    any_core_word   = |core_entropy_valid_o;
    all_counts_full = 1'b1;
    for (int core = 0; core < CFG.num_cores; core++) begin
      all_counts_full &= count_o[core] == ENTROPY_CNT_W'(ENTROPY_WORDS);
    end
  end

  // COVER POINTS
  word_to_core :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_core_word);

  word_to_keygen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) keygen_valid_o && keygen_ready_i);

  source_held_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    entropy_valid_i && !entropy_ready_o && !health_latch_o && all_counts_full);

  health_failure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_health_fail_i && !health_latch_o);

  words_after_failure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) health_latch_o && any_core_word);

  health_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    health_latch_o && health_clear_i && !entropy_health_fail_i);

endmodule

bind srg_entropy srg_entropy_cover #(
    .CFG(CFG)
) u_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .entropy_valid_i      (entropy_valid_i),
    .entropy_ready_o      (entropy_ready_o),
    .entropy_health_fail_i(entropy_health_fail_i),
    .health_clear_i       (health_clear_i),
    .health_latch_o       (health_latch_o),
    .core_entropy_valid_o (core_entropy_valid_o),
    .keygen_valid_o       (keygen_valid_o),
    .keygen_ready_i       (keygen_ready_i),
    .count_o              (count_o)
);
