// Round robin, request hand-over, charge and light-load properties of srg_sched, bound into its testbench.
module srg_sched_props
  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type sub_t = kg_sub_t
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic      [            CFG.num_partitions-1:0] part_reset_i,
    input logic                                           kg_req_valid_o,
    input job_t                                           kg_req_o,
    input logic      [            CFG.num_partitions-1:0] kg_free_i,
    input logic      [            CFG.num_partitions-1:0] kg_pop,
    input logic                                           sub_valid_i,
    input logic                                           sub_ready_o,
    input sub_t                                           sub_i,
    input logic      [            CFG.num_partitions-1:0] queue_head_valid,
    input job_t      [            CFG.num_partitions-1:0] queue_head,
    input logic      [                 CFG.num_cores-1:0] dispatch_valid_o,
    input dispatch_t                                      dispatch_o,
    input logic                                           go_head,
    input logic                                           go_reject,
    input logic                                           act_sub,
    input logic      [clog2_min1(CFG.num_partitions)-1:0] act_part,
    input act_e                                           act,
    input logic                                           act_rr,
    input logic      [            CFG.num_partitions-1:0] act_rr_candidates,
    input logic      [clog2_min1(CFG.num_partitions)-1:0] rr_last,
    input logic      [            CFG.num_partitions-1:0] fresh,
    input run_t      [                 CFG.num_cores-1:0] run,
    input crt_t      [                 CFG.num_cores-1:0] record,
    input logic                                           charge_valid,
    input part_id_t                                       charge_part,
    input cost_t                                          charge
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumCores = CFG.num_cores;

  // Written apart from the scheduler's own pick.
  function automatic int unsigned ring_next(logic [NumParts-1:0] request, int unsigned last);
    int unsigned pick = 0;
    for (int offset = NumParts; offset >= 1; offset--) begin
      int unsigned index = (last + offset) % NumParts;
      if (request[index]) pick = index;
    end
    return pick;
  endfunction

  // CONTEXTS HOLDING A REQUEST
  // Set at the hand-over and cleared when the context's finish record is taken or its partition
  // is reset.
  logic [NumParts-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (part_reset_i[part]
            || (sub_valid_i && sub_ready_o && sub_i.finish && 32'(sub_i.job.part) == part)) begin
          held_q[part] <= 1'b0;
        end else if (kg_req_valid_o && 32'(kg_req_o.part) == part) begin
          held_q[part] <= 1'b1;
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
        owns_core[part] |= run[core].valid && 32'(run[core].part) == part;
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        owns_entry[part] |= record[entry].valid && 32'(record[entry].job.part) == part;
      end
    end
  end

  // PROPERTIES
  for (genvar part = 0; part < NumParts; part++) begin : g_part
    fresh_holds_nothing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fresh[part] |-> !owns_core[part] && !owns_entry[part])
    else $error("partition %0d newly backlogged while it holds a core or CRT entry", part);
  end

  fresh_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(fresh) >= 2);

  rr_pick_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act == ACT_HEAD && act_rr |->
      act_rr_candidates[act_part] && 32'(act_part) == ring_next(
      act_rr_candidates, 32'(rr_last)
  ))
  else $error("round robin did not pick the first candidate after partition %0d", rr_last);

  request_handed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kg_req_valid_o |-> is_keygen(
      kg_req_o.opcode
  ) && 32'(kg_req_o.part) < NumParts && kg_free_i[kg_req_o.part] && kg_pop == NumParts'(1) <<
      kg_req_o.part && queue_head_valid[kg_req_o.part] && kg_req_o == queue_head[kg_req_o.part] &&
      !((go_head || go_reject) && !act_sub && 32'(act_part) == 32'(kg_req_o.part)))
  else $error("generation request of partition %0d not handed over once", kg_req_o.part);

  request_never_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o != '0 && dispatch_o.half != HALF_SECOND |-> !is_keygen(
      dispatch_o.job.opcode
  ))
  else $error("generation request dispatched to a core");

  sub_job_own_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go_head && act_sub |-> 32'(dispatch_o.job.part) == 32'(act_part))
  else $error("sub-job of partition %0d dispatched for another", dispatch_o.job.part);

  // The unit testbench also opens requests of its own, without a hand-over, so a sub-job of a
  // context that holds no handed request is counted here and not refused.
  sub_job_of_handed_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go_head && act_sub && held_q[act_part]);

  charged_at_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go_head |-> charge_valid && charge_part == dispatch_o.job.part
                && charge == dispatch_o.job.cost)
  else $error("dispatch of partition %0d charged otherwise", dispatch_o.job.part);

  request_handed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kg_req_valid_o);

endmodule

bind srg_sched srg_sched_props #(
    .CFG  (CFG),
    .sub_t(sub_t)
) u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .part_reset_i     (part_reset_i),
    .kg_req_valid_o   (kg_req_valid_o),
    .kg_req_o         (kg_req_o),
    .kg_free_i        (kg_free_i),
    .kg_pop           (kg_pop),
    .sub_valid_i      (sub_valid_i),
    .sub_ready_o      (sub_ready_o),
    .sub_i            (sub_i),
    .queue_head_valid (queue_head_valid),
    .queue_head       (queue_head),
    .dispatch_valid_o (dispatch_valid_o),
    .dispatch_o       (dispatch_o),
    .go_head          (go_head),
    .go_reject        (go_reject),
    .act_sub          (act_sub),
    .act_part         (act_part_q),
    .act              (u_pick.act_q),
    .act_rr           (u_pick.act_rr_q),
    .act_rr_candidates(u_pick.act_rr_candidates_q),
    .rr_last          (u_pick.rr_last_q),
    .fresh            (u_pick.fresh_q),
    .run              (run_q),
    .record           (crt_q),
    .charge_valid     (charge_valid),
    .charge_part      (charge_part),
    .charge           (charge)
);

// Invariants of the scheduler's induction that hold on its own registers: ranges and CRT legs.
module srg_sched_proof_props
  import srg_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic       [clog2_min1(CFG.num_partitions)-1:0] act_part,
    input logic       [clog2_min1(CFG.num_partitions)-1:0] rr_last,
    input run_t       [                 CFG.num_cores-1:0] run,
    input crt_t       [                 CFG.num_cores-1:0] record,
    input logic       [                 CFG.num_cores-1:0] dispatch_valid_o,
    input dispatch_t                                       dispatch_o,
    input logic       [                 CFG.num_cores-1:0] core_done_valid_i,
    input core_done_t [                 CFG.num_cores-1:0] core_done_i
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumCores = CFG.num_cores;

  function automatic cost_t legs_done(leg_e first, leg_e second);
    return cost_t'(first == LEG_DONE) + cost_t'(second == LEG_DONE);
  endfunction

  // CRT RECORDS WITHIN THE PROOF'S BUDGET
  // The proof's stub cores end each CRT half within half its job's cost, and this testbench also
  // runs a second half of an odd cost one cycle longer. A record is checked while every half it
  // has reported kept to that rule, with the budget taken at dispatch as the proof's cores take it.
  cost_t [NumCores-1:0] budget_q;  // by core
  logic  [NumCores-1:0] within_q;  // by record entry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      within_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid_o[core]) budget_q[core] <= dispatch_o.job.cost >> 1;
        if (core_done_valid_i[core] && run[core].valid && run[core].half != HALF_NONE
            && core_done_i[core].used > budget_q[core]) begin
          within_q[run[core].entry] <= 1'b0;
        end
      end
      if (dispatch_valid_o != '0 && dispatch_o.half == HALF_FIRST) begin
        within_q[dispatch_o.handover] <= 1'b1;
      end
    end
  end

  rr_last_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rr_last) < NumParts);

  act_part_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(act_part) < NumParts);

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    half_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run[core].valid |-> run[core].half != crt_half_e'(2'd3));

    entry_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run[core].valid && run[core].half != HALF_NONE |-> 32'(run[core].entry) < NumCores);

    first_leg_running :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run[core].valid && run[core].half == HALF_FIRST
        |-> record[run[core].entry].valid && record[run[core].entry].first == LEG_RUNNING);

    second_leg_running :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run[core].valid && run[core].half == HALF_SECOND
        |-> record[run[core].entry].valid && record[run[core].entry].second == LEG_RUNNING);

    record_used_in_budget :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record[core].valid && within_q[core]
        |-> record[core].used <= legs_done(
        record[core].first, record[core].second
    ) * (record[core].job.cost >> 1))
    else $error("CRT record %0d used %0d cycles of its legs' budget", core, record[core].used);

    record_in_budget_ended :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      record[core].valid && within_q[core] && record[core].first == LEG_DONE
        && record[core].second == LEG_DONE && $past(
        record[core].second
    ) != LEG_DONE);

    for (genvar other = core + 1; other < NumCores; other++) begin : g_pair
      leg_on_one_core :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        run[core].valid && run[other].valid && run[core].half != HALF_NONE
          && run[core].half == run[other].half |-> run[core].entry != run[other].entry);
    end
  end

endmodule

bind srg_sched srg_sched_proof_props #(
    .CFG(CFG)
) u_proof_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .act_part         (act_part_q),
    .rr_last          (u_pick.rr_last_q),
    .run              (run_q),
    .record           (crt_q),
    .dispatch_valid_o (dispatch_valid_o),
    .dispatch_o       (dispatch_o),
    .core_done_valid_i(core_done_valid_i),
    .core_done_i      (core_done_i)
);

// Credit bound of the scheduler's deficits, the twin of the proof's.
module srg_sched_credit_props
  import srg_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    localparam int unsigned DEFICIT_W = COST_W + $clog2(2 * CFG.num_cores + 1) + 1,
    localparam int unsigned QUANTUM_W = WEIGHT_W + 32
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic     [CFG.num_partitions-1:0][DEFICIT_W-1:0] deficit,             // signed
    input logic     [CFG.num_partitions-1:0][QUANTUM_W-1:0] quantum,
    input logic                                             replenish,
    input run_t     [     CFG.num_cores-1:0]                run,
    input crt_t     [     CFG.num_cores-1:0]                record,
    input logic                                             refund_valid,
    input logic                                             refund_absorbed,
    input logic                                             refund_from_record,
    input core_id_t                                         refund_entry,
    input core_id_t                                         refund_core
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned CreditW = DEFICIT_W + 2;
  localparam int unsigned PartW = clog2_min1(NumParts);

  // ABSORBED REFUNDS
  // Kept apart from the scheduler's own marks. A job in flight at a step that finds its
  // partition's deficit not negative has its refund taken by the charge total alone.
  logic [NumParts-1:0] step_finds_credit;
  logic [NumCores-1:0] run_absorbed_q;
  logic [NumCores-1:0] record_absorbed_q;
  logic                absorbed_expected;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      step_finds_credit[part] = replenish && !deficit[part][DEFICIT_W-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_absorbed_q <= '0;
      record_absorbed_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        run_absorbed_q[core] <= run[core].valid
            && (run_absorbed_q[core] || step_finds_credit[PartW'(run[core].part)]);
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        record_absorbed_q[entry] <= record[entry].valid
            && (record_absorbed_q[entry] || step_finds_credit[PartW'(record[entry].job.part)]);
      end
    end
  end

  assign absorbed_expected = refund_from_record ?
      record_absorbed_q[refund_entry] || step_finds_credit[PartW'(record[refund_entry].job.part)] :
      run_absorbed_q[refund_core] || step_finds_credit[PartW'(run[refund_core].part)];

  refund_absorbed_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refund_valid |-> refund_absorbed == absorbed_expected)
  else $error("refund absorbed against the rule");

  refund_absorbed_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refund_valid && refund_absorbed);

  // PENDING CHARGES
  // Plain jobs on the cores and CRT jobs in their records are refunded later. Each quantum step
  // sets the limit to the quantum plus their charges.
  logic [NumParts-1:0][CreditW-1:0] pending;
  logic [NumParts-1:0][CreditW-1:0] limit_q;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      pending[part] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (run[core].valid && run[core].half == HALF_NONE && 32'(run[core].part) == part) begin
          pending[part] += CreditW'(run[core].charge);
        end
      end
      for (int entry = 0; entry < NumCores; entry++) begin
        if (record[entry].valid && 32'(record[entry].job.part) == part) begin
          pending[part] += CreditW'(record[entry].job.cost);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else if (replenish) begin
      for (int part = 0; part < NumParts; part++) begin
        limit_q[part] <= CreditW'(quantum[part]) + pending[part];
      end
    end
  end

  // PROPERTIES
  logic [NumParts-1:0] over_quantum;

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    logic signed [CreditW-1:0] credit;

    assign credit = CreditW'($signed(deficit[part])) + $signed(pending[part]);
    assign over_quantum[part] = $signed(deficit[part]) > $signed(DEFICIT_W'(quantum[part]));

    credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit <= $signed(limit_q[part]))
    else $error("deficit and pending charges of partition %0d above its limit", part);
  end

  quantum_exceeded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) over_quantum != '0);

endmodule

bind srg_sched srg_sched_credit_props #(
    .CFG(CFG)
) u_credit_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .deficit           (u_deficit.deficit_q),
    .quantum           (u_deficit.quantum_q),
    .replenish         (replenish),
    .run               (run_q),
    .record            (crt_q),
    .refund_valid      (refund_valid),
    .refund_absorbed   (refund_absorbed),
    .refund_from_record(u_done.complete_go),
    .refund_entry      (u_done.complete_entry),
    .refund_core       (u_done.done_core)
);
