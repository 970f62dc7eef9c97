// RSA-CRT job records: both halves of each job, its hand-over entry and its completion.
module srg_sched_crt
  import srg_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type core_done_t = srg_pkg::core_done_t,
    parameter type ho_free_t = srg_pkg::ho_free_t,
    parameter type run_t = srg_sched_pkg::run_t,
    parameter type crt_t = srg_sched_pkg::crt_t
) (
    input logic clk_i,
    input logic rst_ni,

    // actions of the dispatch phase
    input logic     open_i,       // first half dispatched, record opens
    input logic     second_i,     // second half dispatched
    input logic     cancel_i,     // second half cancelled for entropy
    input core_id_t new_entry_i,  // entry a first half opens
    input core_id_t entry_i,      // entry of a second half
    input core_id_t core_i,
    input job_t     job_i,
    input logic     slot_i,

    // reports of the halves
    input logic       done_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input run_t       done_run_i,    // half and entry only
    input core_done_t done_report_i, // the job name is not needed
    // verilator lint_on UNUSEDSIGNAL

    input logic [CFG.num_partitions-1:0] part_reset_i,

    // completion, taken by the end path
    output logic     [CFG.num_cores-1:0] complete_o,
    input  logic                         complete_go_i,
    input  core_id_t                     complete_entry_i,
    output crt_t     [CFG.num_cores-1:0] records_o,
    output ho_free_t                     ho_free_o
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumEntries = CFG.num_cores;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned EntryW = clog2_min1(NumEntries);

  crt_t [NumEntries-1:0] crt_q;

  // RECORD UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crt_q <= '0;
    end else begin
      for (int entry = 0; entry < NumEntries; entry++) begin
        crt_t record;
        logic early;
        record = crt_q[entry];

        if (open_i && new_entry_i == core_id_t'(entry)) begin
          record = '{
              valid: 1'b1,
              job: job_i,
              first_core: core_i,
              first: LEG_RUNNING,
              second: LEG_PENDING,
              second_core: '0,
              second_slot: 1'b0,
              used: '0,
              status: ST_OK,
              result: RESULT_NONE,
              drop: 1'b0
          };
        end

        if (second_i && entry_i == core_id_t'(entry)) begin
          record.second = LEG_RUNNING;
          record.second_core = core_i;
          record.second_slot = slot_i;
        end

        if (done_valid_i && done_run_i.half != HALF_NONE && done_run_i.entry == core_id_t'(entry))
        begin
          early = done_report_i.aborted || done_report_i.status != ST_OK;
          record.used = record.used + done_report_i.used;
          if (record.status == ST_OK) begin
            record.status = done_report_i.status;
          end
          if (done_report_i.aborted) begin
            record.drop = 1'b1;
          end
          if (done_run_i.half == HALF_FIRST) begin
            record.first = LEG_DONE;
            if (early && record.second == LEG_PENDING) begin
              record.second = LEG_CANCELLED;
            end
          end else begin
            record.second = LEG_DONE;
            record.result = done_report_i.result;
          end
        end

        if (record.valid && part_reset_i[PartW'(record.job.part)]) begin
          record.drop = 1'b1;
          if (record.second == LEG_PENDING) begin
            record.second = LEG_CANCELLED;
          end
        end

        if (cancel_i && entry_i == core_id_t'(entry) && record.second == LEG_PENDING) begin
          record.second = LEG_CANCELLED;
          if (record.status == ST_OK) begin
            record.status = ST_ENTROPY;
          end
        end

        if (complete_go_i && complete_entry_i == core_id_t'(entry)) begin
          record.valid = 1'b0;
        end

        crt_q[entry] <= record;
      end
    end
  end

  // COMPLETION
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_complete
    assign complete_o[entry] = crt_q[entry].valid && crt_q[entry].first == LEG_DONE
                               && (crt_q[entry].second == LEG_DONE
                                   || crt_q[entry].second == LEG_CANCELLED);
  end

  assign records_o = crt_q;

  always_comb begin
    ho_free_o = '0;
    ho_free_o.valid = complete_go_i;
    ho_free_o.entry = complete_entry_i;
    ho_free_o.part = crt_q[complete_entry_i].job.part;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  open_on_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_i |-> !crt_q[new_entry_i].valid)
  else $error("CRT record %0d opened twice", new_entry_i);

  second_of_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   second_i |-> crt_q[entry_i].valid && crt_q[entry_i].second == LEG_PENDING)
  else $error("second half of CRT record %0d dispatched while not pending", entry_i);

  complete_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   complete_go_i |-> complete_o[EntryW'(complete_entry_i)])
  else $error("CRT record %0d completed before both halves ended", complete_entry_i);
`endif

endmodule
