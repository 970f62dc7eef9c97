// Partition deficits, quanta and net charge totals.
module srg_sched_deficit
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    localparam int unsigned DEFICIT_W = COST_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t [CFG.num_partitions-1:0] part_cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    input cost_t                              base_quantum_i, // low 32 bits used
    // verilator lint_on UNUSEDSIGNAL

    input logic                        charge_valid_i,
    input part_id_t                    charge_part_i,
    input cost_t                       charge_i,
    input logic                        refund_valid_i,
    input part_id_t                    refund_part_i,
    input logic signed [DEFICIT_W-1:0] refund_i,        // charge minus cycles used
    input logic                        replenish_i,

    output logic  [CFG.num_partitions-1:0] nonneg_o,
    output cost_t [CFG.num_partitions-1:0] charge_total_o
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned BaseW = 32;  // base quantum bits taken from the register

  logic        [NumParts-1:0][DEFICIT_W-1:0] quantum_q;
  logic signed [NumParts-1:0][DEFICIT_W-1:0] deficit_q;
  cost_t       [NumParts-1:0]                total_q;

  // QUANTA
  // Registered so the multiplier is off the deficit update path. A weight change takes effect
  // one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        quantum_q[part] <= DEFICIT_W'(part_cfg_i[part].weight * base_quantum_i[BaseW-1:0]);
      end
    end
  end

  // DEFICIT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      total_q   <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        logic signed [DEFICIT_W-1:0] sum;
        logic signed [DEFICIT_W-1:0] quantum;
        logic                        charged;
        logic                        refunded;

        charged = charge_valid_i && 32'(charge_part_i) == part;
        refunded = refund_valid_i && 32'(refund_part_i) == part;
        quantum = $signed(quantum_q[part]);

        sum = deficit_q[part];
        if (replenish_i) begin
          sum = sum + quantum;
        end
        if (charged) begin
          sum = sum - $signed(DEFICIT_W'(charge_i));
        end
        if (refunded) begin
          sum = sum + refund_i;
        end
        deficit_q[part] <= (sum > quantum) ? quantum : sum;

        case ({
          charged, refunded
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
    assign nonneg_o[part] = !deficit_q[part][DEFICIT_W-1];
  end

  assign charge_total_o = total_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A charge is made only from a non-negative deficit, so one largest cost bounds the debt.
  localparam logic signed [DEFICIT_W-1:0] DebtLimit = -$signed({2'b00, {COST_W{1'b1}}});

  for (genvar part = 0; part < NumParts; part++) begin : g_checks
    logic signed [DEFICIT_W-1:0] deficit;
    logic signed [DEFICIT_W-1:0] quantum;

    assign deficit = deficit_q[part];
    assign quantum = quantum_q[part];

    deficit_capped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deficit <= quantum || $changed(quantum))
    else $error("deficit of partition %0d above its quantum", part);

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
