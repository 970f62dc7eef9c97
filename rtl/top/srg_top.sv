// Sarangi-PKA top level: register file, queue manager, scheduler, shared units and cores.
module srg_top
  import srg_pkg::*;
  import srg_keygen_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 MANAGEMENT
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  REG_DATA_W-1:0] apb_pwdata_i,
    input  logic [REG_DATA_W/8-1:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [  REG_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    // AXI4-LITE PARTITION PAGES
    input  logic                    s_axil_awvalid_i,
    output logic                    s_axil_awready_o,
    input  logic [ PAGE_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [             2:0] s_axil_awprot_i,
    input  logic                    s_axil_wvalid_i,
    output logic                    s_axil_wready_o,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb_i,
    output logic                    s_axil_bvalid_o,
    input  logic                    s_axil_bready_i,
    output logic [             1:0] s_axil_bresp_o,
    input  logic                    s_axil_arvalid_i,
    output logic                    s_axil_arready_o,
    input  logic [ PAGE_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [             2:0] s_axil_arprot_i,
    output logic                    s_axil_rvalid_o,
    input  logic                    s_axil_rready_i,
    output logic [  REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [             1:0] s_axil_rresp_o,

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
    input  logic                    m_axi_rlast_i,

    // ENTROPY SOURCE
    input  logic       entropy_valid_i,
    output logic       entropy_ready_o,
    input  host_word_t entropy_data_i,
    input  logic       entropy_health_fail_i,

    // INTERRUPTS AND ALARM
    output logic [CFG.num_partitions-1:0] irq_o,
    output logic                          alarm_o
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam int unsigned PartW = clog2_min1(NumParts);

  // FRAME
  frame_phase_t frame_phase;

  srg_frame u_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_o(frame_phase)
  );

  // MANAGEMENT TABLES AND RINGS
  window_t     [NumParts-1:0][CFG.num_windows-1:0] windows;
  part_cfg_t   [NumParts-1:0]                      part_cfg;
  cost_t                                           base_quantum;
  logic        [NumParts-1:0]                      halt;
  ring_cfg_t   [NumParts-1:0]                      ring_cfg;
  ring_state_t [NumParts-1:0]                      ring_state;
  ring_event_t [NumParts-1:0]                      ring_event;
  logic        [NumParts-1:0][         QUOTA_W-1:0] inflight;
  logic        [NumParts-1:0]                      resume;
  logic                                            ovf_push_valid;
  logic                                            ovf_push_ready;
  ovf_push_t                                       ovf_push;
  logic        [NumParts-1:0][         QUOTA_W-1:0] ovf_count;

  // PARTITION RESET
  logic [NumParts-1:0] part_reset;
  logic [NumParts-1:0] qmgr_idle;
  logic [NumParts-1:0] sched_idle;
  logic [NumParts-1:0] guard_busy;
  logic [NumParts-1:0] keygen_idle;
  logic [NumParts-1:0] kg_fetch_idle;
  logic [NumParts-1:0] part_idle;

  // ALARM AND ENTROPY HEALTH
  alarm_vec_t guard_alarm;
  alarm_vec_t keystore_alarm;
  alarm_vec_t keygen_alarm;
  alarm_vec_t alarm_causes;
  logic       entropy_fail;
  logic       entropy_clear;

  // KEY STORE
  key_owner_t      [CFG.num_key_slots-1:0] key_owner;
  logic            [CFG.num_key_slots-1:0] key_valid;
  key_zero_req_t                           owner_zero_req;
  logic                                    owner_zero_ready;
  key_zero_rsp_t                           owner_zero_rsp;
  key_zero_req_t                           job_zero_req;
  logic                                    job_zero_ready;
  key_zero_rsp_t                           job_zero_rsp;
  key_lookup_req_t                         key_lookup_req;
  key_lookup_t                             key_lookup;
  key_use_t                                key_release;
  key_use_t                                key_done;
  logic            [CFG.num_key_slots-1:0] key_writing;
  logic            [CFG.num_key_slots-1:0] key_quiet;
  key_lookup_req_t                         kg_claim;
  logic            [NumParts-1:0]          kg_quiet;
  logic            [NumParts-1:0]          part_clear;
  key_install_t                            key_install;
  key_install_t                            import_install;
  key_install_t                            keygen_install;
  logic                                    keygen_install_ready;
  key_req_t        [NumCores-1:0]          core_key_req;
  key_rsp_t        [NumCores-1:0]          core_key_rsp;
  key_req_t                                shared_key_req;
  logic                                    shared_key_gnt;
  key_rsp_t                                shared_key_rsp;
  logic                                    keygen_entropy_valid;
  logic                                    keygen_entropy_ready;
  host_word_t                              keygen_entropy_word;

  // An import's install goes first, and a generated record waits a cycle for the port.
  assign key_install = import_install.valid ? import_install : keygen_install;
  assign keygen_install_ready = !import_install.valid;

  // KEY GENERATION
  logic                kg_job_valid;
  job_t                kg_job;
  logic [NumParts-1:0] kg_sched_free;
  logic [NumParts-1:0] kg_active;
  logic                kg_req_valid;
  kg_req_t             kg_request;
  logic [NumParts-1:0] kg_free;
  stage_req_t          kg_stage_req;
  stage_rsp_t          kg_stage_rsp;
  stage_release_t      kg_stage_release;
  logic                kg_sub_valid;
  logic                kg_sub_ready;
  kg_sub_t             kg_sub;
  logic                kg_sub_end_valid;
  kg_sub_end_t         kg_sub_end;

  // JOBS, DISPATCH AND RESULTS
  logic                                   job_valid;
  logic                                   job_ready;
  job_t                                   job;
  stage_req_t    [NumCores-1:0]           stage_req;
  stage_rsp_t    [NumCores-1:0]           stage_rsp;
  logic          [NumCores-1:0]           dispatch_valid;
  dispatch_t                              dispatch;
  logic                                   dispatch_slot;
  logic          [NumCores-1:0]           core_idle;
  logic          [NumCores-1:0]           core_abort;
  logic          [NumCores-1:0]           core_done_valid;
  core_done_t    [NumCores-1:0]           core_done;
  logic          [NumCores-1:0][1:0]      slot_free;
  logic          [NumCores-1:0]           ho_ready;
  ho_free_t                               ho_free;
  logic                                   end_valid;
  logic                                   end_ready;
  job_end_t                               job_end;
  logic                                   result_valid;
  logic                                   result_ready;
  result_t                                result;
  out_req_t                               slot_read;
  core_id_t                               slot_read_core;
  logic                                   slot_read_slot;
  host_word_t                             slot_read_data;
  logic                                   slot_release_valid;
  core_id_t                               slot_release_core;
  logic                                   slot_release_slot;
  logic          [NumCores-1:0][ENTROPY_CNT_W-1:0] entropy_count;
  entropy_take_t                          entropy_take;
  logic          [NumCores-1:0]           core_entropy_valid;
  host_word_t    [NumCores-1:0]           core_entropy_word;

  // STATUS AND CHARGE COUNTERS
  cost_t [NumParts-1:0] charge_total;
  cost_t [NumParts-1:0] busy_count;
  cost_t [NumParts-1:0] charged_count;
  logic  [NumParts-1:0] charge_clear;

  srg_status #(
      .CFG(CFG)
  ) u_status (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .part_reset_i     (part_reset),
      .qmgr_idle_i      (qmgr_idle),
      .sched_idle_i     (sched_idle),
      .guard_busy_i     (guard_busy),
      .keygen_idle_i    (keygen_idle),
      .kg_fetch_idle_i  (kg_fetch_idle),
      .part_idle_o      (part_idle),
      .part_clear_o     (part_clear),
      .guard_alarm_i    (guard_alarm),
      .keystore_alarm_i (keystore_alarm),
      .keygen_alarm_i   (keygen_alarm),
      .alarm_causes_o   (alarm_causes),
      .dispatch_valid_i (dispatch_valid),
      .dispatch_part_i  (dispatch.job.part),
      .core_done_valid_i(core_done_valid),
      .charge_total_i   (charge_total),
      .charge_clear_i   (charge_clear),
      .busy_o           (busy_count),
      .charged_o        (charged_count)
  );

  // REGISTERS
  srg_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (apb_psel_i),
      .penable_i         (apb_penable_i),
      .pwrite_i          (apb_pwrite_i),
      .paddr_i           (apb_paddr_i),
      .pwdata_i          (apb_pwdata_i),
      .pstrb_i           (apb_pstrb_i),
      .pprot_i           (apb_pprot_i),
      .pready_o          (apb_pready_o),
      .prdata_o          (apb_prdata_o),
      .pslverr_o         (apb_pslverr_o),
      .page_awvalid_i    (s_axil_awvalid_i),
      .page_awready_o    (s_axil_awready_o),
      .page_awaddr_i     (s_axil_awaddr_i),
      .page_awprot_i     (s_axil_awprot_i),
      .page_wvalid_i     (s_axil_wvalid_i),
      .page_wready_o     (s_axil_wready_o),
      .page_wdata_i      (s_axil_wdata_i),
      .page_wstrb_i      (s_axil_wstrb_i),
      .page_bvalid_o     (s_axil_bvalid_o),
      .page_bready_i     (s_axil_bready_i),
      .page_bresp_o      (s_axil_bresp_o),
      .page_arvalid_i    (s_axil_arvalid_i),
      .page_arready_o    (s_axil_arready_o),
      .page_araddr_i     (s_axil_araddr_i),
      .page_arprot_i     (s_axil_arprot_i),
      .page_rvalid_o     (s_axil_rvalid_o),
      .page_rready_i     (s_axil_rready_i),
      .page_rdata_o      (s_axil_rdata_o),
      .page_rresp_o      (s_axil_rresp_o),
      .window_o          (windows),
      .part_cfg_o        (part_cfg),
      .base_quantum_o    (base_quantum),
      .halt_o            (halt),
      .ring_cfg_o        (ring_cfg),
      .ring_state_i      (ring_state),
      .ring_event_i      (ring_event),
      .inflight_i        (inflight),
      .resume_o          (resume),
      .ovf_push_valid_i  (ovf_push_valid),
      .ovf_push_i        (ovf_push),
      .ovf_count_o       (ovf_count),
      .irq_o             (irq_o),
      .part_reset_o      (part_reset),
      .part_idle_i       (part_idle),
      .alarm_i           (alarm_causes),
      .alarm_o           (alarm_o),
      .entropy_fail_i    (entropy_fail),
      .entropy_clear_o   (entropy_clear),
      .busy_i            (busy_count),
      .charged_i         (charged_count),
      .charge_clear_o    (charge_clear),
      .key_owner_o       (key_owner),
      .key_valid_i       (key_valid),
      .owner_zero_o      (owner_zero_req),
      .owner_zero_ready_i(owner_zero_ready),
      .owner_zero_rsp_i  (owner_zero_rsp)
  );

  // The overflow FIFO is as deep as the largest quota and its records count as jobs in flight,
  // so a push always finds room.
  assign ovf_push_ready = 1'b1;

  // QUEUE MANAGER
  srg_qmgr #(
      .CFG(CFG)
  ) u_qmgr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .windows_i           (windows),
      .part_cfg_i          (part_cfg),
      .ring_cfg_i          (ring_cfg),
      .resume_i            (resume),
      .part_reset_i        (part_reset),
      .ovf_count_i         (ovf_count),
      .ring_state_o        (ring_state),
      .ring_event_o        (ring_event),
      .ovf_push_valid_o    (ovf_push_valid),
      .ovf_push_ready_i    (ovf_push_ready),
      .ovf_push_o          (ovf_push),
      .part_idle_o         (qmgr_idle),
      .part_inflight_o     (inflight),
      .key_lookup_o        (key_lookup_req),
      .key_lookup_i        (key_lookup),
      .key_release_o       (key_release),
      .key_done_o          (key_done),
      .key_quiet_i         (key_quiet),
      .key_install_o       (import_install),
      .key_zero_req_o      (job_zero_req),
      .key_zero_ready_i    (job_zero_ready),
      .key_zero_rsp_i      (job_zero_rsp),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .frame_phase_i       (frame_phase),
      .stage_req_i         (stage_req),
      .stage_rsp_o         (stage_rsp),
      .stage_shared_req_i  (kg_stage_req),
      .stage_shared_rsp_o  (kg_stage_rsp),
      .stage_release_i     (kg_stage_release),
      .result_valid_i      (result_valid),
      .result_ready_o      (result_ready),
      .result_i            (result),
      .slot_read_o         (slot_read),
      .slot_read_core_o    (slot_read_core),
      .slot_read_slot_o    (slot_read_slot),
      .slot_read_data_i    (slot_read_data),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_core_o (slot_release_core),
      .slot_release_slot_o (slot_release_slot),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awcache_o     (m_axi_awcache_o),
      .m_axi_awprot_o      (m_axi_awprot_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i)
  );

  // KEY STORE
  // A context holds its record from the cycle it takes a request. The claims of a reset
  // partition are cleared as its reset ends, when none of its jobs is left.
  assign kg_claim = '{
          valid: kg_req_valid && kg_free[PartW'(kg_request.job.part)],
          part: kg_request.job.part,
          slot: kg_request.job.key_slot,
          claim: KEY_CLAIM_WRITE,
          length: '0
      };

  srg_keystore #(
      .CFG(CFG)
  ) u_keystore (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (frame_phase),
      .core_req_i        (core_key_req),
      .core_rsp_o        (core_key_rsp),
      .shared_req_i      (shared_key_req),
      .shared_gnt_o      (shared_key_gnt),
      .shared_rsp_o      (shared_key_rsp),
      .owner_i           (key_owner),
      .key_valid_o       (key_valid),
      .key_writing_o     (key_writing),
      .key_quiet_o       (key_quiet),
      .lookup_i          (key_lookup_req),
      .lookup_o          (key_lookup),
      .check_release_i   (key_release),
      .done_release_i    (key_done),
      .install_i         (key_install),
      .part_clear_i      (part_clear),
      .kg_claim_i        (kg_claim),
      .kg_free_i         (kg_free),
      .kg_quiet_o        (kg_quiet),
      .job_zero_req_i    (job_zero_req),
      .job_zero_ready_o  (job_zero_ready),
      .job_zero_rsp_o    (job_zero_rsp),
      .owner_zero_req_i  (owner_zero_req),
      .owner_zero_ready_o(owner_zero_ready),
      .owner_zero_rsp_o  (owner_zero_rsp),
      .alarm_o           (keystore_alarm)
  );

  // ENTROPY
  srg_entropy #(
      .CFG(CFG)
  ) u_entropy (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .entropy_valid_i      (entropy_valid_i),
      .entropy_ready_o      (entropy_ready_o),
      .entropy_data_i       (entropy_data_i),
      .entropy_health_fail_i(entropy_health_fail_i),
      .health_clear_i       (entropy_clear),
      .health_latch_o       (entropy_fail),
      .count_o              (entropy_count),
      .take_i               (entropy_take),
      .core_entropy_valid_o (core_entropy_valid),
      .core_entropy_word_o  (core_entropy_word),
      .keygen_valid_o       (keygen_entropy_valid),
      .keygen_ready_i       (keygen_entropy_ready),
      .keygen_word_o        (keygen_entropy_word)
  );

  // SCHEDULER
  srg_sched #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_i          (frame_phase),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .kg_req_valid_o   (kg_job_valid),
      .kg_req_o         (kg_job),
      .kg_free_i        (kg_sched_free),
      .kg_active_i      (kg_active),
      .sub_valid_i      (kg_sub_valid),
      .sub_ready_o      (kg_sub_ready),
      .sub_i            (kg_sub),
      .sub_end_valid_o  (kg_sub_end_valid),
      .sub_end_o        (kg_sub_end),
      .part_cfg_i       (part_cfg),
      .base_quantum_i   (base_quantum),
      .halt_i           (halt),
      .part_reset_i     (part_reset),
      .part_idle_o      (sched_idle),
      .entropy_fail_i   (entropy_fail),
      .entropy_count_i  (entropy_count),
      .entropy_take_o   (entropy_take),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_o       (dispatch),
      .dispatch_slot_o  (dispatch_slot),
      .core_idle_i      (core_idle),
      .core_done_valid_i(core_done_valid),
      .core_done_i      (core_done),
      .core_abort_o     (core_abort),
      .slot_free_i      (slot_free),
      .ho_ready_i       (ho_ready),
      .ho_free_o        (ho_free),
      .guard_busy_i     (guard_busy),
      .end_valid_o      (end_valid),
      .end_ready_i      (end_ready),
      .end_o            (job_end),
      .charge_total_o   (charge_total)
  );

  // KEY GENERATOR
  assign kg_active = ~kg_free | ~kg_fetch_idle;

  srg_keygen_fetch #(
      .CFG(CFG)
  ) u_keygen_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_phase_i(frame_phase),
      .job_valid_i  (kg_job_valid),
      .job_i        (kg_job),
      .free_o       (kg_sched_free),
      .free_i       (kg_free),
      .req_valid_o  (kg_req_valid),
      .req_o        (kg_request),
      .stage_req_o  (kg_stage_req),
      .stage_rsp_i  (kg_stage_rsp),
      .stage_release_o(kg_stage_release),
      .part_reset_i (part_reset),
      .part_idle_o  (kg_fetch_idle)
  );

  srg_keygen #(
      .CFG(CFG)
  ) u_keygen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (kg_req_valid),
      .req_i          (kg_request),
      .free_o         (kg_free),
      .sub_valid_o    (kg_sub_valid),
      .sub_ready_i    (kg_sub_ready),
      .sub_o          (kg_sub),
      .sub_end_valid_i(kg_sub_end_valid),
      .sub_end_i      (kg_sub_end),
      .key_req_o      (shared_key_req),
      .key_gnt_i      (shared_key_gnt),
      .key_rsp_i      (shared_key_rsp),
      .install_o      (keygen_install),
      .install_ready_i(keygen_install_ready),
      .record_quiet_i (kg_quiet),
      .entropy_valid_i(keygen_entropy_valid),
      .entropy_ready_o(keygen_entropy_ready),
      .entropy_word_i (keygen_entropy_word),
      .entropy_fail_i (entropy_fail),
      .part_reset_i   (part_reset),
      .part_idle_o    (keygen_idle),
      .alarm_o        (keygen_alarm)
  );

  // CORES AND GUARD
  srg_cores #(
      .CFG(CFG)
  ) u_cores (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .frame_i             (frame_phase),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_i          (dispatch),
      .dispatch_slot_i     (dispatch_slot),
      .idle_o              (core_idle),
      .abort_i             (core_abort),
      .slot_free_o         (slot_free),
      .done_valid_o        (core_done_valid),
      .done_o              (core_done),
      .entropy_valid_i     (core_entropy_valid),
      .entropy_word_i      (core_entropy_word),
      .stage_req_o         (stage_req),
      .stage_rsp_i         (stage_rsp),
      .key_req_o           (core_key_req),
      .key_rsp_i           (core_key_rsp),
      .ho_free_i           (ho_free),
      .ho_ready_o          (ho_ready),
      .end_valid_i         (end_valid),
      .end_ready_o         (end_ready),
      .end_i               (job_end),
      .part_reset_i        (part_reset),
      .guard_busy_o        (guard_busy),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .slot_read_i         (slot_read),
      .slot_read_core_i    (slot_read_core),
      .slot_read_slot_i    (slot_read_slot),
      .slot_read_data_o    (slot_read_data),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_core_i (slot_release_core),
      .slot_release_slot_i (slot_release_slot),
      .alarm_o             (guard_alarm)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
                   !rst_ni |-> !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o
                               && !s_axil_bvalid_o && !s_axil_rvalid_o && !apb_pready_o
                               && !entropy_ready_o)
  else $error("a port offers a transfer in reset");

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_awvalid_o && !m_axi_awready_i
                   |=> m_axi_awvalid_o && $stable({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o,
                                                   m_axi_awsize_o, m_axi_awburst_o, m_axi_awprot_o}))
  else $error("write address changed before it was taken");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_wvalid_o && !m_axi_wready_i
                   |=> m_axi_wvalid_o && $stable({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  else $error("write data changed before it was taken");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_arvalid_o && !m_axi_arready_i
                   |=> m_axi_arvalid_o && $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o,
                                                   m_axi_arsize_o, m_axi_arburst_o, m_axi_arprot_o}))
  else $error("read address changed before it was taken");

  a_page_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))
  else $error("page write response withdrawn");

  a_page_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_rvalid_o && !s_axil_rready_i
                   |=> s_axil_rvalid_o && $stable({s_axil_rdata_o, s_axil_rresp_o}))
  else $error("page read data withdrawn");
  // verilog_format: on

  // KEY RECORDS AT DISPATCH
  logic dispatch_user;
  logic dispatch_import;

  assign dispatch_user = dispatch.job.opcode inside {OP_RSA_CRT_SIGN, OP_ECDSA_SIGN, OP_ECDH,
                                                      OP_X25519};
  assign dispatch_import = dispatch.job.opcode inside {OP_RSA_IMPORT, OP_ECC_IMPORT};

  // A user counted before a writer claimed the record still runs on the old key, so only the
  // count is checked here. The writer's first write waits for the count to reach zero.
  a_user_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dispatch_valid != '0 && dispatch_user |-> !key_quiet[dispatch.job.key_slot])
  else $error("job dispatched on key record %0d without being counted", dispatch.job.key_slot);

  a_import_record_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dispatch_valid != '0 && dispatch_import |->
                     key_writing[dispatch.job.key_slot] && key_quiet[dispatch.job.key_slot])
  else $error("import dispatched on key record %0d that is in use", dispatch.job.key_slot);
`endif

endmodule
