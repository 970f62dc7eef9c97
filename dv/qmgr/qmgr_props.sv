// Port-level exactly-once, ordering and window properties of srg_qmgr, bound into its testbench.
module srg_qmgr_props
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input window_t     [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input part_cfg_t   [CFG.num_partitions-1:0]                      part_cfg_i,
    input ring_cfg_t   [CFG.num_partitions-1:0]                      ring_cfg_i,
    input logic        [CFG.num_partitions-1:0]                      resume_i,
    input logic        [CFG.num_partitions-1:0]                      part_reset_i,
    input logic        [CFG.num_partitions-1:0][        QUOTA_W-1:0] ovf_count_i,
    input ring_state_t [CFG.num_partitions-1:0]                      ring_state_o,
    input ring_event_t [CFG.num_partitions-1:0]                      ring_event_o,
    input logic                                                      ovf_push_valid_o,
    input logic                                                      ovf_push_ready_i,
    input ovf_push_t                                                 ovf_push_o,
    input logic        [CFG.num_partitions-1:0][        QUOTA_W-1:0] part_inflight_o,
    input logic                                                      m_axi_awvalid_o,
    input logic                                                      m_axi_awready_i,
    input logic        [        AXI_ADDR_W-1:0]                      m_axi_awaddr_o,
    input logic        [                   7:0]                      m_axi_awlen_o,
    input logic                                                      m_axi_wvalid_o,
    input logic                                                      m_axi_wready_i,
    input logic                                                      m_axi_wlast_o,
    input logic                                                      m_axi_bvalid_i,
    input logic                                                      m_axi_bready_o,
    input logic                                                      m_axi_arvalid_o,
    input logic                                                      m_axi_arready_i,
    input logic        [        AXI_ADDR_W-1:0]                      m_axi_araddr_o,
    input logic        [                   7:0]                      m_axi_arlen_o,

    // job table and the blocks that hold its jobs
    input logic job_valid_o,
    input logic job_ready_i,
    input job_t job_o,
    input logic result_valid_i,
    input logic result_ready_o,
    input result_t result_i,
    input logic [CFG.num_partitions-1:0] part_idle_o,
    input job_state_e [CFG.num_partitions-1:0][JOB_SLOTS-1:0] state_q,
    input job_move_t check_done,
    input retire_t retire,
    input logic [2:0] validate_state,
    input part_id_t validate_part,
    input job_idx_t validate_job,
    input logic offer_load,
    input part_id_t offer_part,
    input job_idx_t offer_job,
    input logic offer_valid,
    input job_t offer_held,
    input logic [3:0] entry_valid,
    input logic [3:0] entry_dropped,
    input part_id_t [3:0] entry_part,
    input job_idx_t [3:0] entry_job,
    input logic [3:0][2:0] entry_issued,
    input logic [3:0][2:0] entry_done,
    input logic [3:0] entry_cpl_sent,
    input logic [3:0] entry_cpl_bus,
    input logic [3:0] entry_cpl_done,
    input logic [3:0] entry_data_done,
    input srg_qmgr_writer_pkg::writer_cmd_t [1:0] command,
    input logic [1:0] command_count,
    input logic [1:0] engine_state,
    input srg_qmgr_writer_pkg::writer_cmd_t engine_command,
    input logic [3:0][2:0] response,
    input logic [2:0] response_count,
    input logic [1:0] response_head,
    input logic data_active,
    input words_t data_words,
    input words_t data_entry_words,
    input logic data_entry_held
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumWindows = CFG.num_windows;

  typedef logic [15:0] count_t;

  function automatic logic in_some_window(axi_addr_t first, logic [7:0] len, logic write);
    axi_addr_t last;
    logic      allowed;
    last    = first + ((axi_addr_t'(len) + 1'b1) << 3) - 1'b1;
    allowed = 1'b0;
    for (int p = 0; p < NumParts; p++) begin
      for (int w = 0; w < NumWindows; w++) begin
        if (first >= windows_i[p][w].base && last <= windows_i[p][w].limit && last >= first
            && (write ? windows_i[p][w].write : windows_i[p][w].read)) begin
          allowed = 1'b1;
        end
      end
    end
    return allowed;
  endfunction

  // COUNTS
  // A descriptor is accepted when SQ_HEAD moves past it. Its completion is a record on the ring
  // (CQ_TAIL event) or a push to the overflow FIFO. The open count is accepted less completed.
  // A ring event follows its retirement by a cycle and an overflow push does not, so both can
  // come in one cycle and both are counted.
  typedef logic signed [16:0] open_t;

  open_t     [NumParts-1:0] open_q;
  open_t     [NumParts-1:0] open_count;
  logic      [NumParts-1:0] overflowed;
  ring_idx_t [NumParts-1:0] sq_head_q;
  logic      [NumParts-1:0] reset_q;
  logic      [NumParts-1:0] accepted;
  logic      [NumParts-1:0] completed;
  logic                     ovf_fire;
  count_t                   aw_count_q;
  count_t                   b_count_q;
  logic      [         4:0] inflight_total;

  assign ovf_fire = ovf_push_valid_o && ovf_push_ready_i;

  always_comb begin
    inflight_total = '0;
    for (int p = 0; p < NumParts; p++) begin
      accepted[p] = ring_state_o[p].sq_head != sq_head_q[p];
      overflowed[p] = ovf_fire && ovf_push_o.part == part_id_t'(p);
      completed[p] = ring_event_o[p].completion || overflowed[p];
      open_count[p] = open_q[p] + open_t'(accepted[p]) - open_t'(ring_event_o[p].completion)
          - open_t'(overflowed[p]);
      inflight_total = inflight_total + 5'(part_inflight_o[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      sq_head_q <= '0;
      reset_q <= '0;
      aw_count_q <= '0;
      b_count_q <= '0;
    end else begin
      reset_q <= part_reset_i;
      aw_count_q <= aw_count_q + count_t'(m_axi_awvalid_o && m_axi_awready_i);
      b_count_q <= b_count_q + count_t'(m_axi_bvalid_i && m_axi_bready_o);
      for (int p = 0; p < NumParts; p++) begin
        sq_head_q[p] <= ring_state_o[p].sq_head;
        open_q[p] <= part_reset_i[p] ? '0 : open_count[p];
      end
    end
  end

  // PROPERTIES
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    logic record_burst;

    assign record_burst = m_axi_awvalid_o && m_axi_awlen_o == 8'd1
        && m_axi_awaddr_o == {ring_cfg_i[p].cq_base[AXI_ADDR_W-1:4], 4'd0}
                             + (axi_addr_t'(ring_state_o[p].cq_tail) << 4);

    no_completion_without_descriptor :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p]) open_count[p] >= 0);

    no_job_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      open_count[p] <= open_t'(part_inflight_o[p]));

    quota_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      5'(part_inflight_o[p]) + 5'(ovf_count_i[p]) <= 5'(part_cfg_i[p].quota));

    fetch_within_quota :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      part_inflight_o[p] > $past(
        part_inflight_o[p]
    ) |-> $past(
        5'(part_inflight_o[p]) + 5'(ovf_count_i[p])
    ) < $past(
        5'(part_cfg_i[p].quota)
    ));

    head_steps_by_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      accepted[p] |-> ring_state_o[p].sq_head == ((sq_head_q[p] + 1'b1)
          & ring_idx_t'((13'd1 << ring_cfg_i[p].sq_log2) - 13'd1)));

    nothing_after_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reset_q[p] |-> !completed[p]);

    // With one job in flight, every earlier burst is that job's data or an older record.
    record_after_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      record_burst && m_axi_awready_i && inflight_total == 5'd1 |-> b_count_q == aw_count_q);

    record_on_ring :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ring_event_o[p].completion);

    record_to_overflow :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      ovf_fire && ovf_push_o.part == part_id_t'(p));

    reset_with_jobs :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      part_reset_i[p] && !reset_q[p] && part_inflight_o[p] != '0);

    quota_reached :
    cover property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      5'(part_inflight_o[p]) + 5'(ovf_count_i[p]) == 5'(part_cfg_i[p].quota)
        && ring_state_o[p].sq_head != (ring_cfg_i[p].sq_tail
                                       & ring_idx_t'((13'd1 << ring_cfg_i[p].sq_log2) - 13'd1)));
  end

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i
      |=> m_axi_arvalid_o && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i
      |=> m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ));

  ar_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arlen_o < 8'(MAX_BURST_BEATS));

  aw_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> m_axi_awlen_o < 8'(MAX_BURST_BEATS));

  ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> 10'(m_axi_araddr_o[11:3]) + 10'(m_axi_arlen_o) < 10'd512);

  aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> 10'(m_axi_awaddr_o[11:3]) + 10'(m_axi_awlen_o) < 10'd512);

  // The testbench may move windows while bursts wait, so a burst is checked in its first cycle.
  ar_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o && !$past(
      m_axi_arvalid_o && !m_axi_arready_i
  ) |-> in_some_window(
      m_axi_araddr_o, m_axi_arlen_o, 1'b0
  ));

  aw_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o && !$past(
      m_axi_awvalid_o && !m_axi_awready_i
  ) |-> in_some_window(
      m_axi_awaddr_o, m_axi_awlen_o, 1'b1
  ));

  full_read_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && m_axi_arready_i && m_axi_arlen_o == 8'(MAX_BURST_BEATS - 1));

  full_write_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && m_axi_awready_i && m_axi_awlen_o == 8'(MAX_BURST_BEATS - 1));

  // JOB TABLE
  // One owed bit per job table entry, set when its descriptor is accepted and cleared by its
  // completion. A completion finds its bit set, and an acceptance finds it clear.
  logic [NumParts-1:0][JOB_SLOTS-1:0] owed_q;
  logic [NumParts-1:0][JOB_SLOTS-1:0] running_q;
  logic [NumParts-1:0][          1:0] reset_age_q;
  logic [NumParts-1:0]                draining;
  logic                               retire_counted;

  assign retire_counted = retire.valid && retire.kind != RETIRE_DROP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      running_q <= '0;
      reset_age_q <= '0;
    end else begin
      if (check_done.valid) owed_q[check_done.part][check_done.job] <= 1'b1;
      if (retire_counted) owed_q[retire.part][retire.job] <= 1'b0;
      if (job_valid_o && job_ready_i) running_q[job_o.part][job_idx_t'(job_o.job_id)] <= 1'b1;
      if (result_valid_i && result_ready_o) begin
        running_q[result_i.part][job_idx_t'(result_i.job_id)] <= 1'b0;
      end
      for (int p = 0; p < NumParts; p++) begin
        if (part_reset_i[p]) begin
          owed_q[p] <= '0;
          running_q[p] <= '0;
        end
        if (!part_reset_i[p]) reset_age_q[p] <= '0;
        else if (reset_age_q[p] != 2'd3) reset_age_q[p] <= reset_age_q[p] + 1'b1;
      end
    end
  end

  // A partition that the register file still holds in reset.
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      draining[p] = reset_age_q[p] != '0 && (reset_age_q[p] < 2'd3 || !part_idle_o[p]);
    end
  end

  function automatic logic accepted_state(job_state_e state);
    return state inside {JOB_STAGE, JOB_READ, JOB_READY, JOB_RUN, JOB_ZERO, JOB_END, JOB_WRITE};
  endfunction

  // Bursts of the writer's command queue, address stage and response FIFO that belong to one
  // entry, data bursts or records.
  function automatic int unsigned bursts_of(int unsigned index, logic cpl);
    int unsigned count = 0;
    for (int k = 0; k < 2; k++) begin
      if (k < command_count && command[k].idx == 2'(index) && command[k].cpl == cpl) count++;
    end
    if (engine_state == 2'd1 && engine_command.idx == 2'(index) && engine_command.cpl == cpl) begin
      count++;
    end
    for (int m = 0; m < 4; m++) begin
      if (m < response_count && response[2'(response_head+2'(m))] == {cpl, 2'(index)}) count++;
    end
    return count;
  endfunction

  once_per_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_counted |-> owed_q[retire.part][retire.job]);

  accepted_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_done.valid |-> !owed_q[check_done.part][check_done.job]);

  // INVARIANTS
  // The proof needs these to hold its induction. They are checked here as well.
  for (genvar p = 0; p < NumParts; p++) begin : g_table
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_slot
      owed_when_accepted :
      assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q[p][j] == accepted_state(
          state_q[p][j]
      ));

      slot_state_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni) state_q[p][j] <= JOB_WRITE);

      running_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        running_q[p][j] |-> state_q[p][j] == JOB_RUN);
    end

    open_is_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p] || reset_q[p])
      open_count[p] == open_t'($countones(
        owed_q[p]
    )) - open_t'(overflowed[p]));

    reset_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_q[p] |-> open_q[p] == 0 && ring_state_o[p].sq_head == '0
                     && !ring_event_o[p].completion && owed_q[p] == '0);

    idle_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_idle_o[p] && reset_age_q[p] == 2'd3 |->
        !(offer_load && offer_part == part_id_t'(p))
        && !(offer_valid && offer_held.part == part_id_t'(p))
        && !(validate_state != '0 && validate_part == part_id_t'(p))
        && !(entry_valid[0] && entry_part[0] == part_id_t'(p))
        && !(entry_valid[1] && entry_part[1] == part_id_t'(p))
        && !(entry_valid[2] && entry_part[2] == part_id_t'(p))
        && !(entry_valid[3] && entry_part[3] == part_id_t'(p)));
  end

  validate_holds_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    validate_state != '0 |->
      state_q[validate_part][validate_job] == JOB_CHECK || reset_age_q[validate_part] == 2'd1);

  offer_loads_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_load && !draining[offer_part] |->
      state_q[offer_part][offer_job] == JOB_RUN && !running_q[offer_part][offer_job]);

  offer_holds_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid && !draining[offer_held.part] |->
      state_q[offer_held.part][job_idx_t'(offer_held.job_id)] == JOB_RUN
      && !running_q[offer_held.part][job_idx_t'(offer_held.job_id)]
      && !(offer_load && offer_part == offer_held.part
           && offer_job == job_idx_t'(offer_held.job_id)));

  writer_queues_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    command_count <= 2'd2 && engine_state <= 2'd2 && response_count <= 3'd4
      && (engine_state != 2'd1 || response_count < 3'd4)
      && m_axi_awvalid_o == (engine_state == 2'd1)
      && aw_count_q - b_count_q == count_t'(response_count));

  command_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (command_count < 2'd1 || command[0].len < 8'(MAX_BURST_BEATS))
      && (command_count < 2'd2 || command[1].len < 8'(MAX_BURST_BEATS)));

  engine_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_state != 2'd0 |-> engine_command.len < 8'(MAX_BURST_BEATS));

  data_words_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_active |-> data_words != '0 && data_entry_words != '0 && data_entry_held);

  command_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (command_count < 2'd1 || (entry_valid[command[0].idx]
                              && entry_part[command[0].idx] == command[0].part))
      && (command_count < 2'd2 || (entry_valid[command[1].idx]
                                   && entry_part[command[1].idx] == command[1].part)));

  for (genvar i = 0; i < 4; i++) begin : g_entry
    logic        cpl_wait;
    int unsigned data_bursts;  // counted here so that the assertion samples them
    int unsigned record_bursts;

    assign cpl_wait = entry_cpl_sent[i] && entry_cpl_bus[i] && !entry_cpl_done[i];
    always_comb begin
      data_bursts   = bursts_of(i, 1'b0);
      record_bursts = bursts_of(i, 1'b1);
    end

    entry_holds_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid[i] && !draining[entry_part[i]] |->
        state_q[entry_part[i]][entry_job[i]] == JOB_WRITE && !entry_dropped[i]);

    entry_bursts_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid[i] ? entry_issued[i] - entry_done[i] == 3'(data_bursts)
                       && record_bursts == 32'(cpl_wait)
                     : data_bursts == 0 && record_bursts == 0);

    record_after_bursts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid[i] |->
        (!entry_cpl_sent[i] || (entry_data_done[i] && entry_issued[i] == entry_done[i]))
        && (!entry_cpl_done[i] || entry_cpl_sent[i]));

    for (genvar k = i + 1; k < 4; k++) begin : g_pair
      entries_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] && entry_valid[k] |->
          entry_part[i] != entry_part[k] || entry_job[i] != entry_job[k]);
    end
  end

endmodule

bind srg_qmgr srg_qmgr_props #(
    .CFG(CFG)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .windows_i(windows_i),
    .part_cfg_i(part_cfg_i),
    .ring_cfg_i(ring_cfg_i),
    .resume_i(resume_i),
    .part_reset_i(part_reset_i),
    .ovf_count_i(ovf_count_i),
    .ring_state_o(ring_state_o),
    .ring_event_o(ring_event_o),
    .ovf_push_valid_o(ovf_push_valid_o),
    .ovf_push_ready_i(ovf_push_ready_i),
    .ovf_push_o(ovf_push_o),
    .part_inflight_o(part_inflight_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_awlen_o(m_axi_awlen_o),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_wlast_o(m_axi_wlast_o),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_araddr_o(m_axi_araddr_o),
    .m_axi_arlen_o(m_axi_arlen_o),
    .job_valid_o(job_valid_o),
    .job_ready_i(job_ready_i),
    .job_o(job_o),
    .result_valid_i(result_valid_i),
    .result_ready_o(result_ready_o),
    .result_i(result_i),
    .part_idle_o(part_idle_o),
    .state_q(state_q),
    .check_done(check_done),
    .retire(retire),
    .validate_state(u_validate.state_q),
    .validate_part(u_validate.part_q),
    .validate_job(u_validate.job_q),
    .offer_load(u_offer.offer_load_q),
    .offer_part(u_offer.offer_part_q),
    .offer_job(u_offer.offer_job_q),
    .offer_valid(u_offer.job_valid_q),
    .offer_held(u_offer.job_q),
    .entry_valid({
      u_writer.entry_q[3].valid,
      u_writer.entry_q[2].valid,
      u_writer.entry_q[1].valid,
      u_writer.entry_q[0].valid
    }),
    .entry_dropped({
      u_writer.entry_q[3].dropped,
      u_writer.entry_q[2].dropped,
      u_writer.entry_q[1].dropped,
      u_writer.entry_q[0].dropped
    }),
    .entry_part({
      u_writer.entry_q[3].part,
      u_writer.entry_q[2].part,
      u_writer.entry_q[1].part,
      u_writer.entry_q[0].part
    }),
    .entry_job({
      u_writer.entry_q[3].job,
      u_writer.entry_q[2].job,
      u_writer.entry_q[1].job,
      u_writer.entry_q[0].job
    }),
    .entry_issued({
      u_writer.entry_q[3].issued,
      u_writer.entry_q[2].issued,
      u_writer.entry_q[1].issued,
      u_writer.entry_q[0].issued
    }),
    .entry_done({
      u_writer.entry_q[3].done,
      u_writer.entry_q[2].done,
      u_writer.entry_q[1].done,
      u_writer.entry_q[0].done
    }),
    .entry_cpl_sent({
      u_writer.entry_q[3].cpl_sent,
      u_writer.entry_q[2].cpl_sent,
      u_writer.entry_q[1].cpl_sent,
      u_writer.entry_q[0].cpl_sent
    }),
    .entry_cpl_bus({
      u_writer.entry_q[3].cpl_bus,
      u_writer.entry_q[2].cpl_bus,
      u_writer.entry_q[1].cpl_bus,
      u_writer.entry_q[0].cpl_bus
    }),
    .entry_cpl_done({
      u_writer.entry_q[3].cpl_done,
      u_writer.entry_q[2].cpl_done,
      u_writer.entry_q[1].cpl_done,
      u_writer.entry_q[0].cpl_done
    }),
    .entry_data_done({
      u_writer.entry_q[3].data_done,
      u_writer.entry_q[2].data_done,
      u_writer.entry_q[1].data_done,
      u_writer.entry_q[0].data_done
    }),
    .command(u_writer.u_burst.cmd_q),
    .command_count(u_writer.u_burst.cmd_count_q),
    .engine_state(u_writer.u_burst.engine_q),
    .engine_command(u_writer.u_burst.cur_q),
    .response(u_writer.u_burst.bfifo_q),
    .response_count(u_writer.u_burst.bcount_q),
    .response_head(u_writer.u_burst.bhead_q),
    .data_active(u_writer.data_active_q),
    .data_words(u_writer.data_words_q),
    .data_entry_words(u_writer.data_entry.info.words),
    .data_entry_held(u_writer.data_entry.valid && u_writer.data_entry.loaded
        && !u_writer.data_entry.data_done)
);

// Per-partition windows, field ranges, reset drain and the staged-job cover of the formal proofs.
module srg_qmgr_proof_props
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input window_t [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input logic [CFG.num_partitions-1:0] part_reset_i,
    input ring_state_t [CFG.num_partitions-1:0] ring_state_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic [7:0] m_axi_awlen_o,
    input logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [AXI_ID_W-1:0] m_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic [7:0] m_axi_arlen_o,
    input part_id_t [READ_IDS-1:0] read_part,  // per read ID
    input part_id_t write_part,  // burst at AW
    input part_id_t validate_part,
    input part_id_t offer_part,
    input job_t offer_held,
    input logic [3:0] entry_valid,
    input part_id_t [3:0] entry_part,
    input job_move_t check_done,
    input read_done_t read_done,
    input retire_t retire,
    input logic head_from_guard,
    input logic head_has_data,
    input logic [2:0] head_issued,
    input logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    input logic m_axi_bready_o,
    input logic [1:0] engine_state,
    input logic [7:0] engine_len,
    input logic [8:0] read_beats,
    input logic [8:0] sent_beats,
    input logic [2:0] skid_count,
    input logic beat_fetched,
    input logic last_loaded
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumWindows = CFG.num_windows;

  function automatic logic in_own_window(part_id_t part, axi_addr_t first, logic [7:0] len,
                                         logic write);
    axi_addr_t last;
    logic      allowed;
    last    = first + ((axi_addr_t'(len) + 1'b1) << 3) - 1'b1;
    allowed = 1'b0;
    for (int w = 0; w < NumWindows; w++) begin
      if (first >= windows_i[part][w].base && last <= windows_i[part][w].limit && last >= first
          && (write ? windows_i[part][w].write : windows_i[part][w].read)) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  // RESET AGE
  logic      [NumParts-1:0]      reset_q;
  logic      [NumParts-1:0][1:0] reset_age_q;
  ring_idx_t [NumParts-1:0]      sq_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_q <= '0;
      reset_age_q <= '0;
      sq_head_q <= '0;
    end else begin
      reset_q <= part_reset_i;
      for (int p = 0; p < NumParts; p++) begin
        sq_head_q[p] <= ring_state_o[p].sq_head;
        if (!part_reset_i[p]) reset_age_q[p] <= '0;
        else if (reset_age_q[p] != 2'd3) reset_age_q[p] <= reset_age_q[p] + 1'b1;
      end
    end
  end

  // STAGED JOBS
  // An entry that had an operand burst come back since its acceptance.
  logic [NumParts-1:0][JOB_SLOTS-1:0] staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else begin
      if (read_done.valid && !read_done.desc) staged_q[read_done.part][read_done.job] <= 1'b1;
      if (check_done.valid) staged_q[check_done.part][check_done.job] <= 1'b0;
    end
  end

  // PROPERTIES
  // A burst's partition comes from the read tracker of its ID or from the writer's command at
  // the address stage. The testbench may move windows while bursts wait, so a burst is checked
  // in its first cycle.
  ar_in_own_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o && !$past(
      m_axi_arvalid_o && !m_axi_arready_i
  ) && !part_reset_i[read_part[m_axi_arid_o]] |-> in_own_window(
      read_part[m_axi_arid_o], m_axi_araddr_o, m_axi_arlen_o, 1'b0
  ));

  aw_in_own_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o && !$past(
      m_axi_awvalid_o && !m_axi_awready_i
  ) && !part_reset_i[write_part] |-> in_own_window(
      write_part, m_axi_awaddr_o, m_axi_awlen_o, 1'b1
  ));

  validate_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    validate_part < NumParts);

  offer_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_part < NumParts && offer_held.part < NumParts && offer_held.job_id < JOB_SLOTS);

  for (genvar i = 0; i < 4; i++) begin : g_entry
    entry_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid[i] |-> entry_part[i] < NumParts);
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    reset_age_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q[p] != '0) == reset_q[p]);

    head_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_age_q[p] >= 2'd2 |-> sq_head_q[p] == '0);

    descriptor_accepted :
    cover property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      ring_state_o[p].sq_head != sq_head_q[p]);
  end

  // WRITE BEATS
  // Bursts whose address went out, whose last beat went out and whose response came back.
  logic [5:0] aw_count_q;
  logic [5:0] wlast_count_q;
  logic [5:0] b_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      wlast_count_q <= '0;
      b_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + 6'(m_axi_awvalid_o && m_axi_awready_i);
      wlast_count_q <= wlast_count_q + 6'(m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o);
      b_count_q <= b_count_q + 6'(m_axi_bvalid_i && m_axi_bready_o);
    end
  end

  beats_in_data_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_state == 2'd2 ? aw_count_q == wlast_count_q + 1'b1
                         : aw_count_q == wlast_count_q && !m_axi_wvalid_o && skid_count == '0
                           && !beat_fetched);

  responses_after_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 6'(wlast_count_q - b_count_q) <= 6'd4);

  beats_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (engine_state != 2'd1 || (read_beats == '0 && sent_beats == '0))
      && (engine_state != 2'd2
          || (read_beats <= 9'(engine_len) + 9'd1 && skid_count <= 3'd4
              && 10'(read_beats) == 10'(sent_beats) + 10'(skid_count) + 10'(beat_fetched)
              && (m_axi_wvalid_o ? (sent_beats != '0
                                    && last_loaded == (sent_beats == 9'(engine_len) + 9'd1))
                                 : sent_beats < 9'(engine_len) + 9'd1))));

  staged_job_completed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    retire.valid && retire.kind != RETIRE_DROP && staged_q[retire.part][retire.job]
      && head_from_guard && head_has_data && head_issued != '0 && retire.status == ST_OK);

endmodule

bind srg_qmgr srg_qmgr_proof_props #(
    .CFG(CFG)
) u_proof_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .windows_i(windows_i),
    .part_reset_i(part_reset_i),
    .ring_state_o(ring_state_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_awlen_o(m_axi_awlen_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o(m_axi_arid_o),
    .m_axi_araddr_o(m_axi_araddr_o),
    .m_axi_arlen_o(m_axi_arlen_o),
    .read_part({
      u_read.tracker_q[15].part,
      u_read.tracker_q[14].part,
      u_read.tracker_q[13].part,
      u_read.tracker_q[12].part,
      u_read.tracker_q[11].part,
      u_read.tracker_q[10].part,
      u_read.tracker_q[9].part,
      u_read.tracker_q[8].part,
      u_read.tracker_q[7].part,
      u_read.tracker_q[6].part,
      u_read.tracker_q[5].part,
      u_read.tracker_q[4].part,
      u_read.tracker_q[3].part,
      u_read.tracker_q[2].part,
      u_read.tracker_q[1].part,
      u_read.tracker_q[0].part
    }),
    .write_part(u_writer.u_burst.cur_q.part),
    .validate_part(u_validate.part_q),
    .offer_part(u_offer.offer_part_q),
    .offer_held(u_offer.job_q),
    .entry_valid({
      u_writer.entry_q[3].valid,
      u_writer.entry_q[2].valid,
      u_writer.entry_q[1].valid,
      u_writer.entry_q[0].valid
    }),
    .entry_part({
      u_writer.entry_q[3].part,
      u_writer.entry_q[2].part,
      u_writer.entry_q[1].part,
      u_writer.entry_q[0].part
    }),
    .check_done(check_done),
    .read_done(read_done),
    .retire(retire),
    .head_from_guard(u_writer.head_entry.from_guard),
    .head_has_data(u_writer.head_entry.has_data),
    .head_issued(u_writer.head_entry.issued),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_wlast_o(m_axi_wlast_o),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .engine_state(u_writer.u_burst.engine_q),
    .engine_len(u_writer.u_burst.cur_q.len),
    .read_beats(u_writer.u_burst.read_beat_q),
    .sent_beats(u_writer.u_burst.sent_beat_q),
    .skid_count(u_writer.u_burst.skid_count_q),
    .beat_fetched(u_writer.u_burst.fetch_q),
    .last_loaded(u_writer.u_burst.w_last_q)
);

// Invariants of the window proof, checked while the testbench keeps its rule: one partition's
// ring enabled, every quota one, and windows and ring settings held.
module srg_qmgr_window_props
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rule_i,
    input part_id_t active_i,
    input window_t [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input part_cfg_t [CFG.num_partitions-1:0] part_cfg_i,
    input ring_cfg_t [CFG.num_partitions-1:0] ring_cfg_i,
    input job_state_e [CFG.num_partitions-1:0][JOB_SLOTS-1:0] state_q,
    input logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic [7:0] m_axi_awlen_o,
    input logic m_axi_bvalid_i,
    input logic m_axi_bready_o,
    input logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic [7:0] m_axi_arlen_o,
    input logic fetch_valid,
    input part_id_t fetch_part,
    input logic [1:0] stage_state,
    input part_id_t stage_part,
    input logic [3:0] entry_valid,
    input part_id_t [3:0] entry_part,
    input srg_qmgr_writer_pkg::writer_cmd_t [1:0] command,
    input logic [1:0] command_count,
    input logic [1:0] engine_state,
    input srg_qmgr_writer_pkg::writer_cmd_t engine_command,
    input logic [2:0] response_count
);

  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned NumWindows = CFG.num_windows;

  function automatic logic in_active_window(axi_addr_t first, logic [7:0] len, logic write);
    axi_addr_t last;
    logic      allowed;
    last    = first + ((axi_addr_t'(len) + 1'b1) << 3) - 1'b1;
    allowed = 1'b0;
    for (int w = 0; w < NumWindows; w++) begin
      if (first >= windows_i[active_i][w].base && last <= windows_i[active_i][w].limit
          && last >= first
          && (write ? windows_i[active_i][w].write : windows_i[active_i][w].read)) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  // RULE
  // The testbench raises the rule only once every job has ended, so the burst counts start
  // from zero with it.
  logic             aw_fire;
  logic      [15:0] aw_count_q;
  logic      [15:0] b_count_q;
  logic             settings_kept;
  logic             others_free;
  ring_cfg_t        active_ring;

  assign active_ring = ring_cfg_i[active_i];

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      b_count_q  <= '0;
    end else if (!rule_i) begin
      aw_count_q <= '0;
      b_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + 16'(aw_fire);
      b_count_q  <= b_count_q + 16'(m_axi_bvalid_i && m_axi_bready_o);
    end
  end

  always_comb begin
    settings_kept = 1'b1;
    others_free   = 1'b1;
    for (int p = 0; p < NumParts; p++) begin
      if (part_cfg_i[p].quota != QUOTA_W'(1)) settings_kept = 1'b0;
      if (part_id_t'(p) != active_i && ring_cfg_i[p].enable) settings_kept = 1'b0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (part_id_t'(p) != active_i && state_q[p][j] != JOB_FREE) others_free = 1'b0;
      end
    end
  end

  // PROPERTIES
  rule_settings :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_i |-> settings_kept)
  else $error("window rule raised beside another ring or a quota above one");

  rule_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_i && $past(
      rule_i
  ) |-> $stable(
      windows_i
  ) && $stable(
      active_i
  ) && $stable(
      active_ring.sq_base
  ) && $stable(
      active_ring.sq_log2
  ) && $stable(
      active_ring.cq_base
  ) && $stable(
      active_ring.cq_log2
  ))
  else $error("windows or ring settings moved under the window rule");

  idle_partition_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i) others_free)
  else $error("a partition other than %0d holds a job under the window rule", active_i);

  fetch_on_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    fetch_valid |-> fetch_part == active_i);

  stage_on_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    stage_state != 2'd0 |-> stage_part == active_i);

  one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i) $countones(entry_valid) <= 1);

  for (genvar i = 0; i < 4; i++) begin : g_entry
    entry_on_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
      entry_valid[i] |-> entry_part[i] == active_i);
  end

  command_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    (command_count < 2'd1 || in_active_window(
      command[0].addr, command[0].len, 1'b1
  )) && (command_count < 2'd2 || in_active_window(
      command[1].addr, command[1].len, 1'b1
  )));

  engine_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    engine_state != 2'd0 |-> in_active_window(
      engine_command.addr, engine_command.len, 1'b1
  ));

  record_queued_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    (command_count < 2'd1 || !command[0].cpl || (engine_state == 2'd0 && response_count == '0))
      && (command_count < 2'd2 || !command[1].cpl));

  record_address_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    engine_state == 2'd1 && engine_command.cpl |-> response_count == '0);

  ar_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    m_axi_arvalid_o |-> in_active_window(
      m_axi_araddr_o, m_axi_arlen_o, 1'b0
  ))
  else $error("read burst at %h outside partition %0d's windows", m_axi_araddr_o, active_i);

  aw_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    m_axi_awvalid_o |-> in_active_window(
      m_axi_awaddr_o, m_axi_awlen_o, 1'b1
  ))
  else $error("write burst at %h outside partition %0d's windows", m_axi_awaddr_o, active_i);

  record_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rule_i)
    aw_fire && engine_command.cpl |-> b_count_q == aw_count_q)
  else $error("completion record issued before every data burst had its response");

  // Bursts checked under the rule, for the testbench's report.
  int unsigned reads_checked;
  int unsigned writes_checked;
  int unsigned records_checked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_checked   <= 0;
      writes_checked  <= 0;
      records_checked <= 0;
    end else if (rule_i) begin
      reads_checked   <= reads_checked + 32'(m_axi_arvalid_o && m_axi_arready_i);
      writes_checked  <= writes_checked + 32'(aw_fire && !engine_command.cpl);
      records_checked <= records_checked + 32'(aw_fire && engine_command.cpl);
    end
  end

  // COVER POINTS
  record_under_window_rule :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rule_i) aw_fire && engine_command.cpl);

  data_under_window_rule :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rule_i) aw_fire && !engine_command.cpl);

endmodule
