// Formal harness of the queue manager at one core, two partitions and small rings.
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
    input host_word_t                     host_word_i,       // read by the RAM stand-in
    input logic          [           1:0] key_quiet_i        // records in use, by slot parity
);

`ifdef ALL_WINDOWS
  localparam int unsigned NumWindows = 4;
`else
  localparam int unsigned NumWindows = 1;
`endif
  localparam srg_cfg_t CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: 2,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: NumWindows
  };
  localparam int unsigned NumParts = 2;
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
      .key_quiet_i         ({(CFG.num_key_slots / 2) {key_quiet_i}}),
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
  // (CQ_TAIL event) or a push to the overflow FIFO. The open count is accepted less completed,
  // kept as one difference so that it cannot wrap, and a partition reset clears it. A ring event
  // and an overflow push can come in the same cycle, because the event follows its retirement
  // by a cycle and the push does not, so both are counted.
  typedef logic signed [CountW:0] open_t;

  open_t     [NumParts-1:0] open_q;
  ring_idx_t [NumParts-1:0] sq_head_q;
  logic      [NumParts-1:0] reset_q;
  logic      [NumParts-1:0] accepted;
  logic      [NumParts-1:0] completed;
  logic      [NumParts-1:0] overflowed;
  open_t     [NumParts-1:0] open_count;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      accepted[p] = ring_state[p].sq_head != sq_head_q[p];
      overflowed[p] = ovf_fire && ovf_push.part == part_id_t'(p);
      completed[p] = ring_event[p].completion || overflowed[p];
      open_count[p] = open_q[p] + open_t'(accepted[p]) - open_t'(ring_event[p].completion)
          - open_t'(overflowed[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      sq_head_q <= '0;
      reset_q <= '0;
    end else begin
      reset_q <= part_reset_i;
      for (int p = 0; p < NumParts; p++) begin
        sq_head_q[p] <= ring_state[p].sq_head;
        open_q[p] <= part_reset_i[p] ? '0 : open_count[p];
      end
    end
  end

  // PROBES
  // Every internal name that the properties read is taken here, and nowhere else.
  localparam int unsigned Entries = srg_qmgr_writer_pkg::WRITER_ENTRIES;
  localparam logic [2:0] ValidateIdle = 3'd0;
  localparam logic [2:0] ValidateDone = 3'd7;

  job_state_e [NumParts-1:0][JOB_SLOTS-1:0] slot_state;
  job_move_t                                check_done;
  retire_t                                  retire;
  logic       [         2:0]                validate_state;
  part_id_t                                 validate_part;
  job_idx_t                                 validate_job;
  logic       [ Entries-1:0]                entry_valid;
  logic       [ Entries-1:0]                entry_dropped;
  part_id_t   [ Entries-1:0]                entry_part;
  job_idx_t   [ Entries-1:0]                entry_job;
  logic                                     offer_load;
  part_id_t                                 offer_part;
  job_idx_t                                 offer_job;
  logic                                     offer_valid;
  job_t                                     offer_held;

  assign slot_state = dut.state_q;
  assign check_done = dut.check_done;
  assign retire = dut.retire;
  assign validate_state = dut.u_validate.state_q;
  assign validate_part = dut.u_validate.part_q;
  assign validate_job = dut.u_validate.job_q;
  assign offer_load = dut.u_offer.offer_load_q;
  assign offer_part = dut.u_offer.offer_part_q;
  assign offer_job = dut.u_offer.offer_job_q;
  assign offer_valid = dut.u_offer.job_valid_q;
  assign offer_held = dut.u_offer.job_q;

  logic                             [Entries-1:0][2:0] entry_issued;
  logic                             [Entries-1:0][2:0] entry_done;
  logic                             [Entries-1:0]      entry_cpl_wait;
  logic                             [Entries-1:0]      entry_cpl_sent;
  logic                             [Entries-1:0]      entry_cpl_done;
  logic                             [Entries-1:0]      entry_data_done;
  srg_qmgr_writer_pkg::writer_cmd_t [        1:0]      command;
  logic                             [        1:0]      command_count;
  logic                             [        1:0]      engine_state;
  srg_qmgr_writer_pkg::writer_cmd_t                    engine_command;
  logic                             [        3:0][2:0] response;  // cpl flag above the entry index
  logic                             [        2:0]      response_count;
  logic                             [        1:0]      response_head;

  for (genvar i = 0; i < Entries; i++) begin : g_entry_probe
    assign entry_valid[i] = dut.u_writer.entry_q[i].valid;
    assign entry_dropped[i] = dut.u_writer.entry_q[i].dropped;
    assign entry_part[i] = dut.u_writer.entry_q[i].part;
    assign entry_job[i] = dut.u_writer.entry_q[i].job;
    assign entry_issued[i] = dut.u_writer.entry_q[i].issued;
    assign entry_done[i] = dut.u_writer.entry_q[i].done;
    assign entry_cpl_wait[i] = dut.u_writer.entry_q[i].cpl_sent && dut.u_writer.entry_q[i].cpl_bus
        && !dut.u_writer.entry_q[i].cpl_done;
    assign entry_cpl_sent[i] = dut.u_writer.entry_q[i].cpl_sent;
    assign entry_cpl_done[i] = dut.u_writer.entry_q[i].cpl_done;
    assign entry_data_done[i] = dut.u_writer.entry_q[i].data_done;
  end

  logic   data_active;
  words_t data_words;
  words_t data_entry_words;
  logic   data_entry_held;

  assign data_active = dut.u_writer.data_active_q;
  assign data_words = dut.u_writer.data_words_q;
  assign data_entry_words = dut.u_writer.data_entry.info.words;
  assign data_entry_held = dut.u_writer.data_entry.valid && dut.u_writer.data_entry.loaded
      && !dut.u_writer.data_entry.data_done;
  assign command = dut.u_writer.u_burst.cmd_q;
  assign command_count = dut.u_writer.u_burst.cmd_count_q;
  assign engine_state = dut.u_writer.u_burst.engine_q;
  assign engine_command = dut.u_writer.u_burst.cur_q;
  assign response = dut.u_writer.u_burst.bfifo_q;
  assign response_count = dut.u_writer.u_burst.bcount_q;
  assign response_head = dut.u_writer.u_burst.bhead_q;

  // OWED COMPLETIONS
  // One bit per job table entry, set when its descriptor is accepted and cleared by its
  // completion. A completion finds its bit set, and an acceptance finds it clear.
  logic [NumParts-1:0][JOB_SLOTS-1:0] owed_q;
  logic                               retire_counted;

  assign retire_counted = retire.valid && retire.kind != RETIRE_DROP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      if (check_done.valid) owed_q[check_done.part[0]][check_done.job] <= 1'b1;
      if (retire_counted) owed_q[retire.part[0]][retire.job] <= 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        if (part_reset_i[p]) owed_q[p] <= '0;
      end
    end
  end

  function automatic logic accepted_state(job_state_e state);
    return state inside {JOB_STAGE, JOB_READ, JOB_READY, JOB_RUN, JOB_ZERO, JOB_END, JOB_WRITE};
  endfunction

  // A partition that the reset assumption holds in reset in this cycle.
  logic [NumParts-1:0] draining;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      draining[p] = reset_age_q[p] != '0 && (reset_age_q[p] < 2'd3 || !part_idle[p]);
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
        no_completion_without_descriptor : assert (open_count[p] >= 0);
        no_job_lost : assert (open_count[p] <= open_t'(part_inflight[p]));
        quota_kept : assert (5'(part_inflight[p]) + 5'(ovf_count[p]) <= 5'(quota[p]));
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

`ifdef ONCE
  always_comb begin
    if (rst_ni) begin
      once_per_descriptor : assert (!retire_counted || owed_q[retire.part[0]][retire.job]);
      accepted_into_free_entry :
      assert (!check_done.valid || !owed_q[check_done.part[0]][check_done.job]);
    end
  end

`endif

`ifdef ONCE
  // INVARIANTS
  // Not properties of their own. They hold the induction to the states that reset can reach.
  // Every job table entry is owed a completion exactly while it is past validation, and the open
  // count is the number owed less a record leaving for the overflow FIFO in this cycle.
  for (genvar p = 0; p < NumParts; p++) begin : g_once_part
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_slot
      always_comb begin
        if (rst_ni) begin
          owed_when_accepted : assert (owed_q[p][j] == accepted_state(slot_state[p][j]));
          slot_state_known : assert (slot_state[p][j] <= JOB_WRITE);
          running_known : assert (!running_q[p][j] || slot_state[p][j] == JOB_RUN);
        end
      end
    end

    always_comb begin
      if (rst_ni && !part_reset_i[p] && !reset_q[p]) begin
        open_is_owed :
        assert (open_count[p] == open_t'($countones(owed_q[p])) - open_t'(overflowed[p]));
      end
      if (rst_ni) begin
        reset_age_known : assert ((reset_age_q[p] != '0) == reset_q[p]);
      end
      if (rst_ni && reset_q[p]) begin
        reset_clears :
        assert (open_q[p] == 0 && ring_state[p].sq_head == '0 && !ring_event[p].completion
                && owed_q[p] == '0);
      end
      if (rst_ni && reset_age_q[p] >= 2'd2) begin
        head_cleared : assert (sq_head_q[p] == '0);
      end
      if (rst_ni && part_idle[p] && reset_age_q[p] == 2'd3) begin
        idle_writer_empty :
        assert (!(entry_valid[0] && entry_part[0] == part_id_t'(p))
                && !(entry_valid[1] && entry_part[1] == part_id_t'(p))
                && !(entry_valid[2] && entry_part[2] == part_id_t'(p))
                && !(entry_valid[3] && entry_part[3] == part_id_t'(p)));
        idle_offer_empty :
        assert (!(offer_load && offer_part == part_id_t'(p))
                && !(offer_valid && offer_held.part == part_id_t'(p)));
        idle_validator_empty :
        assert (!(validate_state != ValidateIdle && validate_part == part_id_t'(p)));
      end
    end
  end

  // Every burst of the writer's command queue, address stage and response FIFO belongs to a
  // valid entry and is counted in it, and a queued command names the partition of its entry.
  function automatic int unsigned bursts_of(int unsigned index, logic cpl);
    int unsigned count = 0;
    for (int k = 0; k < 2; k++) begin
      if (k < command_count && command[k].idx == 2'(index) && command[k].cpl == cpl) begin
        count++;
      end
    end
    if (engine_state == 2'd1 && engine_command.idx == 2'(index) && engine_command.cpl == cpl) begin
      count++;
    end
    for (int m = 0; m < 4; m++) begin
      if (m < response_count && response[2'(response_head+2'(m))] == {cpl, 2'(index)}) begin
        count++;
      end
    end
    return count;
  endfunction

  always_comb begin
    if (rst_ni) begin
      writer_queues_known :
      assert (command_count <= 2'd2 && engine_state <= 2'd2 && response_count <= 3'd4
              && (engine_state != 2'd1 || response_count < 3'd4)
              && awvalid == (engine_state == 2'd1)
              && aw_count_q - b_count_q == count_t'(response_count));
      aw_burst_length : assert (!awvalid || awlen < MAX_BURST_BEATS);
      command_length :
      assert ((command_count < 2'd1 || command[0].len < MAX_BURST_BEATS)
              && (command_count < 2'd2 || command[1].len < MAX_BURST_BEATS));
      engine_length : assert (engine_state == 2'd0 || engine_command.len < MAX_BURST_BEATS);
      data_words_left :
      assert (!data_active || (data_words != '0 && data_entry_words != '0 && data_entry_held));
      command_part :
      assert ((command_count < 2'd1 || (entry_valid[command[0].idx]
                                        && entry_part[command[0].idx] == command[0].part))
              && (command_count < 2'd2 || (entry_valid[command[1].idx]
                                           && entry_part[command[1].idx] == command[1].part)));
    end
  end

  // The validator holds a job in validation, the hand-off holds a job that runs, and every
  // writer entry holds a distinct job of the writer. A draining partition is exempt.
  always_comb begin
    if (rst_ni) begin
      validate_known : assert (validate_state <= ValidateDone && validate_part < NumParts);
      validate_holds_check :
      assert (validate_state == ValidateIdle
              || slot_state[validate_part[0]][validate_job] == JOB_CHECK
              || reset_age_q[validate_part[0]] == 2'd1);
      offer_known :
      assert (offer_part < NumParts && offer_held.part < NumParts && offer_held.job_id < JOB_SLOTS);
      offer_loads_run :
      assert (!offer_load || draining[offer_part[0]]
              || (slot_state[offer_part[0]][offer_job] == JOB_RUN
                  && !running_q[offer_part[0]][offer_job]));
      offer_holds_run :
      assert (!offer_valid || draining[offer_held.part[0]]
              || (slot_state[offer_held.part[0]][offer_held.job_id[2:0]] == JOB_RUN
                  && !running_q[offer_held.part[0]][offer_held.job_id[2:0]]
                  && !(offer_load && offer_part == offer_held.part
                       && offer_job == offer_held.job_id[2:0])));
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_once_entry
    always_comb begin
      if (rst_ni && entry_valid[i]) begin
        entry_known : assert (entry_part[i] < NumParts);
        entry_holds_write :
        assert (draining[entry_part[i][0]]
                || (slot_state[entry_part[i][0]][entry_job[i]] == JOB_WRITE && !entry_dropped[i]));
      end
    end
    always_comb begin
      if (rst_ni) begin
        entry_bursts_counted :
        assert (!entry_valid[i] ? bursts_of(
            i, 1'b0
        ) == 0 && bursts_of(
            i, 1'b1
        ) == 0 : (entry_issued[i] - entry_done[i] == 3'(bursts_of(
            i, 1'b0
        )) && bursts_of(
            i, 1'b1
        ) == 32'(entry_cpl_wait[i])));
        record_after_bursts :
        assert (!entry_valid[i] || ((!entry_cpl_sent[i] || (entry_data_done[i]
                                                              && entry_issued[i] == entry_done[i]))
                                    && (!entry_cpl_done[i] || entry_cpl_sent[i])));
      end
    end
    for (genvar k = i + 1; k < Entries; k++) begin : g_pair
      always_comb begin
        if (rst_ni && entry_valid[i] && entry_valid[k]) begin
          entries_distinct :
          assert (entry_part[i] != entry_part[k] || entry_job[i] != entry_job[k]);
        end
      end
    end
  end
`endif

`ifndef ONCE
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
`endif

endmodule
