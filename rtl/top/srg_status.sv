// Partition idle, reset end, alarm causes and charge counts gathered for the register file.
module srg_status
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // PARTITION RESET
    input logic [CFG.num_partitions-1:0] part_reset_i,
    input logic [CFG.num_partitions-1:0] qmgr_idle_i,
    input logic [CFG.num_partitions-1:0] sched_idle_i,
    input logic [CFG.num_partitions-1:0] guard_busy_i,
    input logic [CFG.num_partitions-1:0] keygen_idle_i,
    input logic [CFG.num_partitions-1:0] kg_fetch_idle_i,
    output logic [CFG.num_partitions-1:0] part_idle_o,
    output logic [CFG.num_partitions-1:0] part_clear_o,  // cycle after a reset ends

    // ALARM
    input  alarm_vec_t guard_alarm_i,
    input  alarm_vec_t keystore_alarm_i,
    input  alarm_vec_t keygen_alarm_i,
    output alarm_vec_t alarm_causes_o,

    // CHARGE COUNTERS
    input  logic     [     CFG.num_cores-1:0] dispatch_valid_i,
    input  part_id_t                          dispatch_part_i,
    input  logic     [     CFG.num_cores-1:0] core_done_valid_i,
    input  cost_t    [CFG.num_partitions-1:0] charge_total_i,
    input  logic     [CFG.num_partitions-1:0] charge_clear_i,
    output cost_t    [CFG.num_partitions-1:0] busy_o,
    output cost_t    [CFG.num_partitions-1:0] charged_o
);

  localparam int unsigned NumParts = CFG.num_partitions;

  // PARTITION RESET
  logic [NumParts-1:0] part_reset_q;

  assign part_idle_o = qmgr_idle_i & sched_idle_i & ~guard_busy_i & keygen_idle_i & kg_fetch_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_reset_q <= '0;
    end else begin
      part_reset_q <= part_reset_i;
    end
  end

  assign part_clear_o   = part_reset_q & ~part_reset_i;

  // ALARM
  assign alarm_causes_o = guard_alarm_i | keystore_alarm_i | keygen_alarm_i;

  // CHARGE COUNTERS
  srg_charge_count #(
      .CFG(CFG)
  ) u_charge_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dispatch_valid_i (dispatch_valid_i),
      .dispatch_part_i  (dispatch_part_i),
      .core_done_valid_i(core_done_valid_i),
      .charge_total_i   (charge_total_i),
      .clear_i          (charge_clear_i),
      .busy_o           (busy_o),
      .charged_o        (charged_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dispatch_valid_i))
  else $error("two cores dispatched in one cycle");

  // A partition with nothing queued, dispatched or running has BUSY equal to CHARGED, unless a
  // clear came while one of its jobs ran.
  logic [NumParts-1:0] charge_skew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_skew_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (charge_clear_i[part]) begin
          charge_skew_q[part] <= !sched_idle_i[part];
        end
      end
    end
  end

  // verilog_format: off
  for (genvar part = 0; part < NumParts; part++) begin : g_check_part
    a_busy_equals_charged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sched_idle_i[part] && $past(sched_idle_i[part]) && $past(sched_idle_i[part], 2)
                     && $past(sched_idle_i[part], 3) && !charge_skew_q[part]
                     |-> busy_o[part] == charged_o[part])
    else $error("partition %0d idle with BUSY %0d and CHARGED %0d", part, busy_o[part],
                charged_o[part]);
  end
  // verilog_format: on
`endif

endmodule
