// Formal harness of the scheduler at two cores and three partitions.
module sched_formal
  import srg_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                job_valid_i,
    input job_t                                job_i,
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
  localparam int unsigned DeficitW = COST_W + 2;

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

  // STUB CORES
  // A core finishes whenever the solver likes, within the cycles it was charged for.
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

  // JOBS
  always_comb begin
    assume (job_i.part < NumParts);
    assume (job_i.cost >= 2 && job_i.cost <= MaxCost);
    assume (job_i.opcode == OP_RSA_MODEXP || job_i.opcode == OP_RSA_CRT_SIGN);
    assume (job_i.entropy_words <= 2);
    assume (job_i.key_slot < 2);
  end

  // DEVICE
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
      .CFG(CFG)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_i          (frame),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready),
      .job_i            (job_i),
      .kg_req_valid_o   (),
      .kg_req_o         (),
      .kg_free_i        ('0),
      .sub_valid_i      (1'b0),
      .sub_ready_o      (),
      .sub_i            ('0),
      .sub_end_valid_o  (),
      .sub_end_o        (),
      .part_cfg_i       (part_cfg),
      .base_quantum_i   (cost_t'(4)),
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

  // SERVICE COUNT
  // Round-robin dispatches of other partitions while a partition stays a candidate.
  logic [NumParts-1:0][3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (dut.go_head && dut.u_pick.act_rr_q) begin
      for (int part = 0; part < NumParts; part++) begin
        if (dut.u_pick.act_rr_candidates_q[part] && 32'(dut.act_part_q) != part) begin
          wait_q[part] <= wait_q[part] + 1'b1;
        end else begin
          wait_q[part] <= '0;
        end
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

  // PROPERTIES
  // The pass count of a waiting partition plus its ring distance from the last round-robin pick
  // never exceeds the number of partitions. This makes the service bound inductive.
  for (genvar part = 0; part < NumParts; part++) begin : g_part
    always_comb begin
      if (rst_ni && started) begin
`ifndef BOUND_ONLY
        deficit_capped :
        assert ($signed(dut.u_deficit.deficit_q[part]) <= $signed(dut.u_deficit.quantum_q[part]));
        deficit_bounded :
        assert ($signed(dut.u_deficit.deficit_q[part]) >= -$signed(DeficitW'(MaxCost)));
`endif
        service_bound : assert (wait_q[part] <= 4'(NumParts - 1));
        wait_with_distance :
        assert (wait_q[part] == 0
                                     || (32'(dut.u_pick.rr_last_q) != part
                                         && 32'(wait_q[part])
                                            + ring_distance(
            32'(dut.u_pick.rr_last_q), part
        ) <= NumParts));
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      rr_last_in_range : assert (32'(dut.u_pick.rr_last_q) < NumParts);
      act_part_in_range : assert (32'(dut.act_part_q) < NumParts);
      rr_pick_first :
      assert (!(dut.u_pick.act_q == 3'd1 && dut.u_pick.act_rr_q)
                              || (dut.u_pick.act_rr_candidates_q[dut.act_part_q]
                                  && 32'(dut.act_part_q)
                                     == ring_next(
          dut.u_pick.act_rr_candidates_q, 32'(dut.u_pick.rr_last_q)
      )));
`ifndef BOUND_ONLY
      dispatch_on_phase : assert (dispatch_valid == '0 || frame == FRAME_DISPATCH_PHASE);
      one_dispatch : assert (dispatch_valid != 2'b11);
      second_half_run : cover (dispatch_valid != '0 && dispatch.half == HALF_SECOND);
      bound_reached : cover (wait_q[NumParts-1] == 4'(NumParts - 1));
      second_half_elsewhere :
      assert (!(dispatch_valid != '0 && dispatch.half == HALF_SECOND
                                        && dut.crt_q[dispatch.handover].first_core
                                           == core_id_t'(dispatch_valid[1])));
`endif
    end
  end

endmodule
