// Cover points of the scheduler's deficit and round robin, bound into its units.
module srg_sched_deficit_cover
  import srg_pkg::*;
#(
    parameter srg_cfg_t    CFG       = SRG_DEFAULT_CFG,
    parameter int unsigned DEFICIT_W = COST_W + 2
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic [CFG.num_partitions-1:0][DEFICIT_W-1:0] deficit_q  // signed
);

  logic in_debt;

  always_comb begin
    in_debt = 1'b0;
    for (int part = 0; part < CFG.num_partitions; part++) begin
      in_debt |= deficit_q[part][DEFICIT_W-1];
    end
  end

  // COVER POINTS
  partition_in_debt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_debt);

endmodule

module srg_sched_pick_cover
  import srg_pkg::*;
#(
    parameter srg_cfg_t    CFG    = SRG_DEFAULT_CFG,
    parameter int unsigned WAIT_W = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [CFG.num_partitions-1:0][WAIT_W-1:0] wait_q
);

  logic passed_twice;

  always_comb begin
    passed_twice = 1'b0;
    for (int part = 0; part < CFG.num_partitions; part++) begin
      passed_twice |= wait_q[part] >= WAIT_W'(2);
    end
  end

  // COVER POINTS
  passed_over_twice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) passed_twice);

endmodule

bind srg_sched_deficit srg_sched_deficit_cover #(
    .CFG      (CFG),
    .DEFICIT_W(DeficitW)
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .deficit_q(deficit_q)
);

bind srg_sched_pick srg_sched_pick_cover #(
    .CFG   (CFG),
    .WAIT_W(WaitW)
) u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .wait_q(wait_q)
);
