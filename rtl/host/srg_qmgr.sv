// Host queue manager: descriptor fetch, validation, staging, result and completion writes.
module srg_qmgr
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // PARTITION PAGES AND TABLES
    input  window_t     [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input  part_cfg_t   [CFG.num_partitions-1:0]                      part_cfg_i,
    input  ring_cfg_t   [CFG.num_partitions-1:0]                      ring_cfg_i,
    input  logic        [CFG.num_partitions-1:0]                      resume_i,
    input  logic        [CFG.num_partitions-1:0]                      part_reset_i,
    input  logic        [CFG.num_partitions-1:0][        QUOTA_W-1:0] ovf_count_i,
    output ring_state_t [CFG.num_partitions-1:0]                      ring_state_o,
    output ring_event_t [CFG.num_partitions-1:0]                      ring_event_o,
    output logic                                                      ovf_push_valid_o,
    input  logic                                                      ovf_push_ready_i,
    output ovf_push_t                                                 ovf_push_o,
    output logic        [CFG.num_partitions-1:0]                      part_idle_o,
    output logic        [CFG.num_partitions-1:0][        QUOTA_W-1:0] part_inflight_o,

    // KEY STORE
    output key_lookup_req_t key_lookup_o,
    input  key_lookup_t     key_lookup_i,
    output key_use_t        key_accept_o,
    output key_use_t        key_done_o,
    output key_install_t    key_install_o,
    output key_zero_req_t   key_zero_req_o,
    input  logic            key_zero_ready_i,
    input  key_zero_rsp_t   key_zero_rsp_i,

    // SCHEDULER
    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    // STAGING READ PORT
    input  frame_phase_t                     frame_phase_i,
    input  stage_req_t   [CFG.num_cores-1:0] stage_req_i,
    output stage_rsp_t   [CFG.num_cores-1:0] stage_rsp_o,

    // GUARD
    input  logic       result_valid_i,
    output logic       result_ready_o,
    input  result_t    result_i,
    output out_req_t   slot_read_o,
    output core_id_t   slot_read_core_o,
    output logic       slot_read_slot_o,
    input  host_word_t slot_read_data_i,
    output logic       slot_release_valid_o,
    output core_id_t   slot_release_core_o,
    output logic       slot_release_slot_o,

    // AXI4 MANAGER
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [    AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [    AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [    AXI_ID_W-1:0] m_axi_arid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [    AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i
);

  localparam int unsigned PartW = clog2_min1(CFG.num_partitions);
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned JobRamDepth = NumParts * JOB_SLOTS;
  localparam int unsigned JobRamAddrW = clog2_min1(JobRamDepth);
  localparam int unsigned CountW = $clog2(JOB_SLOTS + 1);
  localparam int unsigned ZeroDepth = 4;
  localparam axi_addr_t DescLast = axi_addr_t'(DESC_BYTES) - 1'b1;

  typedef logic [NumParts-1:0] part_vec_t;
  typedef logic [NumParts-1:0][JOB_SLOTS-1:0] job_vec_t;

  // fields the scheduler needs, kept per job
  typedef struct packed {
    opcode_e                  opcode;
    logic                     is_public;
    curve_e                   curve;
    size_bits_t               size_bits;
    size_bits_t               exp_bits;
    slot_id_t                 key_slot;
    cost_t                    cost;
    logic [ENTROPY_CNT_W-1:0] entropy_words;
  } sched_rec_t;

  typedef struct packed {
    logic                 valid;
    part_id_t             part;
    job_idx_t             job;
    slot_id_t             slot;
    logic [KEY_LEN_W-1:0] length;
  } zero_entry_t;

  // Round robin: the first requester after the last one served.
  function automatic logic [PART_ID_W:0] rr_pick(part_vec_t request, part_id_t last);
    logic [PART_ID_W:0] pick;
    pick = '0;
    for (int k = 2 * NumParts - 1; k >= 0; k--) begin
      int p;
      p = k % NumParts;
      if (request[p] && (k >= NumParts ? (p <= int'(last)) : (p > int'(last)))) begin
        pick = {1'b1, part_id_t'(p)};
      end
    end
    return pick;
  endfunction

  function automatic job_idx_t first_job(logic [JOB_SLOTS-1:0] request);
    job_idx_t job;
    job = '0;
    for (int j = JOB_SLOTS - 1; j >= 0; j--) begin
      if (request[j]) job = job_idx_t'(j);
    end
    return job;
  endfunction

  // JOB TABLE AND RING STATE
  job_state_e  [NumParts-1:0][JOB_SLOTS-1:0] state_q;
  status_e     [NumParts-1:0][JOB_SLOTS-1:0] end_status_q;
  status_e     [NumParts-1:0]                fetch_status_q;
  ring_idx_t   [NumParts-1:0]                sq_head_q;
  ring_idx_t   [NumParts-1:0]                cq_tail_q;
  part_vec_t                                 paused_q;
  status_e     [NumParts-1:0]                pause_code_q;
  part_vec_t                                 divert_q;
  ring_event_t [NumParts-1:0]                event_q;
  part_vec_t                                 idle_q;

  job_vec_t                                  in_free;
  job_vec_t                                  in_fetch;
  job_vec_t                                  in_desc;
  job_vec_t                                  in_check;
  job_vec_t                                  in_stage;
  job_vec_t                                  in_read;
  job_vec_t                                  in_ready;
  job_vec_t                                  in_end;
  logic        [NumParts-1:0][   CountW-1:0] inflight;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      inflight[p] = '0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        in_free[p][j] = (state_q[p][j] == JOB_FREE);
        in_fetch[p][j] = (state_q[p][j] == JOB_FETCH);
        in_desc[p][j] = (state_q[p][j] == JOB_DESC);
        in_check[p][j] = (state_q[p][j] == JOB_CHECK);
        in_stage[p][j] = (state_q[p][j] == JOB_STAGE);
        in_read[p][j] = (state_q[p][j] == JOB_READ);
        in_ready[p][j] = (state_q[p][j] == JOB_READY);
        in_end[p][j] = (state_q[p][j] == JOB_END);
        inflight[p] = inflight[p] + CountW'(!in_free[p][j]);
      end
    end
  end

  // SUBUNIT SIGNALS
  logic                                       fetch_valid_q;
  part_id_t                                   fetch_part_q;
  job_idx_t                                   fetch_job_q;
  part_id_t                                   fetch_rr_q;
  logic                                       desc_valid;
  logic                                       desc_ready;
  read_cmd_t                                  desc_cmd;
  logic                                       desc_window_ok;
  logic                                       desc_window_fail;
  logic                                       opnd_valid;
  logic                                       opnd_ready;
  read_cmd_t                                  opnd_cmd;
  read_beat_t                                 beat;
  read_done_t                                 read_done;
  part_vec_t                                  read_busy;

  logic                                       check_valid;
  logic                                       check_ready;
  part_id_t                                   check_part;
  job_idx_t                                   check_job;
  part_id_t                                   check_rr_q;
  job_move_t                                  check_done;
  job_rec_t                                   rec;
  logic                                       zero_push_valid;
  logic                                       zero_push_ready;
  logic        [KEY_LEN_W-1:0]                zero_length;
  logic                                       validate_busy;
  part_id_t                                   validate_part;

  job_ref_t                                   stage_alloc;
  job_vec_t                                   stage_finished;
  status_e     [ NumParts-1:0][JOB_SLOTS-1:0] stage_status;
  stage_addr_t [ NumParts-1:0][JOB_SLOTS-1:0] stage_base;
  part_vec_t                                  stage_busy;
  job_vec_t                                   stage_free;

  logic                                       end_valid;
  logic                                       end_ready;
  part_id_t                                   end_part;
  job_idx_t                                   end_job;
  part_id_t                                   end_rr_q;
  retire_t                                    retire;
  part_vec_t                                  writer_busy;
  part_vec_t                                  cpl_busy;
  logic                                       result_fire;

  assign result_fire = result_valid_i && result_ready_o;

  // FETCH
  // A partition is offered when its ring has work, nothing of its own descriptor path is busy,
  // and quota, completion ring and staging leave room for one more job.
  part_vec_t               fetch_eligible;
  logic      [PART_ID_W:0] fetch_pick;
  logic                    fetch_take;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ring_idx_t sq_mask;
      ring_idx_t cq_mask;
      logic [RING_IDX_W:0] cq_used;
      logic [RING_IDX_W:0] cq_size;
      logic [QUOTA_W:0] held;
      sq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].sq_log2) - 13'd1);
      cq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].cq_log2) - 13'd1);
      cq_used = (RING_IDX_W + 1)'((cq_tail_q[p] - ring_cfg_i[p].cq_head) & cq_mask);
      cq_size = (RING_IDX_W + 1)'(13'd1 << ring_cfg_i[p].cq_log2);
      held = (QUOTA_W + 1)'(inflight[p]) + (QUOTA_W + 1)'(ovf_count_i[p]);
      fetch_eligible[p] = ring_cfg_i[p].enable && !paused_q[p] && !part_reset_i[p]
          && ((ring_cfg_i[p].sq_tail & sq_mask) != sq_head_q[p])
          && !(|in_fetch[p]) && !(|in_desc[p]) && !(|in_check[p]) && !(|in_stage[p])
          && (held < (QUOTA_W + 1)'(part_cfg_i[p].quota))
          && (cq_used + (RING_IDX_W + 1)'(inflight[p]) + 2 <= cq_size)
          && !(fetch_valid_q && fetch_part_q == part_id_t'(p));
    end
    fetch_pick = rr_pick(fetch_eligible, fetch_rr_q);
  end

  assign fetch_take = fetch_pick[PART_ID_W] && (!fetch_valid_q || desc_ready || desc_window_fail);

  always_comb begin
    ring_idx_t sq_mask;
    ring_idx_t index;
    sq_mask = ring_idx_t'((13'd1 << ring_cfg_i[fetch_part_q].sq_log2) - 13'd1);
    index = sq_head_q[fetch_part_q] & sq_mask;
    desc_cmd = '{
        part: fetch_part_q,
        job: fetch_job_q,
        addr: {ring_cfg_i[fetch_part_q].sq_base[AXI_ADDR_W-1:6], 6'd0} + (axi_addr_t'(index) << 6),
        len: 8'(DESC_WORDS - 1),
        stage_addr: '0
    };
  end

  srg_qmgr_window #(
      .NUM_WINDOWS(CFG.num_windows)
  ) u_desc_window (
      .windows_i(windows_i[fetch_part_q]),
      .first_i  (desc_cmd.addr),
      .last_i   (desc_cmd.addr + DescLast),
      .write_i  (1'b0),
      .allowed_o(desc_window_ok)
  );

  assign desc_valid = fetch_valid_q && !part_reset_i[PartW'(fetch_part_q)] && desc_window_ok;
  assign desc_window_fail = fetch_valid_q && !part_reset_i[PartW'(fetch_part_q)] && !desc_window_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_part_q <= '0;
      fetch_job_q <= '0;
      fetch_rr_q <= '0;
    end else begin
      if (fetch_take) begin
        fetch_valid_q <= 1'b1;
        fetch_part_q <= fetch_pick[PART_ID_W-1:0];
        fetch_job_q <= first_job(in_free[fetch_pick[PART_ID_W-1:0]]);
        fetch_rr_q <= fetch_pick[PART_ID_W-1:0];
      end else if (desc_ready || desc_window_fail || part_reset_i[PartW'(fetch_part_q)]) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  // READ SIDE
  srg_qmgr_read #(
      .CFG(CFG)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .windows_i      (windows_i),
      .part_reset_i   (part_reset_i),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_cmd_i     (desc_cmd),
      .opnd_valid_i   (opnd_valid),
      .opnd_ready_o   (opnd_ready),
      .opnd_cmd_i     (opnd_cmd),
      .beat_o         (beat),
      .done_o         (read_done),
      .part_busy_o    (read_busy),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  assign m_axi_arsize_o  = AXI_SIZE_8B;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arcache_o = AXI_CACHE_NORMAL;
  assign m_axi_arprot_o  = AXI_PROT_DATA;

  // VALIDATION
  part_vec_t check_request;
  logic [PART_ID_W:0] check_pick;

  always_comb begin
    for (int p = 0; p < NumParts; p++) check_request[p] = |in_desc[p];
    check_pick = rr_pick(check_request, check_rr_q);
  end

  assign check_valid = check_pick[PART_ID_W];
  assign check_part  = check_pick[PART_ID_W-1:0];
  assign check_job   = first_job(in_desc[check_part]);

  srg_qmgr_validate #(
      .CFG(CFG)
  ) u_validate (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .part_reset_i        (part_reset_i),
      .windows_i           (windows_i),
      .beat_i              (beat),
      .check_valid_i       (check_valid),
      .check_ready_o       (check_ready),
      .check_part_i        (check_part),
      .check_job_i         (check_job),
      .check_fetch_status_i(fetch_status_q[check_part]),
      .key_lookup_o        (key_lookup_o),
      .key_lookup_i        (key_lookup_i),
      .key_accept_o        (key_accept_o),
      .done_o              (check_done),
      .rec_o               (rec),
      .zero_valid_o        (zero_push_valid),
      .zero_ready_i        (zero_push_ready),
      .zero_length_o       (zero_length),
      .busy_o              (validate_busy),
      .busy_part_o         (validate_part)
  );

  // STAGING
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        stage_free[p][j] = (in_read[p][j] && stage_finished[p][j] && stage_status[p][j] != ST_OK)
            || (result_fire && result_i.part == part_id_t'(p)
                && result_i.job_id == JOB_ID_W'(j));
      end
    end
  end

  srg_qmgr_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .windows_i    (windows_i),
      .part_reset_i (part_reset_i),
      .rec_valid_i  (check_done.valid),
      .rec_part_i   (check_done.part),
      .rec_job_i    (check_done.job),
      .rec_i        (rec),
      .pending_i    (in_stage),
      .free_i       (stage_free),
      .alloc_o      (stage_alloc),
      .finished_o   (stage_finished),
      .status_o     (stage_status),
      .base_o       (stage_base),
      .busy_o       (stage_busy),
      .opnd_valid_o (opnd_valid),
      .opnd_ready_i (opnd_ready),
      .opnd_cmd_o   (opnd_cmd),
      .beat_i       (beat),
      .done_i       (read_done),
      .frame_phase_i(frame_phase_i),
      .stage_req_i  (stage_req_i),
      .stage_rsp_o  (stage_rsp_o)
  );

  // SCHEDULER HAND-OFF
  sched_rec_t               sched_wdata;
  sched_rec_t               sched_rdata;
  part_vec_t                ready_request;
  logic       [PART_ID_W:0] ready_pick;
  part_id_t                 ready_rr_q;
  logic                     offer_take;
  logic                     offer_load_q;
  part_id_t                 offer_part_q;
  job_idx_t                 offer_job_q;
  logic                     job_valid_q;
  job_t                     job_q;

  assign sched_wdata = '{
          opcode: rec.opcode,
          is_public: rec.is_public,
          curve: rec.curve,
          size_bits: rec.size_bits,
          exp_bits: rec.exp_bits,
          key_slot: rec.key_slot,
          cost: rec.cost,
          entropy_words: rec.entropy_words
      };

  always_comb begin
    for (int p = 0; p < NumParts; p++) ready_request[p] = |in_ready[p];
    ready_pick = rr_pick(ready_request, ready_rr_q);
  end

  assign offer_take = ready_pick[PART_ID_W] && !offer_load_q
      && (!job_valid_q || job_ready_i || part_reset_i[PartW'(job_q.part)]);

  srg_ram_1r1w #(
      .DEPTH(JobRamDepth),
      .WIDTH($bits(sched_rec_t))
  ) u_job_ram (
      .clk_i(clk_i),
      .re_i(offer_take),
      .raddr_i(JobRamAddrW'({
        ready_pick[PART_ID_W-1:0], first_job(in_ready[ready_pick[PART_ID_W-1:0]])
      })),
      .rdata_o(sched_rdata),
      .we_i(check_done.valid),
      .waddr_i(JobRamAddrW'({check_done.part, check_done.job})),
      .wdata_i(sched_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_rr_q <= '0;
      offer_load_q <= 1'b0;
      offer_part_q <= '0;
      offer_job_q <= '0;
      job_valid_q <= 1'b0;
      job_q <= '0;
    end else begin
      offer_load_q <= offer_take;
      if (offer_take) begin
        ready_rr_q   <= ready_pick[PART_ID_W-1:0];
        offer_part_q <= ready_pick[PART_ID_W-1:0];
        offer_job_q  <= first_job(in_ready[ready_pick[PART_ID_W-1:0]]);
      end
      if (offer_load_q && !part_reset_i[PartW'(offer_part_q)]) begin
        job_valid_q <= 1'b1;
        job_q <= '{
            part: offer_part_q,
            job_id: JOB_ID_W'(offer_job_q),
            opcode: sched_rdata.opcode,
            is_public: sched_rdata.is_public,
            curve: sched_rdata.curve,
            size_bits: sched_rdata.size_bits,
            exp_bits: sched_rdata.exp_bits,
            key_slot: sched_rdata.key_slot,
            stage_base: stage_base[offer_part_q][offer_job_q],
            cost: sched_rdata.cost,
            entropy_words: sched_rdata.entropy_words
        };
      end else if (job_ready_i || part_reset_i[PartW'(job_q.part)]) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // A job of a partition in reset is withdrawn; the scheduler sees the same reset.
  assign job_valid_o = job_valid_q && !part_reset_i[PartW'(job_q.part)];
  assign job_o = job_q;

  // ZEROIZATION
  zero_entry_t [ZeroDepth-1:0] zero_q;
  logic        [          1:0] zero_head_q;
  logic        [          2:0] zero_count_q;
  logic                        zero_sent_q;
  zero_entry_t                 zero_head;
  logic                        zero_finish;

  assign zero_head = zero_q[zero_head_q];
  assign zero_push_ready = (zero_count_q < 3'(ZeroDepth));
  assign key_zero_req_o = '{
          valid: (zero_count_q != '0) && !zero_sent_q && !part_reset_i[PartW'(zero_head.part)],
          part: zero_head.part,
          first: zero_head.slot,
          length: zero_head.length
      };
  // An entry of a partition in reset that was never sent is dropped at once.
  assign zero_finish = (zero_count_q != '0)
      && (zero_sent_q ? key_zero_rsp_i.done : part_reset_i[PartW'(zero_head.part)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '0;
      zero_head_q <= '0;
      zero_count_q <= '0;
      zero_sent_q <= 1'b0;
    end else begin
      logic [2:0] count;
      count = zero_count_q;
      if (key_zero_req_o.valid && key_zero_ready_i) zero_sent_q <= 1'b1;
      if (zero_finish) begin
        zero_q[zero_head_q].valid <= 1'b0;
        zero_head_q <= zero_head_q + 1'b1;
        zero_sent_q <= 1'b0;
        count = count - 1'b1;
      end
      if (zero_push_valid && zero_push_ready) begin
        zero_q[2'(zero_head_q+2'(zero_count_q))] <= '{
            valid: 1'b1,
            part: check_done.part,
            job: check_done.job,
            slot: rec.key_slot,
            length: zero_length
        };
        count = count + 1'b1;
      end
      zero_count_q <= count;
    end
  end

  status_e zero_status;

  always_comb begin
    if (key_zero_rsp_i.refused) zero_status = ST_KEY_SLOT;
    else if (!key_zero_rsp_i.ok) zero_status = ST_FAULT;
    else zero_status = ST_OK;
  end

  // WRITER
  part_vec_t end_request;
  logic [PART_ID_W:0] end_pick;

  always_comb begin
    for (int p = 0; p < NumParts; p++) end_request[p] = (|in_end[p]) && !part_reset_i[p];
    end_pick = rr_pick(end_request, end_rr_q);
  end

  assign end_valid = end_pick[PART_ID_W];
  assign end_part  = end_pick[PART_ID_W-1:0];
  assign end_job   = first_job(in_end[end_part]);

  srg_qmgr_writer #(
      .CFG(CFG)
  ) u_writer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .windows_i           (windows_i),
      .ring_cfg_i          (ring_cfg_i),
      .part_reset_i        (part_reset_i),
      .cq_tail_i           (cq_tail_q),
      .divert_i            (divert_q),
      .rec_valid_i         (check_done.valid),
      .rec_part_i          (check_done.part),
      .rec_job_i           (check_done.job),
      .rec_i               (rec),
      .result_valid_i      (result_valid_i),
      .result_ready_o      (result_ready_o),
      .result_i            (result_i),
      .end_valid_i         (end_valid),
      .end_ready_o         (end_ready),
      .end_part_i          (end_part),
      .end_job_i           (end_job),
      .end_status_i        (end_status_q[end_part][end_job]),
      .retire_o            (retire),
      .key_done_o          (key_done_o),
      .key_install_o       (key_install_o),
      .ovf_push_valid_o    (ovf_push_valid_o),
      .ovf_push_ready_i    (ovf_push_ready_i),
      .ovf_push_o          (ovf_push_o),
      .busy_o              (writer_busy),
      .cpl_busy_o          (cpl_busy),
      .slot_read_o         (slot_read_o),
      .slot_read_core_o    (slot_read_core_o),
      .slot_read_slot_o    (slot_read_slot_o),
      .slot_read_data_i    (slot_read_data_i),
      .slot_release_valid_o(slot_release_valid_o),
      .slot_release_core_o (slot_release_core_o),
      .slot_release_slot_o (slot_release_slot_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_bresp_i       (m_axi_bresp_i)
  );

  // Every write uses one ID, so write responses return in issue order.
  assign m_axi_awid_o = '0;
  assign m_axi_awsize_o = AXI_SIZE_8B;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = AXI_CACHE_NORMAL;
  assign m_axi_awprot_o = AXI_PROT_DATA;

  // PAUSE REQUESTS
  part_vec_t new_pause;
  status_e [NumParts-1:0] new_pause_code;

  always_comb begin
    new_pause = '0;
    new_pause_code = '0;
    for (int p = NumParts - 1; p >= 0; p--) begin
      for (int j = JOB_SLOTS - 1; j >= 0; j--) begin
        if (in_read[p][j] && stage_finished[p][j] && status_pauses(stage_status[p][j])) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = stage_status[p][j];
        end
      end
      if (retire.valid && retire.part == part_id_t'(p) && retire.kind != RETIRE_DROP) begin
        if (status_pauses(retire.status)) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = retire.status;
        end
        // a record diverted after a resume pauses the ring again
        if (retire.kind == RETIRE_OVERFLOW) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = retire.failed ? retire.cause : ST_WRITE_ERROR;
        end
      end
      if (check_done.valid && check_done.part == part_id_t'(p) && status_pauses(
              check_done.status
          )) begin
        new_pause[p] = 1'b1;
        new_pause_code[p] = check_done.status;
      end
    end
  end

  // JOB TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      end_status_q <= '0;
      fetch_status_q <= '0;
      check_rr_q <= '0;
      end_rr_q <= '0;
    end else begin
      if (check_valid && check_ready) check_rr_q <= check_part;
      if (end_valid && end_ready) end_rr_q <= end_part;

      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          logic here;
          unique case (state_q[p][j])
            JOB_FREE: begin
              if (fetch_take && fetch_pick[PART_ID_W-1:0] == part_id_t'(p) && first_job(
                      in_free[p]
                  ) == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_FETCH;
              end
            end
            JOB_FETCH: begin
              here = fetch_valid_q && fetch_part_q == part_id_t'(p) && fetch_job_q == job_idx_t'(j);
              if (here && desc_window_fail) begin
                state_q[p][j] <= JOB_DESC;
                fetch_status_q[p] <= ST_WINDOW;
              end else if (read_done.valid && read_done.desc && read_done.part == part_id_t'(p)
                           && read_done.job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_DESC;
                fetch_status_q[p] <= read_done.error ? ST_READ_ERROR : ST_OK;
              end
            end
            JOB_DESC: begin
              if (check_valid && check_ready && check_part == part_id_t'(p)
                  && check_job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_CHECK;
              end
            end
            JOB_CHECK: begin
              if (check_done.valid && check_done.part == part_id_t'(p)
                  && check_done.job == job_idx_t'(j)) begin
                state_q[p][j] <= check_done.next;
                end_status_q[p][j] <= check_done.status;
              end
            end
            JOB_STAGE: begin
              if (stage_alloc.valid && stage_alloc.part == part_id_t'(p)
                  && stage_alloc.job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_READ;
              end
            end
            JOB_READ: begin
              if (stage_finished[p][j]) begin
                state_q[p][j] <= (stage_status[p][j] == ST_OK) ? JOB_READY : JOB_END;
                end_status_q[p][j] <= stage_status[p][j];
              end
            end
            JOB_READY: begin
              if (offer_take && ready_pick[PART_ID_W-1:0] == part_id_t'(p) && first_job(
                      in_ready[p]
                  ) == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_RUN;
              end
            end
            JOB_RUN: begin
              if (result_fire && result_i.part == part_id_t'(p)
                  && result_i.job_id == JOB_ID_W'(j)) begin
                state_q[p][j] <= JOB_WRITE;
              end
            end
            JOB_ZERO: begin
              if (zero_finish && zero_sent_q && zero_head.part == part_id_t'(p)
                  && zero_head.job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_END;
                end_status_q[p][j] <= zero_status;
              end
            end
            JOB_END: begin
              if (end_valid && end_ready && end_part == part_id_t'(p)
                  && end_job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_WRITE;
              end
            end
            JOB_WRITE: begin
              if (retire.valid && retire.part == part_id_t'(p) && retire.job == job_idx_t'(j)) begin
                state_q[p][j] <= JOB_FREE;
              end
            end
            default: state_q[p][j] <= JOB_FREE;
          endcase
        end
        if (part_reset_i[p]) begin
          state_q[p] <= '0;
          fetch_status_q[p] <= ST_OK;
        end
      end
    end
  end

  // RING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q <= '0;
      cq_tail_q <= '0;
      paused_q <= '0;
      pause_code_q <= '0;
      divert_q <= '0;
      event_q <= '0;
      idle_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        ring_idx_t sq_mask;
        ring_idx_t cq_mask;
        logic ring_retire;
        logic overflow_retire;
        sq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].sq_log2) - 13'd1);
        cq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].cq_log2) - 13'd1);
        ring_retire = retire.valid && retire.part == part_id_t'(p) && retire.kind == RETIRE_RING;
        overflow_retire = retire.valid && retire.part == part_id_t'(p)
            && retire.kind == RETIRE_OVERFLOW;

        if (check_done.valid && check_done.part == part_id_t'(p)) begin
          sq_head_q[p] <= (sq_head_q[p] + 1'b1) & sq_mask;
        end
        if (ring_retire) begin
          cq_tail_q[p] <= (cq_tail_q[p] + 1'b1) & cq_mask;
        end

        // a pause raised in the cycle of a resume wins
        if (new_pause[p]) begin
          paused_q[p] <= 1'b1;
          if (!paused_q[p] || resume_i[p]) pause_code_q[p] <= new_pause_code[p];
        end else if (resume_i[p] && paused_q[p]) begin
          paused_q[p] <= 1'b0;
        end

        if (overflow_retire) begin
          divert_q[p] <= 1'b1;
        end else if (!paused_q[p] && ovf_count_i[p] == '0 && !cpl_busy[p]) begin
          divert_q[p] <= 1'b0;
        end

        event_q[p] <= '{
            completion: ring_retire,
            pause: new_pause[p] && (!paused_q[p] || resume_i[p]),
            overflow: overflow_retire
        };

        idle_q[p] <= part_reset_i[p] && !read_busy[p] && !writer_busy[p] && !stage_busy[p]
            && !(validate_busy && validate_part == part_id_t'(p))
            && !(fetch_valid_q && fetch_part_q == part_id_t'(p))
            && !(job_valid_q && job_q.part == part_id_t'(p))
            && !(offer_load_q && offer_part_q == part_id_t'(p))
            && !zero_busy(
            part_id_t'(p)
        );

        if (part_reset_i[p]) begin
          sq_head_q[p] <= '0;
          cq_tail_q[p] <= '0;
          paused_q[p] <= 1'b0;
          pause_code_q[p] <= ST_OK;
          divert_q[p] <= 1'b0;
          event_q[p] <= '0;
        end
      end
    end
  end

  function automatic logic zero_busy(part_id_t part);
    logic busy;
    busy = 1'b0;
    for (int i = 0; i < ZeroDepth; i++) begin
      if (zero_q[i].valid && zero_q[i].part == part) busy = 1'b1;
    end
    return busy;
  endfunction

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ring_state_o[p] = '{
          sq_head: sq_head_q[p],
          cq_tail: cq_tail_q[p],
          paused: paused_q[p],
          pause_code: pause_code_q[p]
      };
      part_inflight_o[p] = QUOTA_W'(inflight[p]);
    end
  end

  assign ring_event_o = event_q;
  assign part_idle_o  = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumParts-1:0][31:0] accepted_q;
  logic [NumParts-1:0][31:0] completed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q  <= '0;
      completed_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        if (part_reset_i[p]) begin
          accepted_q[p]  <= '0;
          completed_q[p] <= '0;
        end else begin
          if (check_done.valid && check_done.part == part_id_t'(p)) begin
            accepted_q[p] <= accepted_q[p] + 1;
          end
          if (retire.valid && retire.part == part_id_t'(p) && retire.kind != RETIRE_DROP) begin
            completed_q[p] <= completed_q[p] + 1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_part_assert
    // exactly one completion for every accepted descriptor
    a_no_extra_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      completed_q[p] <= accepted_q[p]);

    a_every_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      inflight[p] == '0 |-> completed_q[p] == accepted_q[p]);

    a_quota :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      fetch_take && fetch_pick[PART_ID_W-1:0] == part_id_t'(p) |-> |in_free[p]);
  end

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o && !job_ready_i |=> $stable(
      job_o
  ) || part_reset_i[PartW'($past(
      job_o.part
  ))]);

  a_ovf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_push_valid_o && !ovf_push_ready_i |=> ovf_push_valid_o && $stable(
      ovf_push_o
  ));

  a_zero_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_zero_req_o.valid && !key_zero_ready_i && !part_reset_i[PartW'(key_zero_req_o.part)]
        |=> $stable(
      key_zero_req_o
  ));

  // every write uses ID 0
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> m_axi_bid_i == '0);

  a_zero_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_count_q != '0 |-> zero_head.valid);

  a_desc_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid |-> desc_window_ok);

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_fire && !part_reset_i[PartW'(result_i.part)]
        |-> state_q[result_i.part][job_idx_t'(result_i.job_id)] == JOB_RUN);
`endif

endmodule
