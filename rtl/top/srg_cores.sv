// The cores and the guard that holds their output slots and hand-over entries.
module srg_cores
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type core_done_t = srg_pkg::core_done_t,
    parameter type stage_req_t = srg_pkg::stage_req_t,
    parameter type stage_rsp_t = srg_pkg::stage_rsp_t,
    parameter type key_req_t = srg_pkg::key_req_t,
    parameter type key_rsp_t = srg_pkg::key_rsp_t,
    parameter type ho_free_t = srg_pkg::ho_free_t,
    parameter type job_end_t = srg_pkg::job_end_t,
    parameter type result_t = srg_pkg::result_t,
    parameter type out_req_t = srg_pkg::out_req_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t frame_i,

    // DISPATCH
    input  logic       [CFG.num_cores-1:0]      dispatch_valid_i,
    input  dispatch_t                           dispatch_i,
    input  logic                                dispatch_slot_i,
    output logic       [CFG.num_cores-1:0]      idle_o,
    input  logic       [CFG.num_cores-1:0]      abort_i,
    output logic       [CFG.num_cores-1:0][1:0] slot_free_o,
    output logic       [CFG.num_cores-1:0]      done_valid_o,
    output core_done_t [CFG.num_cores-1:0]      done_o,

    // ENTROPY
    input logic       [CFG.num_cores-1:0] entropy_valid_i,
    input host_word_t [CFG.num_cores-1:0] entropy_word_i,

    // STAGING AND KEY STORE
    output stage_req_t [CFG.num_cores-1:0] stage_req_o,
    input  stage_rsp_t [CFG.num_cores-1:0] stage_rsp_i,
    output key_req_t   [CFG.num_cores-1:0] key_req_o,
    input  key_rsp_t   [CFG.num_cores-1:0] key_rsp_i,

    // HAND-OVER ENTRIES
    input  ho_free_t                     ho_free_i,
    output logic     [CFG.num_cores-1:0] ho_ready_o,

    // JOB ENDS
    input  logic                              end_valid_i,
    output logic                              end_ready_o,
    input  job_end_t                          end_i,
    input  logic     [CFG.num_partitions-1:0] part_reset_i,
    output logic     [CFG.num_partitions-1:0] guard_busy_o,

    // RESULTS
    output logic       result_valid_o,
    input  logic       result_ready_i,
    output result_t    result_o,
    input  out_req_t   slot_read_i,
    input  core_id_t   slot_read_core_i,
    input  logic       slot_read_slot_i,
    output host_word_t slot_read_data_o,
    input  logic       slot_release_valid_i,
    input  core_id_t   slot_release_core_i,
    input  logic       slot_release_slot_i,

    output alarm_vec_t alarm_o
);

  localparam int unsigned NumCores = CFG.num_cores;

  typedef logic [out_addr_w(CFG)-1:0] out_addr_t;
  typedef logic [ho_addr_w(CFG)-1:0] ho_addr_t;

  // OUTPUT SLOTS AND HAND-OVER PORTS
  logic       [NumCores-1:0] out_wr;
  out_addr_t  [NumCores-1:0] out_addr;
  host_word_t [NumCores-1:0] out_data;
  logic       [NumCores-1:0] ho_wr;
  logic       [NumCores-1:0] ho_rd;
  ho_addr_t   [NumCores-1:0] ho_addr;
  host_word_t [NumCores-1:0] ho_wdata;
  host_word_t [NumCores-1:0] ho_rdata;

  // GUARD
  srg_guard #(
      .CFG       (CFG),
      .dispatch_t(dispatch_t),
      .ho_free_t (ho_free_t),
      .job_end_t (job_end_t),
      .result_t  (result_t),
      .out_req_t (out_req_t),
      .out_addr_t(out_addr_t),
      .ho_addr_t (ho_addr_t)
  ) u_guard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dispatch_valid_i    (dispatch_valid_i),
      .dispatch_i          (dispatch_i),
      .dispatch_slot_i     (dispatch_slot_i),
      .slot_free_o         (slot_free_o),
      .out_wr_i            (out_wr),
      .out_addr_i          (out_addr),
      .out_data_i          (out_data),
      .ho_wr_i             (ho_wr),
      .ho_rd_i             (ho_rd),
      .ho_addr_i           (ho_addr),
      .ho_wdata_i          (ho_wdata),
      .ho_rdata_o          (ho_rdata),
      .ho_free_i           (ho_free_i),
      .ho_ready_o          (ho_ready_o),
      .end_valid_i         (end_valid_i),
      .end_ready_o         (end_ready_o),
      .end_i               (end_i),
      .part_reset_i        (part_reset_i),
      .guard_busy_o        (guard_busy_o),
      .result_valid_o      (result_valid_o),
      .result_ready_i      (result_ready_i),
      .result_o            (result_o),
      .slot_read_i         (slot_read_i),
      .slot_read_core_i    (slot_read_core_i),
      .slot_read_slot_i    (slot_read_slot_i),
      .slot_read_data_o    (slot_read_data_o),
      .slot_release_valid_i(slot_release_valid_i),
      .slot_release_core_i (slot_release_core_i),
      .slot_release_slot_i (slot_release_slot_i),
      .alarm_o             (alarm_o)
  );

  // CORES
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    srg_core #(
        .CFG        (CFG),
        .CORE_ID    (core),
        .dispatch_t (dispatch_t),
        .core_done_t(core_done_t),
        .stage_req_t(stage_req_t),
        .stage_rsp_t(stage_rsp_t),
        .key_req_t  (key_req_t),
        .key_rsp_t  (key_rsp_t),
        .out_addr_t (out_addr_t),
        .ho_addr_t  (ho_addr_t)
    ) u_core (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .frame_i         (frame_i),
        .dispatch_valid_i(dispatch_valid_i[core]),
        .dispatch_i      (dispatch_i),
        .idle_o          (idle_o[core]),
        .entropy_valid_i (entropy_valid_i[core]),
        .entropy_word_i  (entropy_word_i[core]),
        .abort_i         (abort_i[core]),
        .stage_req_o     (stage_req_o[core]),
        .stage_rsp_i     (stage_rsp_i[core]),
        .key_req_o       (key_req_o[core]),
        .key_rsp_i       (key_rsp_i[core]),
        .out_wr_o        (out_wr[core]),
        .out_addr_o      (out_addr[core]),
        .out_data_o      (out_data[core]),
        .ho_wr_o         (ho_wr[core]),
        .ho_rd_o         (ho_rd[core]),
        .ho_addr_o       (ho_addr[core]),
        .ho_wdata_o      (ho_wdata[core]),
        .ho_rdata_i      (ho_rdata[core]),
        .done_valid_o    (done_valid_o[core]),
        .done_o          (done_o[core])
    );
  end

endmodule
