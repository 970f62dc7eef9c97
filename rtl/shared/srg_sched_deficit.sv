// Partition deficits, quanta and net charge totals.
module srg_sched_deficit
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    localparam int unsigned REFUND_W = COST_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t [CFG.num_partitions-1:0] part_cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    input cost_t                              base_quantum_i, // low 32 bits used
    // verilator lint_on UNUSEDSIGNAL

    // charges, refunds and steps
    input logic                       charge_valid_i,
    input part_id_t                   charge_part_i,
    input cost_t                      charge_i,
    input logic                       refund_valid_i,
    input part_id_t                   refund_part_i,
    input logic signed [REFUND_W-1:0] refund_i,           // charge minus cycles used
    input logic                       refund_absorbed_i,  // to the total only
    input logic                       replenish_i,

    input  logic  [CFG.num_partitions-1:0] idle_i,         // nothing queued, waiting or held
    output logic  [CFG.num_partitions-1:0] step_capped_o,  // step finds the deficit not negative
    output logic  [CFG.num_partitions-1:0] nonneg_o,
    output cost_t [CFG.num_partitions-1:0] charge_total_o
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned BaseW = 32;  // base quantum bits taken from the register
  localparam int unsigned QuantumW = WEIGHT_W + BaseW;

  // DEFICIT RANGE
  // A deficit never falls below minus one largest cost. It rises above its quantum only by the
  // refunds of jobs that were in flight at a step that found it in debt, and a partition has at
  // most one plain job on each core and one CRT job in each hand-over entry. With a quantum below
  // 2^40, the deficit stays below (2 * num_cores + 1) * 2^48.
  localparam int unsigned RefundsPending = 2 * NumCores;
  localparam int unsigned DeficitW = COST_W + $clog2(RefundsPending + 1) + 1;

  logic        [NumParts-1:0][QuantumW-1:0] quantum_q;
  logic signed [NumParts-1:0][DeficitW-1:0] deficit_q;
  cost_t       [NumParts-1:0]               total_q;

  // QUANTA
  // Registered so the multiplier is off the deficit update path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        quantum_q[part] <= QuantumW'(part_cfg_i[part].weight)
                           * QuantumW'(base_quantum_i[BaseW-1:0]);
      end
    end
  end

  // IDLE CAP
  // The compare and the quantum it used are registered, to keep the compare off the update path
  // and to let the cap only ever lower a deficit. A partition that holds nothing in one cycle can
  // have no charge or refund in that cycle or the next, so the deficit it compared is the one the
  // cap replaces, unless a step came in between.
  logic [NumParts-1:0]               over_q;
  logic [NumParts-1:0][QuantumW-1:0] cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q <= '0;
      cap_q  <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        over_q[part] <= idle_i[part] && $signed(deficit_q[part]) > $signed(DeficitW'(quantum_q[part]));
        cap_q[part]  <= quantum_q[part];
      end
    end
  end

  // DEFICIT UPDATE
  // A quantum step acts on the deficit before the cycle's charge and refund, so neither is cut. It
  // tests only the sign: a deficit that is not negative becomes the quantum, and a debt gets the
  // quantum added. An idle partition found above its quantum is set to it, so it banks no credit
  // from the refunds of its last jobs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      total_q   <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        logic                       charged;
        logic                       refunded;
        logic signed [DeficitW-1:0] deficit;
        logic signed [DeficitW-1:0] quantum;
        logic        [DeficitW-1:0] credit;
        logic        [DeficitW-1:0] debit;  // complement of the charge
        logic        [DeficitW-1:0] refund;
        logic        [DeficitW-1:0] carries;

        charged  = charge_valid_i && 32'(charge_part_i) == part;
        refunded = refund_valid_i && !refund_absorbed_i && 32'(refund_part_i) == part;
        deficit  = deficit_q[part];
        quantum  = $signed(DeficitW'(quantum_q[part]));

        if (deficit[DeficitW-1]) begin
          credit = replenish_i ? deficit + quantum : deficit;
        end else if (replenish_i) begin
          credit = quantum;
        end else if (over_q[part]) begin
          credit = DeficitW'(cap_q[part]);
        end else begin
          credit = deficit;
        end

        // The charge and the refund are added through one carry-save level, because the pick's
        // and the result path's selects arrive late and must meet a single carry chain. The carry
        // in completes the charge's two's complement.
        debit   = charged ? ~DeficitW'(charge_i) : '1;
        refund  = refunded ? DeficitW'(refund_i) : '0;
        carries = (((credit & debit) | (credit & refund) | (debit & refund)) << 1) | DeficitW'(1);
        deficit_q[part] <= (credit ^ debit ^ refund) + carries;

        case ({
          charged, refund_valid_i && 32'(refund_part_i) == part
        })
          2'b10:   total_q[part] <= total_q[part] + charge_i;
          2'b01:   total_q[part] <= total_q[part] - COST_W'(refund_i);
          2'b11:   total_q[part] <= total_q[part] + charge_i - COST_W'(refund_i);
          default: ;
        endcase
      end
    end
  end

  for (genvar part = 0; part < NumParts; part++) begin : g_out
    assign nonneg_o[part] = !deficit_q[part][DeficitW-1];
    assign step_capped_o[part] = replenish_i && !deficit_q[part][DeficitW-1];
  end

  assign charge_total_o = total_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A charge is made only from a non-negative deficit, so one largest cost bounds the debt.
  localparam logic signed [DeficitW-1:0] DebtLimit = -$signed(DeficitW'({COST_W{1'b1}}));

  for (genvar part = 0; part < NumParts; part++) begin : g_checks
    logic signed [DeficitW-1:0] deficit;
    logic signed [DeficitW-1:0] quantum;
    logic                       refunded;
    logic                       stepped_q;  // a step without a refund of the partition
    logic                       idle_q;
    logic                       idle_before_q;  // idle two cycles ago
    logic signed [DeficitW-1:0] quantum_before_q;  // the quantum of two cycles ago
    logic                       capped_q;  // the cap without a step in the last cycle
    logic signed [DeficitW-1:0] deficit_before_q;
    logic signed [DeficitW-1:0] step_quantum_q;

    assign deficit  = deficit_q[part];
    assign quantum  = $signed(DeficitW'(quantum_q[part]));
    assign refunded = refund_valid_i && 32'(refund_part_i) == part;

    // Registered here rather than taken by $past, which Verilator samples wrongly for this net.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stepped_q        <= 1'b0;
        idle_q           <= 1'b0;
        idle_before_q    <= 1'b0;
        quantum_before_q <= '0;
        capped_q         <= 1'b0;
        deficit_before_q <= '0;
        step_quantum_q   <= '0;
      end else begin
        stepped_q        <= replenish_i && !(refunded && !refund_absorbed_i);
        idle_q           <= idle_i[part];
        idle_before_q    <= idle_q;
        quantum_before_q <= step_quantum_q;
        capped_q         <= over_q[part] && !replenish_i;
        deficit_before_q <= deficit;
        step_quantum_q   <= quantum;
      end
    end

    // A refund in the cycle of a step can leave the deficit above its quantum.
    step_within_quantum :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stepped_q |-> deficit <= step_quantum_q)
    else $error("quantum step left partition %0d above its quantum", part);

    idle_within_quantum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     idle_before_q |-> deficit <= quantum_before_q || deficit <= step_quantum_q)
    else $error("partition %0d above its quantum two cycles after it held nothing", part);

    cap_lowers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) capped_q |-> deficit <= deficit_before_q)
    else $error("idle cap raised the deficit of partition %0d", part);

    idle_without_charges :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     idle_i[part] || over_q[part]
                     |-> !refunded && (!charge_valid_i || 32'(charge_part_i) != part))
    else $error("partition %0d charged or refunded while it held nothing", part);

    deficit_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deficit >= DebtLimit)
    else $error("deficit of partition %0d below one largest cost", part);

    charge_from_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     charge_valid_i && 32'(charge_part_i) == part && charge_i != '0
                     |-> nonneg_o[part])
    else $error("partition %0d charged while in debt", part);
  end
`endif

endmodule
