// Weighted deficit scheduler, CRT job records and per-core dispatch.
module srg_sched
  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type job_t = srg_pkg::job_t,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type core_done_t = srg_pkg::core_done_t,
    parameter type job_end_t = srg_pkg::job_end_t,
    parameter type ho_free_t = srg_pkg::ho_free_t,
    parameter type entropy_take_t = srg_pkg::entropy_take_t,
    parameter type sub_t = kg_sub_t,
    parameter type sub_end_t = kg_sub_end_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t frame_i,

    // staged jobs
    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    // key generation: requests out, sub-jobs in, sub-job ends back
    output logic                              kg_req_valid_o,
    output job_t                              kg_req_o,
    input  logic     [CFG.num_partitions-1:0] kg_free_i,
    input  logic     [CFG.num_partitions-1:0] kg_active_i,  // request fetched or context open
    input  logic                              sub_valid_i,
    output logic                              sub_ready_o,
    input  sub_t                              sub_i,
    output logic                              sub_end_valid_o,
    output sub_end_t                          sub_end_o,

    // management
    input  part_cfg_t [CFG.num_partitions-1:0] part_cfg_i,
    input  cost_t                              base_quantum_i,
    input  logic      [CFG.num_partitions-1:0] halt_i,
    input  logic      [CFG.num_partitions-1:0] part_reset_i,
    output logic      [CFG.num_partitions-1:0] part_idle_o,

    // entropy
    input  logic                                                 entropy_fail_i,
    input  logic          [CFG.num_cores-1:0][ENTROPY_CNT_W-1:0] entropy_count_i,
    output entropy_take_t                                        entropy_take_o,

    // cores
    output logic       [CFG.num_cores-1:0] dispatch_valid_o,
    output dispatch_t                      dispatch_o,
    output logic                           dispatch_slot_o,
    input  logic       [CFG.num_cores-1:0] core_idle_i,
    input  logic       [CFG.num_cores-1:0] core_done_valid_i,
    input  core_done_t [CFG.num_cores-1:0] core_done_i,
    output logic       [CFG.num_cores-1:0] core_abort_o,

    // guard
    input  logic     [     CFG.num_cores-1:0][1:0] slot_free_i,
    input  logic     [     CFG.num_cores-1:0]      ho_ready_i,
    output ho_free_t                               ho_free_o,
    input  logic     [CFG.num_partitions-1:0]      guard_busy_i,
    output logic                                   end_valid_o,
    input  logic                                   end_ready_i,
    output job_end_t                               end_o,

    // net charge per partition, for the testbench and the cost checks
    output cost_t [CFG.num_partitions-1:0] charge_total_o
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumEntries = CFG.num_cores;  // CRT records, one per hand-over entry
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned RefundW = COST_W + 2;
  localparam frame_phase_t PickPhase = frame_phase_t'((int'(FRAME_DISPATCH_PHASE) + FRAME_LEN - 1)
                                                      % FRAME_LEN);
  localparam frame_phase_t BeforePickPhase = frame_phase_t'((int'(PickPhase) + FRAME_LEN - 1)
                                                            % FRAME_LEN);
  localparam frame_phase_t AfterPhase = frame_phase_t'((int'(FRAME_DISPATCH_PHASE) + 1)
                                                       % FRAME_LEN);

  // JOB QUEUES
  logic [NumParts-1:0] queue_pop;
  logic [NumParts-1:0] queue_head_valid;
  job_t [NumParts-1:0] queue_head;
  logic [NumParts-1:0] queue_arrive_idle;
  logic [NumParts-1:0] queue_busy;

  srg_sched_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .flush_i      (part_reset_i),
      .pop_i        (queue_pop),
      .head_valid_o (queue_head_valid),
      .head_o       (queue_head),
      .arrive_idle_o(queue_arrive_idle),
      .busy_o       (queue_busy)
  );

  // SUB-JOBS
  // One waiting sub-job per partition, which goes ahead of the partition's queue. A context has
  // at most one sub-job out. Sub-jobs are taken only on phases 0 to 2, so the snapshot read by
  // the pick on phase 4 already sees the head they replace.
  logic     [NumParts-1:0] sub_valid_q;
  sub_t     [NumParts-1:0] sub_q;
  logic     [NumParts-1:0] sub_take;  // the waiting sub-job leaves (dispatch, reject, finish)
  logic     [NumParts-1:0] sub_arrive;
  logic     [NumParts-1:0] sub_busy;
  logic                    finish_waiting;
  logic     [   PartW-1:0] finish_part;
  logic                    finish_go;
  logic     [NumParts-1:0] kg_pop;
  logic                    sub_report_valid;
  sub_end_t                sub_report;
  logic     [NumParts-1:0] head_valid;
  job_t     [NumParts-1:0] head;
  logic     [NumParts-1:0] arrive_idle;

  srg_sched_sub #(
      .CFG      (CFG),
      .sub_t    (sub_t),
      .sub_end_t(sub_end_t)
  ) u_sub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (frame_i != PickPhase && frame_i != BeforePickPhase),
      .sub_valid_i    (sub_valid_i),
      .sub_ready_o    (sub_ready_o),
      .sub_i          (sub_i),
      .valid_o        (sub_valid_q),
      .sub_o          (sub_q),
      .arrive_o       (sub_arrive),
      .busy_o         (sub_busy),
      .take_i         (sub_take),
      .part_reset_i   (part_reset_i),
      .finish_valid_o (finish_waiting),
      .finish_part_o  (finish_part),
      .finish_go_i    (finish_go),
      .head_valid_i   (queue_head_valid),
      .head_i         (queue_head),
      .queue_busy_i   (queue_busy),
      .kg_free_i      (kg_free_i),
      .kg_req_valid_o (kg_req_valid_o),
      .kg_req_o       (kg_req_o),
      .kg_pop_o       (kg_pop),
      .report_valid_i (sub_report_valid),
      .report_i       (sub_report),
      .sub_end_valid_o(sub_end_valid_o),
      .sub_end_o      (sub_end_o)
  );

  for (genvar part = 0; part < NumParts; part++) begin : g_head
    assign head_valid[part] = sub_valid_q[part] || queue_head_valid[part];
    assign head[part] = sub_valid_q[part] ? sub_q[part].job : queue_head[part];
  end

  // DEFICITS
  logic                       charge_valid;
  part_id_t                   charge_part;
  cost_t                      charge;
  logic                       refund_valid;
  part_id_t                   refund_part;
  logic signed [ RefundW-1:0] refund;
  logic                       refund_absorbed;
  logic                       replenish;
  logic        [NumParts-1:0] drained;  // nothing queued, waiting or held
  logic        [NumParts-1:0] step_capped;
  logic        [NumParts-1:0] nonneg;

  srg_sched_deficit #(
      .CFG(CFG)
  ) u_deficit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .part_cfg_i       (part_cfg_i),
      .base_quantum_i   (base_quantum_i),
      .charge_valid_i   (charge_valid),
      .charge_part_i    (charge_part),
      .charge_i         (charge),
      .refund_valid_i   (refund_valid),
      .refund_part_i    (refund_part),
      .refund_i         (refund),
      .refund_absorbed_i(refund_absorbed),
      .replenish_i      (replenish),
      .idle_i           (drained),
      .step_capped_o    (step_capped),
      .nonneg_o         (nonneg),
      .charge_total_o   (charge_total_o)
  );

  // CORE AVAILABILITY
  run_t [  NumCores-1:0] run_q;
  logic [  NumCores-1:0] done_pending_q;
  crt_t [NumEntries-1:0] crt_q;
  logic [  NumCores-1:0] core_free;

  for (genvar core = 0; core < NumCores; core++) begin : g_core_free
    assign core_free[core] = core_idle_i[core] && !run_q[core].valid && !done_pending_q[core]
                             && slot_free_i[core] != 2'b00;
  end

  // ELIGIBILITY SNAPSHOT
  // Registered every cycle. Between the snapshot and the dispatch only dispatch itself can take
  // a core, slot, entry, lock or entropy word, so a stale snapshot is safe apart from reset, halt
  // and the entropy latch, which are checked again at dispatch.
  logic      [  NumParts-1:0]               ready_q;
  logic      [  NumParts-1:0][NumCores-1:0] fits_q;
  logic      [  NumParts-1:0]               reject_q;
  logic      [NumEntries-1:0]               second_ready_q;
  logic      [NumEntries-1:0][NumCores-1:0] second_fits_q;
  logic      [NumEntries-1:0]               second_reject_q;
  core_id_t                                 entry_pick_q;
  logic      [NumEntries-1:0]               second_pending;
  job_t      [NumEntries-1:0]               second_job;
  core_id_t  [NumEntries-1:0]               first_core;
  logic      [NumEntries-1:0]               entry_free;
  logic      [  NumCores-1:0]               lock_valid;
  crt_half_e [  NumCores-1:0]               lock_half;
  slot_id_t  [  NumCores-1:0]               lock_key;

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_record_view
    assign second_pending[entry] = crt_q[entry].valid && crt_q[entry].second == LEG_PENDING
                                   && !crt_q[entry].drop;
    assign second_job[entry] = crt_q[entry].job;
    assign first_core[entry] = crt_q[entry].first_core;
    assign entry_free[entry] = !crt_q[entry].valid && ho_ready_i[entry];
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_lock_view
    assign lock_valid[core] = run_q[core].valid;
    assign lock_half[core]  = run_q[core].half;
    assign lock_key[core]   = run_q[core].key;
  end

  srg_sched_ready #(
      .CFG(CFG)
  ) u_ready (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (head_valid),
      .head_i          (head),
      .part_reset_i    (part_reset_i),
      .halt_i          (halt_i),
      .second_pending_i(second_pending),
      .second_job_i    (second_job),
      .first_core_i    (first_core),
      .entry_free_i    (entry_free),
      .core_free_i     (core_free),
      .entropy_fail_i  (entropy_fail_i),
      .entropy_count_i (entropy_count_i),
      .lock_valid_i    (lock_valid),
      .lock_half_i     (lock_half),
      .lock_key_i      (lock_key),
      .ready_o         (ready_q),
      .fits_o          (fits_q),
      .reject_o        (reject_q),
      .second_ready_o  (second_ready_q),
      .second_fits_o   (second_fits_q),
      .second_reject_o (second_reject_q),
      .entry_pick_o    (entry_pick_q)
  );

  // PICK AND DISPATCH
  logic     [PartW-1:0] act_part_q;
  core_id_t             act_entry_q;
  core_id_t             act_core_q;
  core_id_t             act_new_entry_q;
  job_t                 act_head;
  logic                 act_sub;  // the acted-on head is the partition's sub-job
  logic                 go_head;
  logic                 go_second;
  logic                 go_reject;
  logic                 go_cancel;
  logic                 go_dispatch;
  logic                 end_valid;

  srg_sched_pick #(
      .CFG           (CFG),
      .dispatch_t    (dispatch_t),
      .entropy_take_t(entropy_take_t),
      .crt_t         (crt_t)
  ) u_pick (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .frame_i         (frame_i),
      .ready_i         (ready_q),
      .fits_i          (fits_q),
      .reject_i        (reject_q),
      .second_ready_i  (second_ready_q),
      .second_fits_i   (second_fits_q),
      .second_reject_i (second_reject_q),
      .entry_pick_i    (entry_pick_q),
      .nonneg_i        (nonneg),
      .arrive_idle_i   (arrive_idle),
      .head_valid_i    (head_valid),
      .head_i          (head),
      .sub_valid_i     (sub_valid_q),
      .crt_i           (crt_q),
      .part_reset_i    (part_reset_i),
      .halt_i          (halt_i),
      .entropy_fail_i  (entropy_fail_i),
      .end_valid_i     (end_valid),
      .slot_free_i     (slot_free_i),
      .act_part_o      (act_part_q),
      .act_entry_o     (act_entry_q),
      .act_core_o      (act_core_q),
      .act_new_entry_o (act_new_entry_q),
      .act_head_o      (act_head),
      .act_sub_o       (act_sub),
      .go_head_o       (go_head),
      .go_second_o     (go_second),
      .go_reject_o     (go_reject),
      .go_cancel_o     (go_cancel),
      .dispatch_valid_o(dispatch_valid_o),
      .dispatch_o      (dispatch_o),
      .dispatch_slot_o (dispatch_slot_o),
      .entropy_take_o  (entropy_take_o)
  );

  assign go_dispatch = go_head || go_second;

  // NEWLY BACKLOGGED
  // An arrival counts only while the partition holds no core, no CRT record and no key generation,
  // because a busy partition's queue runs empty between its staged jobs and between the sub-jobs
  // of a generation. kg_free_i cannot stand for the generation, because it is low for every
  // partition while one request is fetched. A dispatch holds from its own cycle, since the run
  // record is loaded only at its end. The other holds are read from registers, so an arrival in
  // the cycle the last hold ends does not count.
  logic [NumParts-1:0] holding;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      holding[part] = kg_active_i[part] || (go_head && act_part_q == PartW'(part));
      for (int core = 0; core < NumCores; core++) begin
        holding[part] |= run_q[core].valid && 32'(run_q[core].part) == part;
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        holding[part] |= crt_q[entry].valid && 32'(crt_q[entry].job.part) == part;
      end
    end
  end

  assign arrive_idle = (queue_arrive_idle | sub_arrive) & ~holding;

  // DRAINED PARTITIONS
  // Taken from registers only, so the deficit's idle cap is off the pick's path. A dispatching
  // partition still has its head in the queue.
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      drained[part] = !kg_active_i[part] && !queue_busy[part] && !sub_busy[part];
      for (int core = 0; core < NumCores; core++) begin
        drained[part] &= !(run_q[core].valid && 32'(run_q[core].part) == part);
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        drained[part] &= !(crt_q[entry].valid && 32'(crt_q[entry].job.part) == part);
      end
    end
  end

  always_comb begin
    queue_pop = '0;
    queue_pop[act_part_q] = (go_head || go_reject) && !act_sub;
    queue_pop |= kg_pop;
  end

  // A CRT job is charged its whole cost at the first half, so a second half needs no credit.
  assign charge_valid = go_head;
  assign charge_part = act_head.part;
  assign charge = act_head.cost;

  // RUN RECORD
  // verilator lint_off UNUSEDSIGNAL
  sub_t act_sub_record;  // last and carried only
  // verilator lint_on UNUSEDSIGNAL
  run_t start_run;

  assign act_sub_record = sub_q[act_part_q];
  assign start_run = '{
          valid: 1'b1,
          part: dispatch_o.job.part,
          job_id: dispatch_o.job.job_id,
          half: dispatch_o.half,
          entry: dispatch_o.handover,
          key: dispatch_o.job.key_slot,
          charge: go_head ? dispatch_o.job.cost : '0,
          slot: dispatch_slot_o,
          sub: go_head && act_sub,
          last: go_head && act_sub && act_sub_record.last,
          carried: (go_head && act_sub) ? act_sub_record.carried : '0
      };

  // RESULT PATH
  logic                        done_go;
  // verilator lint_off UNUSEDSIGNAL
  run_t                        done_run;  // half and entry only
  // verilator lint_on UNUSEDSIGNAL
  core_done_t                  done_report;
  logic       [NumEntries-1:0] complete;
  logic                        complete_go;
  core_id_t                    complete_entry;
  // verilator lint_off UNUSEDSIGNAL
  sub_t                        finish_record;  // some fields only
  // verilator lint_on UNUSEDSIGNAL
  job_end_t                    end_event;

  assign finish_record = sub_q[finish_part];

  srg_sched_done #(
      .CFG        (CFG),
      .core_done_t(core_done_t),
      .job_end_t  (job_end_t),
      .sub_t      (sub_t),
      .sub_end_t  (sub_end_t),
      .run_t      (run_t),
      .crt_t      (crt_t)
  ) u_done (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (go_dispatch),
      .start_core_i      (act_core_q),
      .start_run_i       (start_run),
      .core_done_valid_i (core_done_valid_i),
      .core_done_i       (core_done_i),
      .part_reset_i      (part_reset_i),
      .run_o             (run_q),
      .done_pending_o    (done_pending_q),
      .abort_o           (core_abort_o),
      .done_go_o         (done_go),
      .done_run_o        (done_run),
      .done_report_o     (done_report),
      .complete_i        (complete),
      .crt_i             (crt_q),
      .complete_go_o     (complete_go),
      .complete_entry_o  (complete_entry),
      .reject_i          (go_reject),
      .reject_job_i      (act_head),
      .reject_sub_valid_i(act_sub),
      .reject_sub_i      (act_sub_record),
      .finish_waiting_i  (finish_waiting),
      .finish_part_i     (finish_part),
      .finish_i          (finish_record),
      .finish_go_o       (finish_go),
      .step_capped_i     (step_capped),
      .refund_valid_o    (refund_valid),
      .refund_absorbed_o (refund_absorbed),
      .refund_part_o     (refund_part),
      .refund_o          (refund),
      .sub_report_valid_o(sub_report_valid),
      .sub_report_o      (sub_report),
      .end_valid_o       (end_valid),
      .end_ready_i       (end_ready_i),
      .end_o             (end_event)
  );

  assign end_valid_o = end_valid;
  assign end_o = end_event;

  // CRT RECORDS
  srg_sched_crt #(
      .CFG        (CFG),
      .core_done_t(core_done_t),
      .ho_free_t  (ho_free_t),
      .run_t      (run_t),
      .crt_t      (crt_t)
  ) u_crt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .open_i          (go_head && act_head.opcode == OP_RSA_CRT_SIGN),
      .second_i        (go_second),
      .cancel_i        (go_cancel),
      .new_entry_i     (act_new_entry_q),
      .entry_i         (act_entry_q),
      .core_i          (act_core_q),
      .job_i           (act_head),
      .slot_i          (dispatch_slot_o),
      .done_valid_i    (done_go),
      .done_run_i      (done_run),
      .done_report_i   (done_report),
      .part_reset_i    (part_reset_i),
      .complete_o      (complete),
      .complete_go_i   (complete_go),
      .complete_entry_i(complete_entry),
      .records_o       (crt_q),
      .ho_free_o       (ho_free_o)
  );

  // SUB-JOB ENDS
  always_comb begin
    sub_take = '0;
    sub_take[act_part_q] = (go_head || go_reject) && act_sub;
    if (finish_go) begin
      sub_take[finish_part] = 1'b1;
    end
  end

  // REPLENISH
  // When no ready partition has credit, every partition gets its quantum. Ready means it could
  // go on a suitable core, so a partition held by a lock or an entry keeps no one else waiting.
  // The snapshot is stale in the two phases after a dispatch, so replenish waits for phases
  // that see the popped head, and the deficit signs are read live, so one step never repeats.
  logic                replenish_phase;
  logic [NumParts-1:0] refilling_q;  // head being loaded, taken with the snapshot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refilling_q <= '0;
    end else begin
      refilling_q <= queue_busy & ~head_valid & ~part_reset_i & ~halt_i;
    end
  end

  assign replenish_phase = frame_i != FRAME_DISPATCH_PHASE && frame_i != AfterPhase;
  assign replenish = replenish_phase && (ready_q & ~nonneg) != '0
                     && ((ready_q | refilling_q) & nonneg) == '0;

  // IDLE REPORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_idle_o <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        logic busy;
        busy = queue_busy[part] || guard_busy_i[part] || (end_valid && 32'(end_event.part) == part)
               || sub_busy[part];
        for (int core = 0; core < NumCores; core++) begin
          busy |= run_q[core].valid && 32'(run_q[core].part) == part;
        end
        for (int entry = 0; entry < NumEntries; entry++) begin
          busy |= crt_q[entry].valid && 32'(crt_q[entry].job.part) == part;
        end
        part_idle_o[part] <= !busy;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic lock_held(run_t [NumCores-1:0] run, slot_id_t key, crt_half_e half);
    logic held = 1'b0;
    for (int core = 0; core < NumCores; core++) begin
      held |= run[core].valid && run[core].half == half && run[core].key == key;
    end
    return held;
  endfunction

  logic first_dispatch;

  assign first_dispatch = go_head && act_head.opcode == OP_RSA_CRT_SIGN;

  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    dispatch_to_free_core :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_valid_o[core] |-> core_idle_i[core] && !run_q[core].valid
                                                && slot_free_i[core] != 2'b00)
    else $error("dispatch to busy core %0d", core);

    logic lock_clash;

    assign lock_clash = lock_held(run_q, dispatch_o.job.key_slot, dispatch_o.half);

    lock_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_valid_o[core] && dispatch_o.half != HALF_NONE |-> !lock_clash)
    else $error("blinding pair lock taken twice");
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_checks
    entry_free_before_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     first_dispatch && act_new_entry_q == core_id_t'(entry)
                     |-> !crt_q[entry].valid && ho_ready_i[entry])
    else $error("hand-over entry %0d given twice", entry);
  end
`endif

endmodule
