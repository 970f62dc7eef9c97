// Formal harness of the queue manager at one core, two partitions, one window and small rings.
module qmgr_formal
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                           clk_i,
    input logic          [           1:0] resume_i,
    input logic          [           1:0] part_reset_i,
    input logic          [           1:0] ovf_pop_i,
    input ring_idx_t     [           1:0] sq_tail_i,
    input ring_idx_t     [           1:0] cq_head_i,
    input key_lookup_t                    key_lookup_i,
    input logic                           key_zero_ready_i,
    input key_zero_rsp_t                  key_zero_rsp_i,
    input logic                           job_ready_i,
    input logic                           result_valid_i,
    input result_t                        result_i,
    input host_word_t                     slot_read_data_i,
    input logic                           m_axi_awready_i,
    input logic                           m_axi_wready_i,
    input logic                           m_axi_bvalid_i,
    input logic          [           1:0] m_axi_bresp_i,
    input logic                           m_axi_arready_i,
    input logic                           m_axi_rvalid_i,
    input logic          [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic          [AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic          [           1:0] m_axi_rresp_i,
    input logic                           m_axi_rlast_i,
    input host_word_t                     host_word_i        // read by the RAM stand-in
);

  localparam srg_cfg_t CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: 2,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: 1
  };
  localparam int unsigned NumParts = 2;
  localparam int unsigned NumWindows = 1;
  localparam int unsigned CountW = 6;
  localparam int unsigned OvfDepth = 8;

  typedef logic [CountW-1:0] count_t;

  // RESET AND FRAME
  // Global reset is held in the first cycle only. Partition resets come at any time.
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  assign rst_ni = started;

  frame_phase_t phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= '0;
    end else begin
      phase <= (phase == frame_phase_t'(FRAME_LEN - 1)) ? '0 : phase + 1'b1;
    end
  end

  // MANAGEMENT SETTINGS
  // Windows, ring bases, ring sizes, enables and quotas are chosen by the solver once and then
  // held, as management sets them before a ring is enabled.
  window_t   [NumParts-1:0][NumWindows-1:0] windows;
  logic      [NumParts-1:0]                 enable;
  axi_addr_t [NumParts-1:0]                 sq_base;
  axi_addr_t [NumParts-1:0]                 cq_base;
  logic      [NumParts-1:0][           3:0] sq_log2;
  logic      [NumParts-1:0][           3:0] cq_log2;
  logic      [NumParts-1:0][   QUOTA_W-1:0] quota;

  always_ff @(posedge clk_i) begin
    windows <= windows;
    enable  <= enable;
    sq_base <= sq_base;
    cq_base <= cq_base;
    sq_log2 <= sq_log2;
    cq_log2 <= cq_log2;
    quota   <= quota;
  end

  part_cfg_t [NumParts-1:0] part_cfg;
  ring_cfg_t [NumParts-1:0] ring_cfg;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '{weight: 8'd1, quota: quota[p]};
      ring_cfg[p] = '{
          enable: enable[p],
          sq_base: sq_base[p],
          sq_log2: sq_log2[p],
          sq_tail: sq_tail_i[p],
          cq_base: cq_base[p],
          cq_log2: cq_log2[p],
          cq_head: cq_head_i[p]
      };
      assume (sq_log2[p] >= 1 && sq_log2[p] <= 2);
      assume (cq_log2[p] >= 1 && cq_log2[p] <= 2);
`ifdef ONE_ACTIVE
      assume (quota[p] == 1);
`else
      assume (quota[p] >= 1 && quota[p] <= 2);
`endif
    end
  end

  // One partition, picked by the solver, never enables its ring. Every burst then belongs to the
  // other one, which lets the window check name the burst's partition from the ports alone.
  logic active;  // the partition with traffic

  always_ff @(posedge clk_i) begin
    active <= active;
  end

`ifdef ONE_ACTIVE
  always_comb begin
    assume (!enable[!active]);
  end
`endif

  // OVERFLOW FIFO
  logic      [NumParts-1:0][QUOTA_W-1:0] ovf_count;
  logic                                  ovf_push_valid;
  logic                                  ovf_push_ready;
  ovf_push_t                             ovf_push;
  logic                                  ovf_fire;

  assign ovf_push_ready = ovf_count[ovf_push.part[0]] < QUOTA_W'(OvfDepth);
  assign ovf_fire = ovf_push_valid && ovf_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_count <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (part_reset_i[p]) begin
          ovf_count[p] <= '0;
        end else begin
          ovf_count[p] <= ovf_count[p]
              + QUOTA_W'(ovf_fire && ovf_push.part == part_id_t'(p))
              - QUOTA_W'(ovf_pop_i[p] && ovf_count[p] != '0);
        end
      end
    end
  end

  // DEVICE
  ring_state_t     [    NumParts-1:0]              ring_state;
  ring_event_t     [    NumParts-1:0]              ring_event;
  logic            [    NumParts-1:0]              part_idle;
  logic            [    NumParts-1:0][QUOTA_W-1:0] part_inflight;
  key_lookup_req_t                                 key_lookup;
  key_use_t                                        key_release;
  key_use_t                                        key_done;
  key_install_t                                    key_install;
  key_zero_req_t                                   key_zero_req;
  logic                                            job_valid;
  job_t                                            job;
  stage_rsp_t      [             0:0]              stage_rsp;
  logic                                            result_ready;
  out_req_t                                        slot_read;
  core_id_t                                        slot_read_core;
  logic                                            slot_read_slot;
  logic                                            slot_release_valid;
  core_id_t                                        slot_release_core;
  logic                                            slot_release_slot;
  logic                                            awvalid;
  logic            [    AXI_ID_W-1:0]              awid;
  axi_addr_t                                       awaddr;
  logic            [             7:0]              awlen;
  logic            [             2:0]              awsize;
  logic            [             1:0]              awburst;
  logic            [             3:0]              awcache;
  logic            [             2:0]              awprot;
  logic                                            wvalid;
  logic            [  AXI_DATA_W-1:0]              wdata;
  logic            [AXI_DATA_W/8-1:0]              wstrb;
  logic                                            wlast;
  logic                                            bready;
  logic                                            arvalid;
  logic            [    AXI_ID_W-1:0]              arid;
  axi_addr_t                                       araddr;
  logic            [             7:0]              arlen;
  logic            [             2:0]              arsize;
  logic            [             1:0]              arburst;
  logic            [             3:0]              arcache;
  logic            [             2:0]              arprot;
  logic                                            rready;

  srg_qmgr #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .windows_i           (windows),
      .part_cfg_i          (part_cfg),
      .ring_cfg_i          (ring_cfg),
      .resume_i            (resume_i),
      .part_reset_i        (part_reset_i),
      .ovf_count_i         (ovf_count),
      .ring_state_o        (ring_state),
      .ring_event_o        (ring_event),
      .ovf_push_valid_o    (ovf_push_valid),
      .ovf_push_ready_i    (ovf_push_ready),
      .ovf_push_o          (ovf_push),
      .part_idle_o         (part_idle),
      .part_inflight_o     (part_inflight),
      .key_lookup_o        (key_lookup),
      .key_lookup_i        (key_lookup_i),
      .key_release_o       (key_release),
      .key_quiet_i         ('1),
      .key_done_o          (key_done),
      .key_install_o       (key_install),
      .key_zero_req_o      (key_zero_req),
      .key_zero_ready_i    (key_zero_ready_i),
      .key_zero_rsp_i      (key_zero_rsp_i),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready_i),
      .job_o               (job),
      .frame_phase_i       (phase),
      .stage_req_i         ('0),
      .stage_rsp_o         (stage_rsp),
      .stage_shared_req_i  ('0),
      .stage_shared_rsp_o  (),
      .stage_release_i     ('0),
      .result_valid_i      (result_valid_i),
      .result_ready_o      (result_ready),
      .result_i            (result_i),
      .slot_read_o         (slot_read),
      .slot_read_core_o    (slot_read_core),
      .slot_read_slot_o    (slot_read_slot),
      .slot_read_data_i    (slot_read_data_i),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_core_o (slot_release_core),
      .slot_release_slot_o (slot_release_slot),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_awid_o        (awid),
      .m_axi_awaddr_o      (awaddr),
      .m_axi_awlen_o       (awlen),
      .m_axi_awsize_o      (awsize),
      .m_axi_awburst_o     (awburst),
      .m_axi_awcache_o     (awcache),
      .m_axi_awprot_o      (awprot),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_wdata_o       (wdata),
      .m_axi_wstrb_o       (wstrb),
      .m_axi_wlast_o       (wlast),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (bready),
      .m_axi_bid_i         ('0),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (rready),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i)
  );

  // SCHEDULER AND GUARD
  // A result comes back only for a job the scheduler took and has not answered yet, and it holds
  // until the queue manager takes it.
  logic    [NumParts-1:0][JOB_SLOTS-1:0] running_q;
  logic                                  result_wait_q;
  result_t                               result_q;
  logic                                  job_fire;
  logic                                  result_fire;

  assign job_fire    = job_valid && job_ready_i;
  assign result_fire = result_valid_i && result_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      result_wait_q <= 1'b0;
      result_q <= '0;
    end else begin
      result_wait_q <= result_valid_i && !result_ready;
      result_q <= result_i;
      if (job_fire) running_q[job.part[0]][job.job_id[2:0]] <= 1'b1;
      if (result_fire) running_q[result_i.part[0]][result_i.job_id[2:0]] <= 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        if (part_reset_i[p]) running_q[p] <= '0;
      end
    end
  end

  always_comb begin
    if (result_valid_i) begin
      assume (result_i.part < NumParts && result_i.job_id < JOB_SLOTS);
      assume (running_q[result_i.part[0]][result_i.job_id[2:0]]);
      assume (!part_reset_i[result_i.part[0]]);
      assume (result_i.core == '0);
    end
    if (result_wait_q) assume (result_valid_i && result_i == result_q);
  end

  // KEY STORE ZEROIZATION
  logic zero_sent_q;
  logic zero_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_sent_q <= 1'b0;
    end else if (key_zero_req.valid && key_zero_ready_i) begin
      zero_sent_q <= 1'b1;
    end else if (key_zero_rsp_i.done) begin
      zero_sent_q <= 1'b0;
    end
  end

  always_comb begin
    if (key_zero_rsp_i.done) assume (zero_sent_q);
  end

  // READ MEMORY
  // Every ID has at most one burst in flight. Beats come back in any order across IDs.
  logic [15:0]      read_busy_q;
  logic [15:0][7:0] read_left_q;
  logic             ar_fire;
  logic             r_fire;

  assign ar_fire = arvalid && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
      read_left_q <= '0;
    end else begin
      if (r_fire) begin
        read_left_q[m_axi_rid_i] <= read_left_q[m_axi_rid_i] - 1'b1;
        if (m_axi_rlast_i) read_busy_q[m_axi_rid_i] <= 1'b0;
      end
      if (ar_fire) begin
        read_busy_q[arid] <= 1'b1;
        read_left_q[arid] <= arlen;
      end
    end
  end

  always_comb begin
    if (m_axi_rvalid_i) begin
      assume (read_busy_q[m_axi_rid_i]);
      assume (m_axi_rlast_i == (read_left_q[m_axi_rid_i] == '0));
    end
  end

  // WRITE MEMORY
  // A write response follows the address and the last data beat of its burst.
  count_t aw_count_q;
  count_t wlast_count_q;
  count_t b_count_q;
  logic   aw_fire;
  logic   w_fire;
  logic   b_fire;

  assign aw_fire = awvalid && m_axi_awready_i;
  assign w_fire  = wvalid && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      wlast_count_q <= '0;
      b_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + count_t'(aw_fire);
      wlast_count_q <= wlast_count_q + count_t'(w_fire && wlast);
      b_count_q <= b_count_q + count_t'(b_fire);
    end
  end

  always_comb begin
    if (m_axi_bvalid_i) assume (b_count_q != aw_count_q && b_count_q != wlast_count_q);
  end

  // AXI HANDSHAKES
  logic            ar_wait_q;
  logic            aw_wait_q;
  axi_addr_t       araddr_q;
  logic      [7:0] arlen_q;
  axi_addr_t       awaddr_q;
  logic      [7:0] awlen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      araddr_q  <= '0;
      arlen_q   <= '0;
      awaddr_q  <= '0;
      awlen_q   <= '0;
    end else begin
      ar_wait_q <= arvalid && !m_axi_arready_i;
      aw_wait_q <= awvalid && !m_axi_awready_i;
      araddr_q  <= araddr;
      arlen_q   <= arlen;
      awaddr_q  <= awaddr;
      awlen_q   <= awlen;
    end
  end

  // PARTITION RESET
  // The register file holds a partition reset for two cycles at least and then until the
  // partition reports idle.
  logic [NumParts-1:0][1:0] reset_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (!part_reset_i[p]) reset_age_q[p] <= '0;
        else if (reset_age_q[p] != 2'd3) reset_age_q[p] <= reset_age_q[p] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      if (reset_age_q[p] != '0 && (reset_age_q[p] < 2'd3 || !part_idle[p])) begin
        assume (part_reset_i[p]);
      end
    end
  end

  // EXACTLY ONCE
  // A descriptor is accepted when SQ_HEAD moves past it. Its completion is a record on the ring
  // (CQ_TAIL event) or a push to the overflow FIFO. A partition reset clears both counts.
  count_t    [NumParts-1:0] accepted_q;
  count_t    [NumParts-1:0] completed_q;
  ring_idx_t [NumParts-1:0] sq_head_q;
  logic      [NumParts-1:0] reset_q;
  logic      [NumParts-1:0] accepted;
  logic      [NumParts-1:0] completed;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      accepted[p]  = ring_state[p].sq_head != sq_head_q[p];
      completed[p] = ring_event[p].completion || (ovf_fire && ovf_push.part == part_id_t'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      completed_q <= '0;
      sq_head_q <= '0;
      reset_q <= '0;
    end else begin
      reset_q <= part_reset_i;
      for (int p = 0; p < NumParts; p++) begin
        sq_head_q[p] <= ring_state[p].sq_head;
        if (part_reset_i[p]) begin
          accepted_q[p]  <= '0;
          completed_q[p] <= '0;
        end else begin
          accepted_q[p]  <= accepted_q[p] + count_t'(accepted[p]);
          completed_q[p] <= completed_q[p] + count_t'(completed[p]);
        end
      end
    end
  end

  // WRITE ORDER
  // With one partition at quota one, a two-beat burst to the slot at CQ_TAIL is the record.
  logic record_burst;

  assign record_burst = aw_fire && awlen == 8'd1
      && awaddr == {cq_base[active][AXI_ADDR_W-1:4], 4'd0}
                   + (axi_addr_t'(ring_state[active].cq_tail) << 4);

  // WINDOWS
  function automatic logic inside_window(part_id_t part, axi_addr_t first, logic [7:0] len,
                                         logic write);
    axi_addr_t last;
    logic      allowed;
    last = first + ((axi_addr_t'(len) + 1'b1) << 3) - 1'b1;
    allowed = 1'b0;
    for (int w = 0; w < NumWindows; w++) begin
      if (first >= windows[part[0]][w].base && last <= windows[part[0]][w].limit
          && last >= first
          && (write ? windows[part[0]][w].write : windows[part[0]][w].read)) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  // PROPERTIES
  // The local task keeps the properties that PDR proves alone. The reach task asks instead for a
  // trace that ends with a record on the ring.
`ifdef REACH
  always_comb begin
    if (rst_ni) begin
      no_ring_record : assert (!ring_event[0].completion && !ring_event[1].completion);
    end
  end
`else
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    always_comb begin
      if (rst_ni && !part_reset_i[p]) begin
`ifndef LOCAL_ONLY
        no_completion_without_descriptor :
        assert (completed_q[p] + count_t'(completed[p]) <= accepted_q[p] + count_t'(accepted[p]));
        no_job_lost :
        assert (accepted_q[p] + count_t'(accepted[p]) - completed_q[p] - count_t'(completed[p])
                <= count_t'(part_inflight[p]));
        quota_kept : assert (part_inflight[p] + ovf_count[p] <= quota[p]);
`endif
        head_steps_by_one :
        assert (!accepted[p] || ring_state[p].sq_head
                == ((sq_head_q[p] + 1'b1) & ring_idx_t'((13'd1 << sq_log2[p]) - 1)));
      end
      if (rst_ni) begin
        nothing_after_reset : assert (!(reset_q[p] && completed[p]));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      ar_held : assert (!ar_wait_q || (arvalid && araddr == araddr_q && arlen == arlen_q));
      aw_held : assert (!aw_wait_q || (awvalid && awaddr == awaddr_q && awlen == awlen_q));
      ar_burst_length : assert (!arvalid || arlen < MAX_BURST_BEATS);
`ifndef LOCAL_ONLY
      aw_burst_length : assert (!awvalid || awlen < MAX_BURST_BEATS);
`endif
      ar_page : assert (!arvalid || araddr[11:3] + 9'(arlen) >= araddr[11:3]);
      aw_page : assert (!awvalid || awaddr[11:3] + 9'(awlen) >= awaddr[11:3]);
`ifdef ONE_ACTIVE
      ar_in_window : assert (!arvalid || inside_window(part_id_t'(active), araddr, arlen, 1'b0));
      aw_in_window : assert (!awvalid || inside_window(part_id_t'(active), awaddr, awlen, 1'b1));
      record_after_data : assert (!record_burst || b_count_q == aw_count_q);
`endif
      descriptor_accepted : cover (accepted != '0);
      overflow_seen : cover (ovf_fire);
    end
  end
`endif

endmodule
