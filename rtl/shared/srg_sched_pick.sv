// Dispatch selection: picks one action per frame and issues it on the dispatch phase.
module srg_sched_pick
  import srg_pkg::*;
  import srg_sched_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type entropy_take_t = srg_pkg::entropy_take_t,
    parameter type crt_t = srg_sched_pkg::crt_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t frame_i,

    // eligibility snapshot and credit
    input logic     [CFG.num_partitions-1:0]                    ready_i,
    input logic     [CFG.num_partitions-1:0][CFG.num_cores-1:0] fits_i,
    input logic     [CFG.num_partitions-1:0]                    reject_i,
    input logic     [     CFG.num_cores-1:0]                    second_ready_i,
    input logic     [     CFG.num_cores-1:0][CFG.num_cores-1:0] second_fits_i,
    input logic     [     CFG.num_cores-1:0]                    second_reject_i,
    input core_id_t                                             entry_pick_i,
    input logic     [CFG.num_partitions-1:0]                    nonneg_i,
    input logic     [CFG.num_partitions-1:0]                    arrive_idle_i,

    // live state, checked again at dispatch
    input logic [CFG.num_partitions-1:0]      head_valid_i,
    input job_t [CFG.num_partitions-1:0]      head_i,
    input logic [CFG.num_partitions-1:0]      sub_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input crt_t [     CFG.num_cores-1:0]      crt_i,           // some fields only
    // verilator lint_on UNUSEDSIGNAL
    input logic [CFG.num_partitions-1:0]      part_reset_i,
    input logic [CFG.num_partitions-1:0]      halt_i,
    input logic                               entropy_fail_i,
    input logic                               end_valid_i,
    input logic [     CFG.num_cores-1:0][1:0] slot_free_i,

    // the action of this frame
    output logic     [clog2_min1(CFG.num_partitions)-1:0] act_part_o,
    output core_id_t                                      act_entry_o,
    output core_id_t                                      act_core_o,
    output core_id_t                                      act_new_entry_o,
    output job_t                                          act_head_o,
    output logic                                          act_sub_o,
    output logic                                          go_head_o,
    output logic                                          go_second_o,
    output logic                                          go_reject_o,
    output logic                                          go_cancel_o,

    // dispatch
    output logic          [CFG.num_cores-1:0] dispatch_valid_o,
    output dispatch_t                         dispatch_o,
    output logic                              dispatch_slot_o,
    output entropy_take_t                     entropy_take_o
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumEntries = CFG.num_cores;
  localparam int unsigned PartW = clog2_min1(NumParts);
  localparam int unsigned CoreW = clog2_min1(NumCores);
  localparam frame_phase_t PickPhase = frame_phase_t'((int'(FRAME_DISPATCH_PHASE) + FRAME_LEN - 1)
                                                      % FRAME_LEN);

  function automatic logic is_crt(opcode_e opcode);
    return opcode == OP_RSA_CRT_SIGN;
  endfunction

  function automatic logic needs_entropy(logic [ENTROPY_CNT_W-1:0] words);
    return words != '0;
  endfunction

  // first request after last, in ring order
  function automatic logic [PartW-1:0] ring_first(logic [NumParts-1:0] request,
                                                  logic [PartW-1:0] last);
    logic [PartW-1:0] pick = '0;
    for (int offset = NumParts; offset >= 1; offset--) begin
      int index = int'(last) + offset;
      if (index >= NumParts) begin
        index -= NumParts;
      end
      if (request[index]) begin
        pick = PartW'(index);
      end
    end
    return pick;
  endfunction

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

  function automatic logic [PartW-1:0] lowest_part(logic [NumParts-1:0] request);
    logic [PartW-1:0] pick = '0;
    for (int part = NumParts - 1; part >= 0; part--) begin
      if (request[part]) begin
        pick = PartW'(part);
      end
    end
    return pick;
  endfunction

  // CANDIDATES
  logic [  NumParts-1:0] fresh_q;
  logic [     PartW-1:0] rr_last_q;
  logic [  NumParts-1:0] dispatchable;
  logic [  NumParts-1:0] fresh_candidates;
  logic [  NumParts-1:0] rr_candidates;
  logic [NumEntries-1:0] second_candidates;

  for (genvar part = 0; part < NumParts; part++) begin : g_candidates
    assign dispatchable[part] = ready_i[part] && fits_i[part] != '0;
  end
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_second_candidates
    assign second_candidates[entry] = second_ready_i[entry] && second_fits_i[entry] != '0;
  end
  assign fresh_candidates = dispatchable & nonneg_i & fresh_q;
  assign rr_candidates = dispatchable & nonneg_i;

  // PICK
  // One phase before dispatch. Order: entropy rejects, newly backlogged partitions, pending
  // second halves, then round robin over partitions in credit.
  act_e                 pick_act;
  logic     [PartW-1:0] pick_part;
  core_id_t             pick_entry;
  core_id_t             pick_core;
  logic                 pick_rr;

  always_comb begin
    pick_act = ACT_NONE;
    pick_part = '0;
    pick_entry = '0;
    pick_core = '0;
    pick_rr = 1'b0;
    if (reject_i != '0) begin
      pick_act  = ACT_REJECT;
      pick_part = lowest_part(reject_i);
    end else if (second_reject_i != '0) begin
      pick_act   = ACT_CANCEL;
      pick_entry = lowest_entry(second_reject_i);
    end else if (fresh_candidates != '0) begin
      pick_act  = ACT_HEAD;
      pick_part = ring_first(fresh_candidates, rr_last_q);
      pick_core = lowest_core(fits_i[pick_part]);
    end else if (second_candidates != '0) begin
      pick_act   = ACT_SECOND;
      pick_entry = lowest_entry(second_candidates);
      pick_core  = lowest_core(second_fits_i[pick_entry]);
    end else if (rr_candidates != '0) begin
      pick_act  = ACT_HEAD;
      pick_part = ring_first(rr_candidates, rr_last_q);
      pick_core = lowest_core(fits_i[pick_part]);
      pick_rr   = 1'b1;
    end
  end

  act_e                    act_q;
  logic     [   PartW-1:0] act_part_q;
  core_id_t                act_entry_q;
  core_id_t                act_core_q;
  logic                    act_rr_q;
  logic     [NumParts-1:0] act_rr_candidates_q;  // for the service-bound check
  core_id_t                act_new_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= ACT_NONE;
      act_part_q <= '0;
      act_entry_q <= '0;
      act_core_q <= '0;
      act_rr_q <= 1'b0;
      act_rr_candidates_q <= '0;
      act_new_entry_q <= '0;
    end else if (frame_i == PickPhase) begin
      act_q <= pick_act;
      act_part_q <= pick_part;
      act_entry_q <= pick_entry;
      act_core_q <= pick_core;
      act_rr_q <= pick_rr;
      act_rr_candidates_q <= rr_candidates;
      act_new_entry_q <= entry_pick_i;
    end else if (frame_i == FRAME_DISPATCH_PHASE) begin
      act_q <= ACT_NONE;
    end
  end

  // DISPATCH
  logic             execute;
  job_t             act_head;
  // verilator lint_off UNUSEDSIGNAL
  crt_t             act_record;  // some fields only
  // verilator lint_on UNUSEDSIGNAL
  logic             head_live;
  logic [PartW-1:0] record_part;
  logic             second_live;
  logic             go_head;
  logic             go_second;
  logic             go_reject;
  logic             go_cancel;
  logic             go_dispatch;
  logic             head_starved;  // entropy latch set and the job needs words
  logic             record_starved;
  job_t             go_job;
  logic             go_slot;

  assign execute = frame_i == FRAME_DISPATCH_PHASE;
  assign act_head = head_i[act_part_q];
  assign act_record = crt_i[act_entry_q];
  assign head_live = head_valid_i[act_part_q] && !part_reset_i[act_part_q] && !halt_i[act_part_q];
  assign record_part = PartW'(act_record.job.part);
  assign second_live = act_record.valid && act_record.second == LEG_PENDING && !act_record.drop
                       && !part_reset_i[record_part] && !halt_i[record_part];

  assign head_starved = entropy_fail_i && needs_entropy(act_head.entropy_words);
  assign record_starved = entropy_fail_i && needs_entropy(act_record.job.entropy_words);
  assign go_head = execute && act_q == ACT_HEAD && head_live && !head_starved;
  assign go_second = execute && act_q == ACT_SECOND && second_live && !record_starved;
  assign go_reject = execute && act_q == ACT_REJECT && head_live && head_starved && !end_valid_i;
  assign go_cancel = execute && act_q == ACT_CANCEL && second_live && record_starved;
  assign go_dispatch = go_head || go_second;
  assign go_job = go_second ? act_record.job : act_head;
  assign go_slot = !slot_free_i[act_core_q][0];

  always_comb begin
    dispatch_valid_o = '0;
    dispatch_valid_o[CoreW'(act_core_q)] = go_dispatch;
  end

  always_comb begin
    dispatch_o = '0;
    dispatch_o.job = go_job;
    if (go_second) begin
      dispatch_o.half = HALF_SECOND;
      dispatch_o.handover = act_entry_q;
    end else if (is_crt(act_head.opcode)) begin
      dispatch_o.half = HALF_FIRST;
      dispatch_o.handover = act_new_entry_q;
    end else begin
      dispatch_o.half = HALF_NONE;
    end
  end

  assign dispatch_slot_o = go_slot;

  always_comb begin
    entropy_take_o = '0;
    entropy_take_o.valid = go_dispatch && go_job.entropy_words != '0;
    entropy_take_o.core = act_core_q;
    entropy_take_o.words = go_job.entropy_words;
  end

  // PARTITION STATE
  // The round-robin pointer moves only on round-robin dispatches, which keeps the service bound
  // independent of how often partitions come back from idle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q   <= '0;
      rr_last_q <= PartW'(NumParts - 1);
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        if (part_reset_i[part]) begin
          fresh_q[part] <= 1'b0;
        end else if (arrive_idle_i[part]) begin
          fresh_q[part] <= 1'b1;
        end else if ((go_head || go_reject) && act_part_q == PartW'(part)) begin
          fresh_q[part] <= 1'b0;
        end
      end
      if (go_head && act_rr_q) begin
        rr_last_q <= act_part_q;
      end
    end
  end

  // OUTPUTS
  assign act_part_o = act_part_q;
  assign act_entry_o = act_entry_q;
  assign act_core_o = act_core_q;
  assign act_new_entry_o = act_new_entry_q;
  assign act_head_o = act_head;
  assign act_sub_o = sub_valid_i[act_part_q];
  assign go_head_o = go_head;
  assign go_second_o = go_second;
  assign go_reject_o = go_reject;
  assign go_cancel_o = go_cancel;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WaitW = 4;

  one_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dispatch_valid_o))
  else $error("two dispatches in one cycle");

  dispatch_on_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dispatch_valid_o != '0 |-> frame_i == FRAME_DISPATCH_PHASE)
  else $error("dispatch outside its frame phase");

  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    second_half_elsewhere :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_valid_o[core] && dispatch_o.half == HALF_SECOND && NumCores > 1
                     |-> crt_i[dispatch_o.handover].first_core != core_id_t'(core))
    else $error("second half on the core of its first half");
  end

  // Round-robin dispatches of other partitions while a partition stays a candidate.
  logic [NumParts-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (go_head && act_rr_q) begin
      for (int part = 0; part < NumParts; part++) begin
        if (act_rr_candidates_q[part] && act_part_q != PartW'(part)) begin
          wait_q[part] <= wait_q[part] + 1'b1;
        end else begin
          wait_q[part] <= '0;
        end
      end
    end
  end

  for (genvar part = 0; part < NumParts; part++) begin : g_bound_checks
    service_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[part] <= WaitW'(NumParts - 1))
    else $error("partition %0d passed over more than %0d times", part, NumParts - 1);
  end
`endif

endmodule
