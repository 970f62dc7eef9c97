// Formal harness of the scheduler at two cores and three partitions.
module sched_formal
  import srg_pkg::*;
  import srg_keygen_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                job_valid_i,
    input job_t                                job_i,
    input job_t                                ram_job_i,        // read by the job RAM stand-in
    input logic                                sub_valid_i,
    input kg_sub_t                             sub_i,
    input logic       [2:0]                    kg_free_i,
    input logic       [2:0]                    kg_active_i,
    input logic       [2:0]                    halt_i,
    input logic       [2:0]                    part_reset_i,
    input logic                                entropy_fail_i,
    input logic       [1:0][ENTROPY_CNT_W-1:0] entropy_count_i,
    input logic       [1:0]                    finish_i,
    input core_done_t [1:0]                    report_i,
    input logic       [1:0][              1:0] slot_free_i,
    input logic       [1:0]                    ho_ready_i,
    input logic       [2:0]                    guard_busy_i,
    input logic                                end_ready_i
);

  localparam srg_cfg_t CFG = '{
      num_cores: 2,
      num_pe: 8,
      num_partitions: 3,
      max_operand_bits: 4096,
      num_key_slots: 512,
      num_windows: 4
  };
  localparam int unsigned NumCores = 2;
  localparam int unsigned NumParts = 3;
  localparam int unsigned MaxCost = 15;
  localparam int unsigned BaseQuantum = 4;
  localparam int unsigned MaxLimit = NumParts * BaseQuantum + 2 * NumCores * MaxCost;
  localparam int unsigned DeficitW = COST_W + $clog2(2 * NumCores + 1) + 1;  // deficit register
  localparam int unsigned QuantumW = WEIGHT_W + 32;
  localparam int unsigned CreditW = DeficitW + 4;  // deficit and pending charges without overflow

  // RESET AND FRAME
  logic started = 1'b0;  // formal only: the first cycle is in reset

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  frame_phase_t frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame <= '0;
    end else begin
      frame <= (frame == frame_phase_t'(FRAME_LEN - 1)) ? '0 : frame + 1'b1;
    end
  end

  // MANAGEMENT
  part_cfg_t [NumParts-1:0] part_cfg;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      part_cfg[part] = '{weight: 8'(part + 1), quota: 4'd8};
    end
  end

  // JOBS
  // Staged jobs and the words the job RAM returns are any RSA job of small cost, or a key
  // generation request. The queue manager gives a request no cost and no entropy words. A
  // request that asked for entropy could be rejected for it in the cycle it is handed over.
  function automatic logic allowed(job_t job);
    return job.key_slot < 2
        && (((job.opcode == OP_RSA_MODEXP || job.opcode == OP_RSA_CRT_SIGN)
             && job.cost >= 2 && job.cost <= MaxCost && job.entropy_words <= 2)
            || (is_keygen(job.opcode) && job.cost == '0 && job.entropy_words == '0));
  endfunction

  // Key generation sends sub-jobs of its own opcodes, and finish records that no core takes.
  function automatic logic sub_allowed(kg_sub_t sub);
    return sub.job.cost >= 2 && sub.job.cost <= MaxCost && sub.job.entropy_words <= 2
        && sub.job.key_slot < 2
        && (sub.finish ? is_keygen(sub.job.opcode) :
        sub.job.opcode inside {OP_KG_MR_ROUND, OP_KG_RSA_PREP, OP_KG_ECC_PUBLIC});
  endfunction

  always_comb begin
    assume (job_i.part < NumParts);
    assume (allowed(job_i));
    assume (allowed(ram_job_i));
    assume (sub_i.job.part < NumParts);
    assume (sub_allowed(sub_i));
  end

  // STUB CORES
  // A core finishes whenever the solver likes, within the cycles it was charged for. Each CRT
  // half may use half the cost of its job.
  logic      [NumCores-1:0] busy_q;
  cost_t     [NumCores-1:0] budget_q;
  logic      [NumCores-1:0] dispatch_valid;
  dispatch_t                dispatch;
  logic      [NumCores-1:0] done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      budget_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid[core]) begin
          busy_q[core] <= 1'b1;
          budget_q[core] <= (dispatch.half == HALF_NONE) ? dispatch.job.cost
                                                          : dispatch.job.cost >> 1;
        end else if (done_valid[core]) begin
          busy_q[core] <= 1'b0;
        end
      end
    end
  end

  assign done_valid = busy_q & finish_i;

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      if (busy_q[core]) begin
        assume (report_i[core].used >= 1 && report_i[core].used <= budget_q[core]);
      end
    end
  end

  // DEVICE
  logic                         sub_ready;
  logic                         kg_req_valid;
  job_t                         kg_req;
  logic                         sub_end_valid;
  kg_sub_end_t                  sub_end;
  logic                         job_ready;
  logic          [NumParts-1:0] part_idle;
  entropy_take_t                entropy_take;
  logic                         dispatch_slot;
  logic          [NumCores-1:0] core_abort;
  ho_free_t                     ho_free;
  logic                         end_valid;
  job_end_t                     end_event;
  cost_t         [NumParts-1:0] charge_total;

  srg_sched #(
      .CFG  (CFG),
      .job_t(job_t)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_i          (frame),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready),
      .job_i            (job_i),
      .kg_req_valid_o   (kg_req_valid),
      .kg_req_o         (kg_req),
      .kg_free_i        (kg_free_i),
      .kg_active_i      (kg_active_i),
      .sub_valid_i      (sub_valid_i),
      .sub_ready_o      (sub_ready),
      .sub_i            (sub_i),
      .sub_end_valid_o  (sub_end_valid),
      .sub_end_o        (sub_end),
      .part_cfg_i       (part_cfg),
      .base_quantum_i   (cost_t'(BaseQuantum)),
      .halt_i           (halt_i),
      .part_reset_i     (part_reset_i),
      .part_idle_o      (part_idle),
      .entropy_fail_i   (entropy_fail_i),
      .entropy_count_i  (entropy_count_i),
      .entropy_take_o   (entropy_take),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_o       (dispatch),
      .dispatch_slot_o  (dispatch_slot),
      .core_idle_i      (~busy_q),
      .core_done_valid_i(done_valid),
      .core_done_i      (report_i),
      .core_abort_o     (core_abort),
      .slot_free_i      (slot_free_i),
      .ho_ready_i       (ho_ready_i),
      .ho_free_o        (ho_free),
      .guard_busy_i     (guard_busy_i),
      .end_valid_o      (end_valid),
      .end_ready_i      (end_ready_i),
      .end_o            (end_event),
      .charge_total_o   (charge_total)
  );

  // KEY GENERATOR
  // A context is held from the hand-over of its request until its finish record is taken. It
  // offers sub-jobs only while held, and reports itself free at any time it is not held.
  logic [NumParts-1:0] kg_held_q;
  logic [NumParts-1:0] kg_handed;
  logic                sub_taken;

  assign sub_taken = sub_valid_i && sub_ready;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      kg_handed[part] = kg_req_valid && 32'(kg_req.part) == part;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kg_held_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (part_reset_i[part] || (sub_taken && sub_i.finish && 32'(sub_i.job.part) == part)) begin
          kg_held_q[part] <= 1'b0;
        end else if (kg_handed[part]) begin
          kg_held_q[part] <= 1'b1;
        end
      end
    end
  end

  // PARTITION RESET
  // The register file holds a partition reset for two cycles at least and then until the
  // scheduler reports the partition idle and the key generator has no offer of it left. The key
  // generator keeps an offer across the reset, so it can be taken while the reset lasts.
  logic [NumParts-1:0][1:0] reset_age_q;
  logic [NumParts-1:0]      offer_q;
  logic [NumParts-1:0]      draining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
      offer_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        offer_q[part] <= sub_valid_i && 32'(sub_i.job.part) == part;
        if (!part_reset_i[part]) reset_age_q[part] <= '0;
        else if (reset_age_q[part] != 2'd3) reset_age_q[part] <= reset_age_q[part] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      draining[part] = reset_age_q[part] != '0
          && (reset_age_q[part] < 2'd3 || !part_idle[part] || offer_q[part]);
      if (draining[part]) assume (part_reset_i[part]);
    end
  end

  always_comb begin
    if (sub_valid_i) assume (kg_held_q[sub_i.job.part[1:0]] || part_reset_i[sub_i.job.part[1:0]]);
    for (int part = 0; part < NumParts; part++) begin
      if (kg_held_q[part]) assume (!kg_free_i[part] && kg_active_i[part]);
      if (kg_active_i[part]) assume (!kg_free_i[part]);
    end
  end

  // PROBES
  // Every internal name that the properties read is taken here, and nowhere else.
  typedef enum logic [1:0] {
    LEG_PENDING   = 2'd0,
    LEG_RUNNING   = 2'd1,
    LEG_DONE      = 2'd2,
    LEG_CANCELLED = 2'd3
  } leg_e;

  localparam logic [2:0] ActHead = 3'd1;

  logic                                   go_head;
  logic      [NumParts-1:0]               sub_valid;
  kg_sub_t   [NumParts-1:0]               sub_waiting;
  logic      [         2:0]               act;
  logic      [         1:0]               act_part;
  logic                                   act_rr;
  logic      [NumParts-1:0]               act_rr_candidates;
  logic      [         1:0]               rr_last;
  logic      [NumParts-1:0][DeficitW-1:0] deficit;
  logic      [NumParts-1:0][QuantumW-1:0] quantum;
  logic                                   replenish;
  logic      [NumParts-1:0]               drained;
  logic                                   refund_absorbed;
  logic                                   refund_from_record;
  core_id_t                               refund_entry;
  core_id_t                               refund_core;
  logic      [NumParts-1:0]               capping;
  logic                                   refund_valid;
  part_id_t                               refund_part;
  logic      [NumParts-1:0]               head_valid;
  job_t      [NumParts-1:0]               head;
  logic      [NumCores-1:0]               run_valid;
  crt_half_e [NumCores-1:0]               run_half;
  core_id_t  [NumCores-1:0]               run_entry;
  cost_t     [NumCores-1:0]               run_charge;
  logic      [NumCores-1:0]               done_pending;
  cost_t     [NumCores-1:0]               done_used;
  logic      [NumCores-1:0]               record_valid;
  core_id_t  [NumCores-1:0]               record_first_core;
  leg_e      [NumCores-1:0]               record_first;
  leg_e      [NumCores-1:0]               record_second;
  cost_t     [NumCores-1:0]               record_cost;
  cost_t     [NumCores-1:0]               record_used;

  logic      [NumParts-1:0]               fresh;
  logic      [NumParts-1:0]               arrive_idle;
  part_id_t  [NumCores-1:0]               run_part;
  part_id_t  [NumCores-1:0]               record_part;

  logic                                   go_reject;
  logic                                   act_sub;
  logic      [NumParts-1:0]               queue_pop;
  logic      [NumParts-1:0]               kg_pop;
  logic      [NumParts-1:0]               queue_head_valid;
  job_t      [NumParts-1:0]               queue_head;
  logic                                   charge_valid;
  part_id_t                               charge_part;
  cost_t                                  charge;

  assign go_reject = dut.go_reject;
  assign act_sub = dut.act_sub;
  assign queue_pop = dut.queue_pop;
  assign kg_pop = dut.kg_pop;
  assign queue_head_valid = dut.queue_head_valid;
  assign queue_head = dut.queue_head;
  assign charge_valid = dut.charge_valid;
  assign charge_part = dut.charge_part;
  assign charge = dut.charge;
  assign go_head = dut.go_head;
  assign sub_valid = dut.sub_valid_q;
  assign sub_waiting = dut.sub_q;
  assign act = dut.u_pick.act_q;
  assign act_part = dut.act_part_q;
  assign act_rr = dut.u_pick.act_rr_q;
  assign act_rr_candidates = dut.u_pick.act_rr_candidates_q;
  assign rr_last = dut.u_pick.rr_last_q;
  assign deficit = dut.u_deficit.deficit_q;
  assign quantum = dut.u_deficit.quantum_q;
  assign replenish = dut.replenish;
  assign refund_valid = dut.refund_valid;
  assign refund_part = dut.refund_part;
  assign drained = dut.drained;
  assign refund_absorbed = dut.refund_absorbed;
  assign refund_from_record = dut.u_done.complete_go;
  assign refund_entry = dut.u_done.complete_entry;
  assign refund_core = dut.u_done.done_core;
  assign capping = dut.u_deficit.over_q;
  assign head_valid = dut.u_queue.head_valid_q;
  assign head = dut.u_queue.head_q;
  assign fresh = dut.u_pick.fresh_q;
  assign arrive_idle = dut.arrive_idle;

  for (genvar core = 0; core < NumCores; core++) begin : g_run_probe
    assign run_valid[core] = dut.run_q[core].valid;
    assign run_half[core] = dut.run_q[core].half;
    assign run_entry[core] = dut.run_q[core].entry;
    assign run_charge[core] = dut.run_q[core].charge;
    assign run_part[core] = dut.run_q[core].part;
    assign done_pending[core] = dut.done_pending_q[core];
    assign done_used[core] = dut.u_done.done_q[core].used;
  end

  for (genvar entry = 0; entry < NumCores; entry++) begin : g_record_probe
    assign record_valid[entry] = dut.crt_q[entry].valid;
    assign record_first_core[entry] = dut.crt_q[entry].first_core;
    assign record_first[entry] = leg_e'(dut.crt_q[entry].first);
    assign record_second[entry] = leg_e'(dut.crt_q[entry].second);
    assign record_cost[entry] = dut.crt_q[entry].job.cost;
    assign record_part[entry] = dut.crt_q[entry].job.part;
    assign record_used[entry] = dut.crt_q[entry].used;
  end

  // SERVICE COUNT
  // Round-robin dispatches of other partitions while a partition stays a candidate.
  logic [NumParts-1:0][3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (go_head && act_rr) begin
      for (int part = 0; part < NumParts; part++) begin
        if (act_rr_candidates[part] && 32'(act_part) != part) begin
          wait_q[part] <= wait_q[part] + 1'b1;
        end else begin
          wait_q[part] <= '0;
        end
      end
    end
  end

  // HOLDS BY PARTITION
  logic [NumParts-1:0] owns_core;
  logic [NumParts-1:0] owns_entry;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      owns_core[part]  = 1'b0;
      owns_entry[part] = 1'b0;
      for (int core = 0; core < NumCores; core++) begin
        owns_core[part] |= run_valid[core] && 32'(run_part[core]) == part;
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        owns_entry[part] |= record_valid[entry] && 32'(record_part[entry]) == part;
      end
    end
  end

  // CREDIT BOUND
  // The charges still to be refunded are those of the plain jobs on the cores and of the CRT jobs
  // in their records. Each quantum step sets the limit to the quantum plus these charges. A
  // dispatch moves its charge from the deficit to the pending charges, and a refund gives back at
  // most the charge it clears, so the deficit plus the pending charges never exceed the limit.
  logic [NumParts-1:0][ CreditW-1:0] pending;
  logic [NumParts-1:0][ CreditW-1:0] limit_q;
  logic [NumParts-1:0]               stepped_q;  // a step without a refund of the partition
  logic [NumParts-1:0]               drained_q;
  logic [NumParts-1:0]               drained_before_q;  // drained two cycles ago
  logic [NumParts-1:0][QuantumW-1:0] step_quantum_q;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      pending[part] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (run_valid[core] && run_half[core] == HALF_NONE && 32'(run_part[core]) == part) begin
          pending[part] += CreditW'(run_charge[core]);
        end
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        if (record_valid[entry] && 32'(record_part[entry]) == part) begin
          pending[part] += CreditW'(record_cost[entry]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      stepped_q <= '0;
      drained_q <= '0;
      drained_before_q <= '0;
      step_quantum_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (replenish) begin
          limit_q[part] <= CreditW'(quantum[part]) + pending[part];
        end
        stepped_q[part] <= replenish
            && !(refund_valid && !refund_absorbed && 32'(refund_part) == part);
        drained_q[part] <= drained[part];
        drained_before_q[part] <= drained_q[part];
        step_quantum_q[part] <= quantum[part];
      end
    end
  end

  function automatic logic signed [CreditW-1:0] credit(logic [DeficitW-1:0] deficit,
                                                       logic [CreditW-1:0] charges);
    return CreditW'($signed(deficit)) + $signed(charges);
  endfunction

  function automatic logic at_most(logic [DeficitW-1:0] deficit, logic [QuantumW-1:0] quantum);
    return $signed(deficit) <= $signed(DeficitW'(quantum));
  endfunction

  // ABSORBED REFUNDS
  // Kept apart from the scheduler's own marks. A job in flight at a step that finds its
  // partition's deficit not negative has its refund taken by the charge total alone.
  logic [NumCores-1:0] run_absorbed_q;
  logic [NumCores-1:0] record_absorbed_q;
  logic [NumParts-1:0] step_finds_credit;
  logic                absorbed_expected;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      step_finds_credit[part] = replenish && !deficit[part][DeficitW-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_absorbed_q <= '0;
      record_absorbed_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        run_absorbed_q[core] <= run_valid[core]
            && (run_absorbed_q[core] || step_finds_credit[run_part[core][1:0]]);
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        record_absorbed_q[entry] <= record_valid[entry]
            && (record_absorbed_q[entry] || step_finds_credit[record_part[entry][1:0]]);
      end
    end
  end

  assign absorbed_expected = refund_from_record ?
      record_absorbed_q[refund_entry[0]] || step_finds_credit[record_part[refund_entry[0]][1:0]] :
      run_absorbed_q[refund_core[0]] || step_finds_credit[run_part[refund_core[0]][1:0]];

  // IDLE CAP BY RULE
  // The compare of a cycle in which the partition held nothing, and what the cap then loads.
  logic [NumParts-1:0]               over1_q;
  logic [NumParts-1:0]               over2_q;
  logic                              replenish1_q;
  logic [NumParts-1:0][QuantumW-1:0] quantum1_q;
  logic [NumParts-1:0][QuantumW-1:0] quantum2_q;
  logic [NumParts-1:0][DeficitW-1:0] deficit1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over1_q <= '0;
      over2_q <= '0;
      replenish1_q <= 1'b0;
      quantum1_q <= '0;
      quantum2_q <= '0;
      deficit1_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        over1_q[part] <= drained[part] && !at_most(deficit[part], quantum[part]);
      end
      over2_q <= over1_q;
      replenish1_q <= replenish;
      quantum1_q <= quantum;
      quantum2_q <= quantum1_q;
      deficit1_q <= deficit;
    end
  end

  // NEXT DEFICIT BY RULE
  // The step, the cap, the charge and the refund unless absorbed, from the specification's words.
  logic signed [NumParts-1:0][DeficitW-1:0] expect_q;
  logic        [NumParts-1:0]               expect_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      expect_valid_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        logic signed [DeficitW-1:0] base;
        logic signed [DeficitW-1:0] next;
        base = $signed(deficit[part]);
        if (base < 0) begin
          if (replenish) base = base + $signed(DeficitW'(quantum[part]));
        end else if (replenish) begin
          base = $signed(DeficitW'(quantum[part]));
        end else if (over1_q[part]) begin
          base = $signed(DeficitW'(quantum1_q[part]));
        end
        next = base;
        if (charge_valid && 32'(charge_part) == part) next = next - $signed(DeficitW'(charge));
        if (refund_valid && 32'(refund_part) == part && !absorbed_expected) begin
          next = next + DeficitW'($signed(dut.refund));
        end
        expect_q[part] <= next;
        expect_valid_q[part] <= 1'b1;
      end
    end
  end

  // RING HELPERS
  // Written apart from the scheduler's own pick.
  function automatic int unsigned ring_distance(int unsigned from, int unsigned to);
    return (to >= from) ? to - from : to + NumParts - from;
  endfunction

  function automatic int unsigned ring_next(logic [NumParts-1:0] request, int unsigned last);
    int unsigned pick = 0;
    for (int offset = NumParts; offset >= 1; offset--) begin
      int unsigned index = (last + offset >= NumParts) ? last + offset - NumParts : last + offset;
      if (request[index]) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  function automatic int unsigned legs_done(leg_e first, leg_e second);
    return 32'(first == LEG_DONE) + 32'(second == LEG_DONE);
  endfunction

  // PROPERTIES
  for (genvar part = 0; part < NumParts; part++) begin : g_part
    always_comb begin
      if (rst_ni && started) begin
        credit_bound : assert (credit(deficit[part], pending[part]) <= $signed(limit_q[part]));
        step_within_quantum :
        assert (!stepped_q[part] || at_most(deficit[part], step_quantum_q[part]));
        drained_within_quantum :
        assert (!drained_before_q[part] || at_most(deficit[part], step_quantum_q[part]));
        deficit_bounded : assert ($signed(deficit[part]) >= -$signed(DeficitW'(MaxCost)));
        quiet_when_drained :
        assert (!(drained[part] || capping[part])
                || (!(refund_valid && 32'(refund_part) == part)
                    && !(charge_valid && 32'(charge_part) == part)));
        next_deficit_by_rule :
        assert (!expect_valid_q[part] || $signed(deficit[part]) == expect_q[part]);
        cap_sets_quantum :
        assert (!(over2_q[part] && !replenish1_q) || deficit[part] == DeficitW'(quantum2_q[part]));
        cap_lowers :
        assert (!(over2_q[part] && !replenish1_q)
                || $signed(deficit[part]) <= $signed(deficit1_q[part]));
        service_bound : assert (wait_q[part] <= 4'(NumParts - 1));
        fresh_holds_nothing : assert (!fresh[part] || (!owns_core[part] && !owns_entry[part]));
        held_context_not_fresh : assert (!(kg_held_q[part] && arrive_idle[part]));
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      rr_pick_first :
      assert (!(act == ActHead && act_rr)
              || (act_rr_candidates[act_part]
                  && 32'(act_part) == ring_next(
          act_rr_candidates, 32'(rr_last)
      )));
      dispatch_on_phase : assert (dispatch_valid == '0 || frame == FRAME_DISPATCH_PHASE);
      one_dispatch : assert (dispatch_valid != 2'b11);
      second_half_elsewhere :
      assert (!(dispatch_valid != '0 && dispatch.half == HALF_SECOND
                && record_first_core[dispatch.handover] == core_id_t'(dispatch_valid[1])));
      request_handed_once :
      assert (!kg_req_valid || (is_keygen(
          kg_req.opcode
      ) && kg_req.part < NumParts && kg_free_i[kg_req.part[1:0]] && kg_pop == NumParts'(1) <<
          kg_req.part && queue_head_valid[kg_req.part[1:0]] && kg_req == queue_head[kg_req.part[1:0]
          ] && !((go_head || go_reject) && !act_sub && act_part == kg_req.part[1:0])));
      request_never_dispatched :
      assert (dispatch_valid == '0 || dispatch.half == HALF_SECOND || !is_keygen(
          dispatch.job.opcode
      ));
      sub_job_own_partition :
      assert (!(go_head && act_sub) || 32'(dispatch.job.part) == 32'(act_part));
      sub_job_of_handed_request :
      assert (!(go_head && act_sub) || kg_held_q[act_part] || draining[act_part]);
      refund_absorbed_by_rule : assert (!refund_valid || refund_absorbed == absorbed_expected);
      charged_at_dispatch :
      assert (!go_head || (charge_valid && charge_part == dispatch.job.part
                           && charge == dispatch.job.cost));
      request_handed : cover (kg_req_valid);
      sub_job_after_request : cover (go_head && act_sub);
      second_half_run : cover (dispatch_valid != '0 && dispatch.half == HALF_SECOND);
      bound_reached : cover (wait_q[NumParts-1] == 4'(NumParts - 1));
      debt_reached : cover ($signed(deficit[0]) < 0);
      quantum_exceeded : cover (!at_most(deficit[0], quantum[0]));
      refund_absorbed_seen : cover (refund_valid && refund_absorbed && refund_part == '0);
      idle_cap_seen : cover (capping[0] && !replenish);
      plain_refund_at_step :
      cover (refund_valid && !refund_from_record && step_finds_credit[run_part[refund_core[0]][1:0]]
             && !run_absorbed_q[refund_core[0]]);
      sub_job_run : cover (sub_end_valid && !sub_end.aborted && sub_end.used != '0);
      fresh_pair_with_sub_job :
      cover (part_reset_i == '0 && $countones(fresh) >= 2 && (fresh & sub_valid) != '0);
    end
  end

  // INVARIANTS
  // Not properties of their own. They hold the induction to the states that reset can reach.
  // The pass count of a waiting partition plus its ring distance from the last round-robin pick
  // never exceeds the number of partitions. The ranges of the charges and of the credit limit
  // are needed by the credit bound, because without them the induction starts from a deficit
  // near the top of its register, which a refund wraps.
  for (genvar part = 0; part < NumParts; part++) begin : g_part_invariant
    always_comb begin
      if (rst_ni && started) begin
        wait_with_distance :
        assert (wait_q[part] == 0 || (32'(rr_last) != part && 32'(wait_q[part]) + ring_distance(
            32'(rr_last), part
        ) <= NumParts));
        waiting_sub_allowed :
        assert (!sub_valid[part] || (32'(sub_waiting[part].job.part) == part && sub_allowed(
            sub_waiting[part]
        )));
        waiting_sub_held :
        assert (!sub_valid[part] || sub_waiting[part].finish || kg_held_q[part] || draining[part]);
        head_allowed :
        assert (!head_valid[part] || (32'(head[part].part) == part && allowed(head[part])));
        limit_in_range : assert (limit_q[part] <= CreditW'(MaxLimit));
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      frame_in_range : assert (32'(frame) < FRAME_LEN);
      rr_last_in_range : assert (32'(rr_last) < NumParts);
      act_part_in_range : assert (32'(act_part) < NumParts);
    end
  end

  // A core reports once per dispatch and within its budget, and a CRT record has gathered at
  // most half its cost from each leg that has reported.
  for (genvar core = 0; core < NumCores; core++) begin : g_core_invariant
    always_comb begin
      if (rst_ni && started) begin
        busy_running : assert (!busy_q[core] || (run_valid[core] && !done_pending[core]));
        report_running : assert (!done_pending[core] || (run_valid[core] && !busy_q[core]));
        budget_plain :
        assert (!(busy_q[core] && run_half[core] == HALF_NONE)
                || budget_q[core] == run_charge[core]);
        used_plain :
        assert (!(done_pending[core] && run_half[core] == HALF_NONE)
                || done_used[core] <= run_charge[core]);
        budget_half :
        assert (!(busy_q[core] && run_half[core] != HALF_NONE)
                || budget_q[core] == record_cost[run_entry[core]] >> 1);
        used_half :
        assert (!(done_pending[core] && run_half[core] != HALF_NONE)
                || done_used[core] <= record_cost[run_entry[core]] >> 1);
        first_leg_running :
        assert (!(run_valid[core] && run_half[core] == HALF_FIRST)
                || (record_valid[run_entry[core]]
                    && record_first[run_entry[core]] == LEG_RUNNING));
        half_known : assert (!run_valid[core] || run_half[core] != crt_half_e'(2'd3));
        run_charge_in_range : assert (!run_valid[core] || run_charge[core] <= MaxCost);
        run_part_in_range : assert (!run_valid[core] || 32'(run_part[core]) < NumParts);
        entry_in_range :
        assert (!(run_valid[core] && run_half[core] != HALF_NONE) || run_entry[core] < NumCores);
        second_leg_running :
        assert (!(run_valid[core] && run_half[core] == HALF_SECOND)
                || (record_valid[run_entry[core]]
                    && record_second[run_entry[core]] == LEG_RUNNING));
      end
    end
  end

  // The scheduler's marks of absorbed refunds follow the harness's own.
  always_comb begin
    if (rst_ni && started) begin
      run_marks_agree : assert (dut.u_done.run_absorbed_q == run_absorbed_q);
      record_marks_agree : assert (dut.u_done.crt_absorbed_q == record_absorbed_q);

    end
  end

  for (genvar entry = 0; entry < NumCores; entry++) begin : g_record_invariant
    always_comb begin
      if (rst_ni && started) begin
        record_cost_in_range : assert (!record_valid[entry] || record_cost[entry] <= MaxCost);
        record_part_in_range : assert (!record_valid[entry] || 32'(record_part[entry]) < NumParts);
        record_used_in_budget :
        assert (!record_valid[entry] || record_used[entry] <= cost_t'(legs_done(
            record_first[entry], record_second[entry]
        )) * (record_cost[entry] >> 1));
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      leg_on_one_core :
      assert (!(run_valid == 2'b11 && run_half[0] != HALF_NONE && run_half[0] == run_half[1]
                && run_entry[0] == run_entry[1]));
    end
  end

endmodule
