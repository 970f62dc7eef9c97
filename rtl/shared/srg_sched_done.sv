// Result path of the scheduler: jobs on the cores, their reports, refunds and job ends.
module srg_sched_done
  import srg_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type core_done_t = srg_pkg::core_done_t,
    parameter type job_end_t = srg_pkg::job_end_t,
    parameter type sub_t = srg_keygen_pkg::kg_sub_t,
    parameter type sub_end_t = srg_keygen_pkg::kg_sub_end_t,
    parameter type run_t = srg_sched_pkg::run_t,
    parameter type crt_t = srg_sched_pkg::crt_t,
    localparam int unsigned REFUND_W = COST_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // jobs on the cores
    input  logic                                start_i,
    input  core_id_t                            start_core_i,
    input  run_t                                start_run_i,
    input  logic       [     CFG.num_cores-1:0] core_done_valid_i,
    input  core_done_t [     CFG.num_cores-1:0] core_done_i,
    input  logic       [CFG.num_partitions-1:0] part_reset_i,
    output run_t       [     CFG.num_cores-1:0] run_o,
    output logic       [     CFG.num_cores-1:0] done_pending_o,
    output logic       [     CFG.num_cores-1:0] abort_o,

    // the report taken this cycle
    output logic       done_go_o,
    output run_t       done_run_o,
    output core_done_t done_report_o,

    // CRT records
    input  logic     [CFG.num_cores-1:0] complete_i,
    // verilator lint_off UNUSEDSIGNAL
    input  crt_t     [CFG.num_cores-1:0] crt_i,            // some fields only
    // verilator lint_on UNUSEDSIGNAL
    output logic                         complete_go_o,
    output core_id_t                     complete_entry_o,

    // entropy rejects and finish records
    input  logic                                      reject_i,
    // verilator lint_off UNUSEDSIGNAL
    input  job_t                                      reject_job_i,        // part and id only
    input  logic                                      reject_sub_valid_i,
    input  sub_t                                      reject_sub_i,        // last and carried
    input  logic                                      finish_waiting_i,
    input  logic [clog2_min1(CFG.num_partitions)-1:0] finish_part_i,
    input  sub_t                                      finish_i,            // some fields only
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      finish_go_o,

    // refunds and sub-job reports
    input  logic        [CFG.num_partitions-1:0] step_capped_i,       // step finds no debt
    output logic                                 refund_valid_o,
    output logic                                 refund_absorbed_o,   // to the total only
    output part_id_t                             refund_part_o,
    output logic signed [          REFUND_W-1:0] refund_o,
    output logic                                 sub_report_valid_o,
    output sub_end_t                             sub_report_o,

    // job ends
    output logic     end_valid_o,
    input  logic     end_ready_i,
    output job_end_t end_o
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumEntries = CFG.num_cores;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned CoreW = clog2_min1(NumCores);

  function automatic core_id_t lowest_core(logic [NumCores-1:0] request);
    core_id_t pick = '0;
    for (int core = NumCores - 1; core >= 0; core--) begin
      if (request[core]) begin
        pick = core_id_t'(core);
      end
    end
    return pick;
  endfunction

  function automatic core_id_t lowest_entry(logic [NumEntries-1:0] request);
    core_id_t pick = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (request[entry]) begin
        pick = core_id_t'(entry);
      end
    end
    return pick;
  endfunction

  run_t       [NumCores-1:0] run_q;
  logic       [NumCores-1:0] done_pending_q;
  core_done_t [NumCores-1:0] done_q;
  logic       [NumCores-1:0] abort_q;
  job_end_t                  end_q;
  logic                      end_valid_q;

  // DONE HANDLING
  // Captured per core, then taken one a cycle. A core stays busy until its report is taken.
  logic                      end_free;
  logic                      complete_go;
  core_id_t                  complete_entry;
  logic       [NumCores-1:0] done_ready;
  logic                      done_go;
  core_id_t                  done_core;
  // verilator lint_off UNUSEDSIGNAL
  run_t                      done_run;  // some fields only
  core_done_t                done_report;  // the core's own copy of the job name is not needed
  // verilator lint_on UNUSEDSIGNAL
  logic                      finish_go;

  assign end_free = !end_valid_q && !reject_i;  // finish records come after the other ends

  assign complete_go = end_free && complete_i != '0;
  assign complete_entry = lowest_entry(complete_i);

  for (genvar core = 0; core < NumCores; core++) begin : g_done_ready
    assign done_ready[core] = done_pending_q[core]
                              && (run_q[core].half != HALF_NONE || (end_free && !complete_go));
  end

  assign done_go = done_ready != '0;
  assign done_core = lowest_core(done_ready);
  assign done_run = run_q[done_core];
  assign done_report = done_q[done_core];

  // Finish records take the end path when nothing else does.
  assign finish_go = end_free && !complete_go && !done_go && finish_waiting_i;

  // ABSORBED REFUNDS
  // A quantum step that finds the deficit not negative sets it to the quantum and so has already
  // forgiven the charges of the partition's jobs in flight. Their refunds then go to the charge
  // total and not to the deficit, as they would have been cut had the jobs been charged their use.
  logic [  NumCores-1:0] run_absorbed_q;
  logic [NumEntries-1:0] crt_absorbed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_absorbed_q <= '0;
      crt_absorbed_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        run_absorbed_q[core] <= run_q[core].valid
            && (run_absorbed_q[core] || step_capped_i[PartW'(run_q[core].part)]);
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        crt_absorbed_q[entry] <= crt_i[entry].valid
            && (crt_absorbed_q[entry] || step_capped_i[PartW'(crt_i[entry].job.part)]);
      end
    end
  end

  // REFUNDS
  // A plain job is refunded at its report, a CRT job when its record completes.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    crt_t record;  // cost and used only
    // verilator lint_on UNUSEDSIGNAL
    record = crt_i[complete_entry];
    refund_valid_o = 1'b0;
    refund_absorbed_o = 1'b0;
    refund_part_o = '0;
    refund_o = '0;
    if (complete_go) begin
      refund_valid_o = 1'b1;
      refund_absorbed_o = crt_absorbed_q[CoreW'(complete_entry)]
          || step_capped_i[PartW'(record.job.part)];
      refund_part_o = record.job.part;
      refund_o = $signed({2'b00, record.job.cost}) - $signed({2'b00, record.used});
    end else if (done_go && done_run.half == HALF_NONE) begin
      refund_valid_o = 1'b1;
      refund_absorbed_o = run_absorbed_q[CoreW'(done_core)] || step_capped_i[PartW'(done_run.part)];
      refund_part_o = done_run.part;
      refund_o = $signed({2'b00, done_run.charge}) - $signed({2'b00, done_report.used});
    end
  end

  // JOB ENDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_q <= '0;
    end else begin
      if (end_valid_q && end_ready_i) begin
        end_valid_q <= 1'b0;
      end
      if (reject_i) begin
        end_valid_q <= 1'b1;
        end_q <= '{
            part: reject_job_i.part,
            job_id: reject_job_i.job_id,
            core: '0,
            slot: 1'b0,
            has_slot: 1'b0,
            drop: reject_sub_valid_i && !reject_sub_i.last,
            status: ST_ENTROPY,
            result: RESULT_NONE,
            charged: reject_sub_valid_i ? reject_sub_i.carried : '0
        };
      end else if (finish_go) begin
        end_valid_q <= 1'b1;
        end_q <= '{
            part: finish_i.job.part,
            job_id: finish_i.job.job_id,
            core: '0,
            slot: 1'b0,
            has_slot: 1'b0,
            drop: part_reset_i[finish_part_i],
            status: finish_i.status,
            result: RESULT_NONE,
            charged: finish_i.carried
        };
      end else if (complete_go) begin
        // verilator lint_off UNUSEDSIGNAL
        crt_t record;  // some fields only
        // verilator lint_on UNUSEDSIGNAL
        record = crt_i[complete_entry];
        end_valid_q <= 1'b1;
        end_q <= '{
            part: record.job.part,
            job_id: record.job.job_id,
            core: record.second_core,
            slot: record.second_slot,
            has_slot: record.second == LEG_DONE,
            drop: record.drop || part_reset_i[PartW'(record.job.part)],
            status: record.status,
            result: record.result,
            charged: record.used
        };
      end else if (done_go && done_run.half == HALF_NONE) begin
        end_valid_q <= 1'b1;
        end_q <= '{
            part: done_run.part,
            job_id: done_run.job_id,
            core: done_core,
            slot: done_run.slot,
            has_slot: 1'b1,
            drop:
            done_report.aborted
            ||
            part_reset_i[PartW'(done_run.part)]
            || (
            done_run.sub && !done_run.last
            ),
            status: done_report.status,
            result: done_report.result,
            charged: done_report.used + (done_run.sub ? done_run.carried : '0)
        };
      end
    end
  end

  // CORE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      done_pending_q <= '0;
      done_q <= '0;
      abort_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (core_done_valid_i[core]) begin
          done_pending_q[core] <= 1'b1;
          done_q[core] <= core_done_i[core];
        end else if (done_go && done_core == core_id_t'(core)) begin
          done_pending_q[core] <= 1'b0;
        end

        if (done_go && done_core == core_id_t'(core)) begin
          run_q[core].valid <= 1'b0;
        end else if (start_i && start_core_i == core_id_t'(core)) begin
          run_q[core] <= start_run_i;
        end

        abort_q[core] <= run_q[core].valid && !done_pending_q[core] && !core_done_valid_i[core]
                         && (abort_q[core] || part_reset_i[PartW'(run_q[core].part)]);
      end
    end
  end

  // SUB-JOB REPORTS
  always_comb begin
    sub_report_valid_o = 1'b0;
    sub_report_o = '0;
    if (reject_i && reject_sub_valid_i) begin
      sub_report_valid_o  = 1'b1;
      sub_report_o.part   = reject_job_i.part;
      sub_report_o.status = ST_ENTROPY;
    end else if (done_go && done_run.sub) begin
      sub_report_valid_o = 1'b1;
      sub_report_o.part = done_run.part;
      sub_report_o.status = done_report.status;
      sub_report_o.result = done_report.result;
      sub_report_o.used = done_report.used;
      sub_report_o.aborted = done_report.aborted || part_reset_i[PartW'(done_run.part)];
    end
  end

  // OUTPUTS
  assign run_o = run_q;
  assign done_pending_o = done_pending_q;
  assign abort_o = abort_q;
  assign done_go_o = done_go;
  assign done_run_o = done_run;
  assign done_report_o = done_report;
  assign complete_go_o = complete_go;
  assign complete_entry_o = complete_entry;
  assign finish_go_o = finish_go;
  assign end_valid_o = end_valid_q;
  assign end_o = end_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic end_waiting;

  assign end_waiting = end_valid_o && !end_ready_i;

  // verilog_format: off
  end_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_waiting |=> end_valid_o && $stable(end_o))
  else $error("job end changed before it was taken");
  // verilog_format: on

  one_end_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reject_i, finish_go, complete_go, done_go && done_run.half == HALF_NONE}
  ))
  else $error("two job ends in one cycle");

  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    done_of_running_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     core_done_valid_i[core] |-> run_q[core].valid && !done_pending_q[core])
    else $error("core %0d reported a job the scheduler did not give it", core);

    start_on_idle_core :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     start_i && start_core_i == core_id_t'(core)
                     |-> !run_q[core].valid && !done_pending_q[core])
    else $error("job started on core %0d while it held another", core);

    used_within_charge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     core_done_valid_i[core] && run_q[core].half == HALF_NONE
                     |-> core_done_i[core].used <= run_q[core].charge)
    else $error("core %0d used more cycles than its charge", core);
  end
`endif

endmodule
