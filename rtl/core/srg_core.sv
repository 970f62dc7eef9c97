// Exponentiation core: one job at a time on its own RAMs, multiplier, ALU and sequencer.
module srg_core
  import srg_pkg::*;
  import srg_core_pkg::*;
#(
    parameter srg_pkg::srg_cfg_t CFG = srg_pkg::SRG_DEFAULT_CFG,
    parameter int unsigned CORE_ID = 0,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type core_done_t = srg_pkg::core_done_t,
    parameter type stage_req_t = srg_pkg::stage_req_t,
    parameter type stage_rsp_t = srg_pkg::stage_rsp_t,
    parameter type key_req_t = srg_pkg::key_req_t,
    parameter type key_rsp_t = srg_pkg::key_rsp_t,
    parameter type out_addr_t = logic [srg_pkg::out_addr_w(CFG)-1:0],
    parameter type ho_addr_t = logic [srg_pkg::ho_addr_w(CFG)-1:0]
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  srg_pkg::frame_phase_t frame_i,
    // DISPATCH
    input  logic                  dispatch_valid_i,
    input  dispatch_t             dispatch_i,
    output logic                  idle_o,
    input  logic                  entropy_valid_i,
    input  srg_pkg::host_word_t   entropy_word_i,
    input  logic                  abort_i,
    // STAGING
    output stage_req_t            stage_req_o,
    input  stage_rsp_t            stage_rsp_i,
    // KEY STORE
    output key_req_t              key_req_o,
    input  key_rsp_t              key_rsp_i,
    // OUTPUT SLOT
    output logic                  out_wr_o,
    output out_addr_t             out_addr_o,
    output srg_pkg::host_word_t   out_data_o,
    // CRT HAND-OVER
    output logic                  ho_wr_o,
    output logic                  ho_rd_o,
    output ho_addr_t              ho_addr_o,
    output srg_pkg::host_word_t   ho_wdata_o,
    input  srg_pkg::host_word_t   ho_rdata_i,
    // COMPLETION
    output logic                  done_valid_o,
    output core_done_t            done_o
);

  localparam int unsigned SCRUB_WORDS = OPND_REGS * max_words(CFG);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_DRAIN,
    JOB_SCRUB,
    JOB_REPORT
  } job_state_e;

  // JOB CONTROL
  job_state_e         state_q;
  part_id_t           job_part_q;
  logic         [3:0] job_id_q;
  crt_half_e          job_half_q;
  slot_id_t           job_key_slot_q;
  stage_addr_t        job_stage_base_q;
  logic               abort_q;
  cost_t              used_q;
  status_e            status_q;
  result_code_e       result_q;
  ram_addr_t          scrub_addr_q;
  logic               scrub_first;
  logic               scrub_last;
  logic               units_idle;
  logic               seq_busy;
  logic               seq_done;
  status_e            seq_status;
  result_code_e       seq_result;
  logic               mmul_ready;
  logic               alu_ready;
  logic               xfer_ready;

  assign idle_o = state_q == JOB_IDLE;
  assign units_idle = mmul_ready && alu_ready && xfer_ready;
  assign scrub_first = (state_q == JOB_SCRUB) && (scrub_addr_q == '0);
  assign scrub_last = (state_q == JOB_SCRUB) && (scrub_addr_q == ram_addr_t'(SCRUB_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= JOB_IDLE;
      job_part_q       <= '0;
      job_id_q         <= '0;
      job_half_q       <= HALF_NONE;
      job_key_slot_q   <= '0;
      job_stage_base_q <= '0;
      abort_q          <= 1'b0;
      used_q           <= '0;
      status_q         <= ST_OK;
      result_q         <= RESULT_NONE;
      scrub_addr_q     <= '0;
    end else begin
      if (state_q != JOB_IDLE) begin
        used_q <= used_q + cost_t'(1);
      end
      if (abort_i && state_q != JOB_IDLE) begin
        abort_q <= 1'b1;
      end

      unique case (state_q)
        JOB_IDLE: begin
          if (dispatch_valid_i) begin
            state_q          <= JOB_RUN;
            job_part_q       <= dispatch_i.job.part;
            job_id_q         <= dispatch_i.job.job_id;
            job_half_q       <= dispatch_i.half;
            job_key_slot_q   <= dispatch_i.job.key_slot;
            job_stage_base_q <= dispatch_i.job.stage_base;
            abort_q          <= abort_i;
            used_q           <= cost_t'(2);
          end
        end

        JOB_RUN: begin
          if (seq_done) begin
            status_q <= seq_status;
            result_q <= seq_result;
            state_q  <= units_idle ? JOB_SCRUB : JOB_DRAIN;
          end
        end

        JOB_DRAIN: begin
          if (units_idle) begin
            state_q <= JOB_SCRUB;
          end
        end

        JOB_SCRUB: begin
          scrub_addr_q <= scrub_addr_q + ram_addr_t'(1);
          if (scrub_last) begin
            scrub_addr_q <= '0;
            state_q      <= JOB_REPORT;
          end
        end

        // The abort is cleared here rather than at the next dispatch, because the sequencer
        // samples it in the dispatch cycle.
        JOB_REPORT: begin
          state_q <= JOB_IDLE;
          abort_q <= 1'b0;
        end

        default: state_q <= JOB_IDLE;
      endcase
    end
  end

  // used counts the dispatch cycle as 1, so it equals the cycle count up to done_valid_o
  always_comb begin
    done_o         = '0;
    done_o.part    = job_part_q;
    done_o.job_id  = job_id_q;
    done_o.half    = job_half_q;
    done_o.status  = status_q;
    done_o.result  = result_q;
    done_o.used    = used_q;
    done_o.aborted = abort_q;
  end

  assign done_valid_o = state_q == JOB_REPORT;

  // ENTROPY BUFFER
  // Words arrive from the dispatch cycle on and stay until the scrub.
  host_word_t [ENTROPY_WORDS-1:0] entropy_q;
  logic       [      ENTROPY_W:0] entropy_fill_q;
  logic       [      ENTROPY_W:0] entropy_slot;
  logic                           entropy_take;
  logic                           entropy_rd;
  logic       [    ENTROPY_W-1:0] entropy_index;
  host_word_t                     entropy_word_q;
  logic                           dispatch;

  assign dispatch = dispatch_valid_i && idle_o;
  assign entropy_slot = dispatch ? '0 : entropy_fill_q;
  assign entropy_take = entropy_valid_i && (int'(entropy_slot) < ENTROPY_WORDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entropy_fill_q <= '0;
    end else if (entropy_take) begin
      entropy_fill_q <= entropy_slot + 1'b1;
    end else if (dispatch) begin
      entropy_fill_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_first) begin
      entropy_q      <= '0;
      entropy_word_q <= '0;
    end else begin
      if (entropy_take) begin
        entropy_q[entropy_slot[ENTROPY_W-1:0]] <= entropy_word_i;
      end
      if (entropy_rd) begin
        entropy_word_q <= entropy_q[entropy_index];
      end
    end
  end

  // SEQUENCER
  logic         seq_mmul_valid;
  mmul_req_t    seq_mmul_req;
  logic         seq_alu_valid;
  alu_req_t     seq_alu_req;
  logic         seq_xfer_valid;
  xfer_req_t    seq_xfer_req;
  mmul_rsp_t    mmul_rsp;
  mmul_rsp_t    seq_mmul_rsp;
  alu_rsp_t     alu_rsp;
  xfer_rsp_t    xfer_rsp;
  ram_rd_t      exp_rd;
  bank_e        exp_bank;
  digit_t       exp_rdata;

  // SEQUENCERS
  // The opcode picks the sequencer at dispatch. Only one runs, so their requests are muxed
  // by the flag, not arbitrated.
  logic         ecc_start;
  logic         ecc_q;
  logic         ecc_active;
  logic         exp_busy;
  logic         exp_done;
  status_e      exp_status;
  result_code_e exp_result;
  logic         exp_mmul_valid;
  mmul_req_t    exp_mmul_req;
  logic         exp_alu_valid;
  alu_req_t     exp_alu_req;
  logic         exp_xfer_valid;
  xfer_req_t    exp_xfer_req;
  ram_rd_t      exp_seq_rd;
  bank_e        exp_seq_bank;
  logic         ecc_busy;
  logic         ecc_done;
  status_e      ecc_status;
  result_code_e ecc_result;
  logic         ecc_mmul_valid;
  mmul_req_t    ecc_mmul_req;
  logic         ecc_alu_valid;
  alu_req_t     ecc_alu_req;
  logic         ecc_alu_to_mod;
  logic         ecc_xfer_valid;
  xfer_req_t    ecc_xfer_req;
  ram_rd_t      ecc_rd;
  bank_e        ecc_bank;
  logic         alu_to_mod;
  logic         alu_to_mod_q;

  // each sequencer sees only the responses to its own requests
  mmul_rsp_t    exp_mmul_rsp;
  mmul_rsp_t    ecc_mmul_rsp;
  alu_rsp_t     exp_alu_rsp;
  alu_rsp_t     ecc_alu_rsp;
  xfer_rsp_t    exp_xfer_rsp;
  xfer_rsp_t    ecc_xfer_rsp;

  always_comb begin
    exp_mmul_rsp = seq_mmul_rsp;
    ecc_mmul_rsp = seq_mmul_rsp;
    exp_alu_rsp = alu_rsp;
    ecc_alu_rsp = alu_rsp;
    exp_xfer_rsp = xfer_rsp;
    ecc_xfer_rsp = xfer_rsp;
    exp_mmul_rsp.done = seq_mmul_rsp.done && !ecc_q;
    ecc_mmul_rsp.done = seq_mmul_rsp.done && ecc_q;
    exp_alu_rsp.done = alu_rsp.done && !ecc_q;
    ecc_alu_rsp.done = alu_rsp.done && ecc_q;
    exp_xfer_rsp.done = xfer_rsp.done && !ecc_q;
    ecc_xfer_rsp.done = xfer_rsp.done && ecc_q;
  end

  function automatic logic ecc_opcode(opcode_e opcode);
    return opcode inside {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT,
                          OP_KG_ECC_PUBLIC};
  endfunction

  assign ecc_start  = dispatch && ecc_opcode(dispatch_i.job.opcode);
  assign ecc_active = dispatch ? ecc_start : ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= 1'b0;
    end else if (dispatch) begin
      ecc_q <= ecc_start;
    end
  end

  srg_expseq #(
      .CFG       (CFG),
      .dispatch_t(dispatch_t)
  ) u_expseq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (dispatch && !ecc_start),
      .dispatch_i  (dispatch_i),
      .abort_i     (abort_q || abort_i),
      .busy_o      (exp_busy),
      .done_o      (exp_done),
      .status_o    (exp_status),
      .result_o    (exp_result),
      .mmul_valid_o(exp_mmul_valid),
      .mmul_ready_i(mmul_ready),
      .mmul_req_o  (exp_mmul_req),
      .mmul_rsp_i  (exp_mmul_rsp),
      .alu_valid_o (exp_alu_valid),
      .alu_ready_i (alu_ready),
      .alu_req_o   (exp_alu_req),
      .alu_rsp_i   (exp_alu_rsp),
      .xfer_valid_o(exp_xfer_valid),
      .xfer_ready_i(xfer_ready),
      .xfer_req_o  (exp_xfer_req),
      .xfer_rsp_i  (exp_xfer_rsp),
      .exp_rd_o    (exp_seq_rd),
      .exp_bank_o  (exp_seq_bank),
      .exp_rdata_i (exp_rdata)
  );

  srg_eccseq #(
      .CFG       (CFG),
      .dispatch_t(dispatch_t)
  ) u_eccseq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ecc_start),
      .dispatch_i  (dispatch_i),
      .abort_i     (abort_q || abort_i),
      .busy_o      (ecc_busy),
      .done_o      (ecc_done),
      .status_o    (ecc_status),
      .result_o    (ecc_result),
      .mmul_valid_o(ecc_mmul_valid),
      .mmul_ready_i(mmul_ready),
      .mmul_req_o  (ecc_mmul_req),
      .mmul_rsp_i  (ecc_mmul_rsp),
      .alu_valid_o (ecc_alu_valid),
      .alu_ready_i (alu_ready),
      .alu_req_o   (ecc_alu_req),
      .alu_to_mod_o(ecc_alu_to_mod),
      .alu_rsp_i   (ecc_alu_rsp),
      .xfer_valid_o(ecc_xfer_valid),
      .xfer_ready_i(xfer_ready),
      .xfer_req_o  (ecc_xfer_req),
      .xfer_rsp_i  (ecc_xfer_rsp),
      .exp_rd_o    (ecc_rd),
      .exp_bank_o  (ecc_bank),
      .exp_rdata_i (exp_rdata)
  );

  assign seq_busy       = exp_busy || ecc_busy;
  assign seq_done       = exp_done || ecc_done;
  assign seq_status     = ecc_done ? ecc_status : exp_status;
  assign seq_result     = ecc_done ? ecc_result : exp_result;
  assign seq_mmul_valid = ecc_active ? ecc_mmul_valid : exp_mmul_valid;
  assign seq_mmul_req   = ecc_active ? ecc_mmul_req : exp_mmul_req;
  assign seq_alu_valid  = ecc_active ? ecc_alu_valid : exp_alu_valid;
  assign seq_alu_req    = ecc_active ? ecc_alu_req : exp_alu_req;
  assign alu_to_mod     = ecc_active && ecc_alu_to_mod;
  assign seq_xfer_valid = ecc_active ? ecc_xfer_valid : exp_xfer_valid;
  assign seq_xfer_req   = ecc_active ? ecc_xfer_req : exp_xfer_req;
  assign exp_rd         = ecc_active ? ecc_rd : exp_seq_rd;
  assign exp_bank       = ecc_active ? ecc_bank : exp_seq_bank;

  // MULTIPLIER
  // The scrub takes the request port for one MMUL_CLEAR while the sequencer is idle, and the
  // sequencer does not see the response to it.
  logic      mmul_valid;
  mmul_req_t mmul_req;
  mmul_req_t mmul_req_q;
  mmul_req_t mmul_active;
  ram_rd_t   mmul_mod_rd;
  ram_rd_t   mmul_b_rd;
  ram_rd_t   mmul_a_rd;
  ram_wr_t   mmul_fb_wr;
  ram_rd_t   mmul_fb_rd;
  ram_wr_t   mmul_res_c_wr;
  ram_wr_t   mmul_res_d_wr;
  digit_t    mmul_mod_rdata;
  digit_t    mmul_b_rdata;
  digit_t    mmul_a_rdata;
  digit_t    mmul_fb_rdata;

  always_comb begin
    mmul_valid = seq_mmul_valid;
    mmul_req   = seq_mmul_req;
    if (scrub_first) begin
      mmul_valid = 1'b1;
      mmul_req = '0;
      mmul_req.op = MMUL_CLEAR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mmul_req_q <= '0;
    end else if (mmul_valid && mmul_ready) begin
      mmul_req_q <= mmul_req;
    end
  end

  assign mmul_active = (mmul_valid && mmul_ready) ? mmul_req : mmul_req_q;

  always_comb begin
    seq_mmul_rsp = mmul_rsp;
    if (state_q inside {JOB_SCRUB, JOB_REPORT}) begin
      seq_mmul_rsp.done = 1'b0;
    end
  end

  srg_mmul #(
      .CFG       (CFG),
      .mmul_req_t(mmul_req_t),
      .mmul_rsp_t(mmul_rsp_t)
  ) u_mmul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(mmul_valid),
      .req_ready_o(mmul_ready),
      .req_i      (mmul_req),
      .rsp_o      (mmul_rsp),
      .mod_rd_o   (mmul_mod_rd),
      .mod_rdata_i(mmul_mod_rdata),
      .b_rd_o     (mmul_b_rd),
      .b_rdata_i  (mmul_b_rdata),
      .a_rd_o     (mmul_a_rd),
      .a_rdata_i  (mmul_a_rdata),
      .fb_wr_o    (mmul_fb_wr),
      .fb_rd_o    (mmul_fb_rd),
      .fb_rdata_i (mmul_fb_rdata),
      .res_c_wr_o (mmul_res_c_wr),
      .res_d_wr_o (mmul_res_d_wr)
  );

  // ALU
  alu_req_t alu_req_q;
  ram_rd_t  alu_x_rd;
  ram_rd_t  alu_y_rd;
  ram_rd_t  alu_mod_rd;
  ram_wr_t  alu_dst_wr;
  digit_t   alu_x_rdata;
  digit_t   alu_y_rdata;
  digit_t   alu_mod_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_req_q    <= '0;
      alu_to_mod_q <= 1'b0;
    end else if (scrub_first) begin
      alu_req_q    <= '0;
      alu_to_mod_q <= 1'b0;
    end else if (seq_alu_valid && alu_ready) begin
      alu_req_q    <= seq_alu_req;
      alu_to_mod_q <= alu_to_mod;
    end
  end

  srg_bnalu #(
      .CFG      (CFG),
      .alu_req_t(alu_req_t),
      .alu_rsp_t(alu_rsp_t)
  ) u_bnalu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (scrub_first),
      .req_valid_i(seq_alu_valid),
      .req_ready_o(alu_ready),
      .req_i      (seq_alu_req),
      .rsp_o      (alu_rsp),
      .x_rd_o     (alu_x_rd),
      .x_rdata_i  (alu_x_rdata),
      .y_rd_o     (alu_y_rd),
      .y_rdata_i  (alu_y_rdata),
      .mod_rd_o   (alu_mod_rd),
      .mod_rdata_i(alu_mod_rdata),
      .dst_wr_o   (alu_dst_wr)
  );

  // TRANSFERS
  xfer_req_t xfer_active;
  ram_rd_t   xfer_rd;
  ram_wr_t   xfer_wr;
  digit_t    xfer_rdata;

  srg_core_xfer #(
      .CFG        (CFG),
      .CORE_ID    (CORE_ID),
      .stage_req_t(stage_req_t),
      .stage_rsp_t(stage_rsp_t),
      .key_req_t  (key_req_t),
      .key_rsp_t  (key_rsp_t),
      .out_addr_t (out_addr_t),
      .ho_addr_t  (ho_addr_t)
  ) u_xfer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (scrub_first),
      .frame_i        (frame_i),
      .part_i         (job_part_q),
      .key_slot_i     (job_key_slot_q),
      .stage_base_i   (job_stage_base_q),
      .req_valid_i    (seq_xfer_valid),
      .req_ready_o    (xfer_ready),
      .req_i          (seq_xfer_req),
      .rsp_o          (xfer_rsp),
      .active_o       (xfer_active),
      .ram_rd_o       (xfer_rd),
      .ram_rdata_i    (xfer_rdata),
      .ram_wr_o       (xfer_wr),
      .entropy_rd_o   (entropy_rd),
      .entropy_index_o(entropy_index),
      .entropy_word_i (entropy_word_q),
      .stage_req_o    (stage_req_o),
      .stage_rsp_i    (stage_rsp_i),
      .key_req_o      (key_req_o),
      .key_rsp_i      (key_rsp_i),
      .out_wr_o       (out_wr_o),
      .out_addr_o     (out_addr_o),
      .out_data_o     (out_data_o),
      .ho_wr_o        (ho_wr_o),
      .ho_rd_o        (ho_rd_o),
      .ho_addr_o      (ho_addr_o),
      .ho_wdata_o     (ho_wdata_o),
      .ho_rdata_i     (ho_rdata_i)
  );

  // RAMS
  srg_core_rams #(
      .CFG(CFG)
  ) u_rams (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mmul_req_i      (mmul_active),
      .alu_req_i       (alu_req_q),
      .xfer_req_i      (xfer_active),
      .mmul_mod_rd_i   (mmul_mod_rd),
      .mmul_mod_rdata_o(mmul_mod_rdata),
      .mmul_b_rd_i     (mmul_b_rd),
      .mmul_b_rdata_o  (mmul_b_rdata),
      .mmul_a_rd_i     (mmul_a_rd),
      .mmul_a_rdata_o  (mmul_a_rdata),
      .mmul_fb_wr_i    (mmul_fb_wr),
      .mmul_fb_rd_i    (mmul_fb_rd),
      .mmul_fb_rdata_o (mmul_fb_rdata),
      .mmul_res_c_wr_i (mmul_res_c_wr),
      .mmul_res_d_wr_i (mmul_res_d_wr),
      .alu_x_rd_i      (alu_x_rd),
      .alu_x_rdata_o   (alu_x_rdata),
      .alu_y_rd_i      (alu_y_rd),
      .alu_y_rdata_o   (alu_y_rdata),
      .alu_mod_rd_i    (alu_mod_rd),
      .alu_mod_rdata_o (alu_mod_rdata),
      .alu_dst_wr_i    (alu_dst_wr),
      .alu_to_mod_i    (alu_to_mod_q),
      .xfer_rd_i       (xfer_rd),
      .xfer_rdata_o    (xfer_rdata),
      .xfer_wr_i       (xfer_wr),
      .exp_rd_i        (exp_rd),
      .exp_bank_i      (exp_bank),
      .exp_rdata_o     (exp_rdata),
      .scrub_i         (state_q == JOB_SCRUB),
      .scrub_addr_i    (scrub_addr_q)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid_i |-> idle_o && frame_i == FRAME_DISPATCH_PHASE);

  // the sequencer ends only after its last request, which keeps the scrub start exact
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_done |-> units_idle);

  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_done |-> state_q == JOB_RUN);

  // the scrub owns the RAMs and the units are quiet
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == JOB_SCRUB |-> !seq_busy && !seq_mmul_valid && !seq_alu_valid && !seq_xfer_valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_first |-> mmul_ready && alu_ready && xfer_ready);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == JOB_REPORT |-> mmul_ready && alu_ready && xfer_ready);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !stage_req_o.valid && !key_req_o.valid && !out_wr_o && !ho_wr_o && !ho_rd_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |=> idle_o);

  // exponent reads only between requests
  assert property (@(posedge clk_i) disable iff (!rst_ni) exp_rd.en |-> units_idle);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(exp_busy && ecc_busy));
`endif

endmodule
