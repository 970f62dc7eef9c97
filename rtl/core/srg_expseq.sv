// Microprogrammed RSA exponentiation sequencer of one core.
module srg_expseq
  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_expseq_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type dispatch_t = srg_pkg::dispatch_t,
    parameter type mmul_req_t = srg_core_pkg::mmul_req_t,
    parameter type mmul_rsp_t = srg_core_pkg::mmul_rsp_t,
    parameter type alu_req_t = srg_core_pkg::alu_req_t,
    parameter type alu_rsp_t = srg_core_pkg::alu_rsp_t,
    parameter type xfer_req_t = srg_core_pkg::xfer_req_t,
    parameter type xfer_rsp_t = srg_core_pkg::xfer_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // JOB
    input  logic         start_i,     // one cycle, on the dispatch phase of the frame
    // The core keeps the bookkeeping fields and the hand-over entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dispatch_t    dispatch_i,  // valid with start_i
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         abort_i,     // taken at the next boundary the program does not hold
    output logic         busy_o,
    output logic         done_o,      // one cycle
    output status_e      status_o,    // valid with done_o
    output result_code_e result_o,    // valid with done_o

    // MULTIPLIER
    output logic      mmul_valid_o,
    input  logic      mmul_ready_i,
    output mmul_req_t mmul_req_o,
    input  mmul_rsp_t mmul_rsp_i,

    // ALU
    output logic     alu_valid_o,
    input  logic     alu_ready_i,
    output alu_req_t alu_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_rsp_t alu_rsp_i,    // no program reads the borrow
    /* verilator lint_on UNUSEDSIGNAL */

    // TRANSFERS
    output logic      xfer_valid_o,
    input  logic      xfer_ready_i,
    output xfer_req_t xfer_req_o,
    input  xfer_rsp_t xfer_rsp_i,

    // EXPONENT READ
    // Issued only while no product, ALU operation or transfer is in flight.
    output ram_rd_t exp_rd_o,
    output bank_e   exp_bank_o,  // BANK_A or BANK_B
    input  digit_t  exp_rdata_i  // cycle after exp_rd_o
);

  localparam int unsigned M = max_words(CFG);
  localparam int unsigned K_W = 3;

  typedef logic [K_W-1:0] width_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,    // instruction in pc_q starts
    ST_ISSUE,  // request offered
    ST_WAIT,   // request accepted, waiting for done
    ST_DIGIT,
    ST_SCAN,
    ST_CHECK
  } state_e;

  // JOB CONSTANTS
  sizes_t                      sizes_q;
  logic                        public_q;
  crt_half_e                   half_q;
  size_bits_t                  exp_bits_q;
  width_t                      k_q;

  // SEQUENCER STATE
  state_e                      state_q;
  pc_t                         pc_q;
  pc_t          [         1:0] return_q;  // two-deep call stack
  pc_t                         entry;
  uinst_t                      inst;
  logic         [RES_REGS-1:0] in_d_q;  // result register lives in bank D
  logic                        acc_q;  // ACC is R1, TMP is R0
  count_t                      count_q;
  slot_idx_t                   table_q;
  slot_idx_t                   table_max_q;
  logic                        table_odd_q;
  pos_t                        pos_q;
  width_t                      width_q;
  slot_idx_t                   digit_slot_q;
  logic                        digit_zero_q;
  logic         [         2:0] shift_q;
  ram_addr_t                   exp_addr_q;
  bank_e                       exp_bank_q;
  ram_addr_t                   read_addr_q;
  logic         [         1:0] read_phase_q;  // DIGIT and CHECK reads
  logic                        pass_q;
  bank_e                       check_bank_q;
  digit_t                      low_q;
  logic                        witness_q;
  logic                        decided_q;
  logic                        less_q;
  logic                        equal_q;
  logic                        abort_q;
  logic                        abort_taken;
  logic                        done_q;
  status_e                     status_q;
  result_code_e                result_q;


  // EXPONENT SCAN
  logic                        scan_start;
  words_t                      scan_index;
  logic                        scan_last;
  pos_t                        scan_zeros;
  pos_t                        scan_length;

  assign scan_start = state_q == ST_RUN && !abort_taken && inst.kind == U_SCAN;

  srg_expseq_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (scan_start),
      .active_i     (state_q == ST_SCAN),
      .length_mode_i(uscan_e'(inst.op) == SC_LENGTH),
      .words_i      (sizes_q.work),
      .rdata_i      (exp_rdata_i),
      .index_o      (scan_index),
      .last_o       (scan_last),
      .zeros_o      (scan_zeros),
      .length_o     (scan_length)
  );

  // SCANNED LENGTH
  // r_top is the position of the top bit of 32 m, the exponent of R.
  pos_t   r_top;
  pos_t   top_bit;
  count_t fill_count;

  always_comb begin
    r_top = '0;
    for (int bit_index = 0; bit_index < M_W; bit_index++) begin
      if (sizes_q.m[bit_index]) begin
        r_top = pos_t'(bit_index + 5);
      end
    end
  end

  assign top_bit = scan_length - pos_t'(1);
  assign fill_count = (count_t'(sizes_q.work) << 5) - count_t'(scan_length) + count_t'(1);

  // DECODE
  words_t          op_words;
  resolved_t       sel_x;
  logic            dst_result;
  logic      [1:0] dst_index;
  bank_e           alu_dst_bank;
  logic            xfer_into;
  mmul_req_t       mmul_req;
  alu_req_t        alu_req;
  xfer_req_t       xfer_req;

  srg_expseq_rom u_rom (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .opcode_i(dispatch_i.job.opcode),
      .entry_o (entry),
      .pc_i    (pc_q),
      .word_o  (inst)
  );

  srg_expseq_decode #(
      .mmul_req_t(mmul_req_t),
      .alu_req_t (alu_req_t),
      .xfer_req_t(xfer_req_t)
  ) u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inst_i        (inst),
      .sizes_i       (sizes_q),
      .half_i        (half_q),
      .pass_i        (pass_q),
      .acc_i         (acc_q),
      .in_d_i        (in_d_q),
      .digit_slot_i  (digit_slot_q),
      .table_i       (table_q),
      .top_bit_i     (top_bit),
      .op_words_o    (op_words),
      .sel_x_o       (sel_x),
      .dst_result_o  (dst_result),
      .dst_index_o   (dst_index),
      .alu_dst_bank_o(alu_dst_bank),
      .xfer_into_o   (xfer_into),
      .mmul_req_o    (mmul_req),
      .alu_req_o     (alu_req),
      .xfer_req_o    (xfer_req)
  );

  // EXPONENT DIGITS
  ram_addr_t       register_addr;  // word 0 of the register named by x
  ram_addr_t       check_addr;
  logic            check_pass;
  width_t          digit_width;
  pos_t            digit_pos;
  ram_addr_t       digit_addr;
  logic      [5:0] window_digit;
  slot_idx_t       window_index;
  logic      [2:0] window_shift;

  always_comb begin
    digit_width = (inst.imm == '0) ? k_q : width_t'(inst.imm);
    if (pos_q < pos_t'(digit_width)) begin
      digit_width = width_t'(pos_q);
    end
  end

  assign digit_pos  = pos_q - pos_t'(digit_width);
  assign digit_addr = exp_addr_q + ram_addr_t'(digit_pos >> 5);

  srg_expseq_window u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .taken_i (state_q == ST_DIGIT && read_phase_q == 2'd2),
      .low_i   (low_q),
      .high_i  (exp_rdata_i),
      .offset_i(pos_q[4:0]),
      .width_i (width_q),
      .odd_i   (udigit_e'(inst.op) == DG_ODD),
      .digit_o (window_digit),
      .index_o (window_index),
      .shift_o (window_shift)
  );

  // The port is driven from registers only, so the core's RAM select sees it early.
  always_comb begin
    exp_rd_o   = '0;
    exp_bank_o = (state_q == ST_CHECK) ? check_bank_q : exp_bank_q;
    if ((state_q == ST_DIGIT || state_q == ST_CHECK) && read_phase_q != 2'd2) begin
      exp_rd_o.en   = 1'b1;
      exp_rd_o.addr = read_addr_q + ram_addr_t'(read_phase_q[0]);
    end else if (state_q == ST_SCAN && !scan_last) begin
      exp_rd_o.en   = 1'b1;
      exp_rd_o.addr = exp_addr_q + ram_addr_t'(scan_index);
    end
  end

  // KEY CHECKS
  assign register_addr = ram_addr_t'(sel_x.where.index) * ram_addr_t'(M) + sel_x.where.base;
  assign check_addr = register_addr + ram_addr_t'(op_words) - ram_addr_t'(1);

  always_comb begin
    if (ucheck_e'(inst.op) == CK_EXPONENT) begin
      check_pass = low_q[0] && (low_q != digit_t'(1)) && (exp_rdata_i == '0);
    end else begin
      check_pass = low_q[DIGIT_W-1] && (!op_words[0] || exp_rdata_i == '0);
    end
  end

  // CONDITIONS
  logic jump_taken;
  count_t count_next;
  slot_idx_t table_next;
  logic in_tail;

  assign count_next = count_q - count_t'(1);
  assign table_next = table_q + (table_odd_q ? slot_idx_t'(2) : slot_idx_t'(1));
  assign in_tail    = scan_zeros <= pos_t'(MR_TAIL_BITS);

  always_comb begin
    case (ujump_e'(inst.op))
      J_ALWAYS: jump_taken = 1'b1;
      J_LOOP: jump_taken = count_next != '0;
      J_TABLE: jump_taken = table_next <= table_max_q;
      J_TABLE_DONE: jump_taken = table_q > table_max_q;
      J_DIGIT_ZERO: jump_taken = digit_zero_q;
      J_POS_ZERO: jump_taken = pos_q == '0;
      J_POS_NZ: jump_taken = pos_q != '0;
      J_NOT_LESS: jump_taken = !less_q;
      J_NOT_EQUAL: jump_taken = !equal_q;
      J_NOT_PUBLIC: jump_taken = !public_q;
      J_FIRST_HALF: jump_taken = half_q == HALF_FIRST;
      J_NO_MUL: jump_taken = count_next != count_t'(shift_q);
      J_EXIT_EARLY: jump_taken = public_q && decided_q;
      J_LONG_EXP: jump_taken = exp_bits_q > sizes_q.size_bits;
      J_NOT_HALF: jump_taken = half_q == HALF_NONE;
      J_NEXT_PASS: jump_taken = !pass_q;
      default: jump_taken = 1'b0;
    endcase
  end

  function automatic status_e end_status(uend_e code);
    status_e status;
    case (code)
      E_OUT_OF_RANGE: status = ST_OUT_OF_RANGE;
      E_VERIFY_FAIL: status = ST_VERIFY_FAIL;
      E_UNSUPPORTED: status = ST_UNSUPPORTED;
      E_BAD_FIELD: status = ST_BAD_FIELD;
      E_BAD_SIZE: status = ST_BAD_SIZE;
      E_KEY_INVALID: status = ST_KEY_INVALID;
      default: status = ST_OK;
    endcase
    return status;
  endfunction

  // HANDSHAKES
  logic unit_done;
  logic unit_accept;

  always_comb begin
    case (inst.kind)
      U_MMUL:  unit_done = mmul_rsp_i.done;
      U_ALU:   unit_done = alu_rsp_i.done;
      default: unit_done = xfer_rsp_i.done;
    endcase
  end

  // A held instruction ends a key record update that the one before it started, so the abort
  // waits for it and a valid record never keeps half an update.
  assign abort_taken = abort_q && !inst.held;

  logic mmul_issue;
  logic alu_issue;
  logic xfer_issue;

  assign mmul_issue = state_q == ST_RUN && !abort_taken && inst.kind == U_MMUL;
  assign alu_issue  = state_q == ST_RUN && !abort_taken && inst.kind == U_ALU;
  assign xfer_issue = state_q == ST_RUN && !abort_taken && inst.kind == U_XFER;

  srg_seq_issue #(
      .mmul_req_t(mmul_req_t),
      .mmul_rsp_t(mmul_rsp_t),
      .alu_req_t (alu_req_t),
      .alu_rsp_t (alu_rsp_t),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mmul_issue_i(mmul_issue),
      .mmul_req_i  (mmul_req),
      .alu_issue_i (alu_issue),
      .alu_req_i   (alu_req),
      .xfer_issue_i(xfer_issue),
      .xfer_req_i  (xfer_req),
      .accept_o    (unit_accept),
      .mmul_valid_o(mmul_valid_o),
      .mmul_ready_i(mmul_ready_i),
      .mmul_req_o  (mmul_req_o),
      .mmul_rsp_i  (mmul_rsp_i),
      .alu_valid_o (alu_valid_o),
      .alu_ready_i (alu_ready_i),
      .alu_req_o   (alu_req_o),
      .alu_rsp_i   (alu_rsp_i),
      .xfer_valid_o(xfer_valid_o),
      .xfer_ready_i(xfer_ready_i),
      .xfer_req_o  (xfer_req_o),
      .xfer_rsp_i  (xfer_rsp_i),
      .exp_rd_i    (exp_rd_o),
      .exp_bank_i  (exp_bank_o)
  );

  // JOB SIZES
  sizes_t job_sizes;
  width_t job_width;

  srg_expseq_sizes #(
      .CFG(CFG)
  ) u_sizes (
      .size_bits_i(dispatch_i.job.size_bits),
      .exp_bits_i (dispatch_i.job.exp_bits),
      .sizes_o    (job_sizes),
      .width_o    (job_width)
  );

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      pc_q         <= '0;
      return_q     <= '0;
      in_d_q       <= '0;
      acc_q        <= 1'b0;
      count_q      <= '0;
      table_q      <= '0;
      table_max_q  <= '0;
      table_odd_q  <= 1'b0;
      pos_q        <= '0;
      width_q      <= '0;
      digit_slot_q <= '0;
      digit_zero_q <= 1'b0;
      shift_q      <= '0;
      exp_addr_q   <= '0;
      exp_bank_q   <= BANK_A;
      read_addr_q  <= '0;
      read_phase_q <= '0;
      sizes_q      <= '0;
      public_q     <= 1'b0;
      half_q       <= HALF_NONE;
      exp_bits_q   <= '0;
      pass_q       <= 1'b0;
      check_bank_q <= BANK_A;
      k_q          <= '0;
      low_q        <= '0;
      witness_q    <= 1'b0;
      decided_q    <= 1'b0;
      less_q       <= 1'b0;
      equal_q      <= 1'b0;
      abort_q      <= 1'b0;
      done_q       <= 1'b0;
      status_q     <= ST_OK;
      result_q     <= RESULT_NONE;
    end else begin
      done_q <= 1'b0;
      if (state_q != ST_IDLE && abort_i) begin
        abort_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_RUN;
            pc_q <= entry;
            abort_q <= abort_i;
            in_d_q <= '0;
            acc_q <= 1'b0;
            less_q <= 1'b0;
            equal_q <= 1'b0;
            witness_q <= 1'b0;
            decided_q <= 1'b0;
            pass_q <= 1'b0;
            read_phase_q <= '0;

            // Key-generation sub-jobs never run the public schedule.
            public_q <= dispatch_i.job.is_public &&
                dispatch_i.job.opcode inside {OP_RSA_MODEXP, OP_RSA_MR_ROUND};
            half_q <= dispatch_i.half;
            exp_bits_q <= dispatch_i.job.exp_bits;
            k_q <= job_width;
            sizes_q <= job_sizes;
          end
        end

        ST_RUN: begin
          if (abort_taken) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            status_q <= ST_FAULT;
            result_q <= RESULT_NONE;
          end else begin
            unique case (inst.kind)
              U_MMUL, U_ALU, U_XFER: state_q <= ST_ISSUE;
              U_JUMP: begin
                pc_q <= jump_taken ? pc_t'(inst.imm) : pc_q + pc_t'(1);
                if (ujump_e'(inst.op) == J_LOOP) begin
                  count_q <= count_next;
                end
                if (ujump_e'(inst.op) == J_TABLE) begin
                  table_q <= table_next;
                end
                if (ujump_e'(inst.op) == J_NEXT_PASS) begin
                  pass_q <= 1'b1;
                end
              end
              U_SET: begin
                pc_q <= pc_q + pc_t'(1);
                unique case (uset_e'(inst.op))
                  S_COUNT:      count_q <= count_t'(inst.imm);
                  S_COUNT_M:    count_q <= count_t'(sizes_q.work);
                  S_COUNT_W:    count_q <= count_t'(sizes_q.work) << 5;
                  S_TABLE: begin
                    table_q     <= slot_idx_t'(inst.imm);
                    table_odd_q <= 1'b0;
                  end
                  S_TABLE_ODD: begin
                    table_q     <= slot_idx_t'(inst.imm);
                    table_odd_q <= 1'b1;
                  end
                  S_TABLE_MAX: begin
                    table_max_q <= (inst.imm == '0) ? slot_idx_t'((7'd1 << k_q) - 7'd1)
                                                    : slot_idx_t'(inst.imm);
                  end
                  S_POS_EXP:    pos_q <= pos_t'(exp_bits_q);
                  S_POS_SIZE:   pos_q <= (pos_t'(sizes_q.work) << 5) - pos_t'(inst.imm);
                  S_POS_BLIND:  pos_q <= pos_t'(sizes_q.size_bits >> 1) + pos_t'(64);
                  S_POS_IMM:    pos_q <= pos_t'(inst.imm);
                  S_EXP_REG: begin
                    exp_addr_q <= register_addr;
                    exp_bank_q <= sel_x.where.bank;
                  end
                  S_WITNESS: begin
                    witness_q <= 1'b0;
                    decided_q <= 1'b0;
                  end
                  S_WORDS: begin
                    case (inst.imm[1:0])
                      2'd1: sizes_q.work <= sizes_q.half;
                      2'd2: sizes_q.work <= words_t'((scan_length + pos_t'(DIGIT_W - 1)) >> 5);
                      default: sizes_q.work <= sizes_q.m;
                    endcase
                  end
                  S_POS_HALF:   pos_q <= inst.imm[0] ? r_top : pos_t'(sizes_q.size_bits >> 1);
                  S_COUNT_FILL: count_q <= fill_count;
                  S_PASS:       pass_q <= inst.imm[1] ? exp_bits_q[0] : inst.imm[0];
                  default:      ;
                endcase
              end
              U_DIGIT: begin
                pos_q       <= digit_pos;
                width_q     <= digit_width;
                read_addr_q <= digit_addr;
                state_q     <= ST_DIGIT;
              end
              U_CHECK: begin
                read_addr_q  <= check_addr;
                check_bank_q <= sel_x.where.bank;
                state_q      <= ST_CHECK;
              end
              U_SCAN: begin
                exp_addr_q <= register_addr;
                exp_bank_q <= sel_x.where.bank;
                state_q    <= ST_SCAN;
              end
              U_FLAG: begin
                pc_q <= pc_q + pc_t'(1);
                if (uflag_e'(inst.op) == FL_RESULT) begin
                  equal_q <= witness_q;
                end else if (uflag_e'(inst.op) == FL_MINUS_ONE) begin
                  if (equal_q && in_tail && pos_q != '0 && pos_q <= scan_zeros) begin
                    witness_q <= 1'b1;
                    decided_q <= 1'b1;
                  end
                end else if (equal_q && in_tail && pos_q == scan_zeros) begin
                  witness_q <= 1'b1;
                  decided_q <= 1'b1;
                end
              end
              U_CALL: begin
                return_q <= {return_q[0], pc_q + pc_t'(1)};
                pc_q     <= pc_t'(inst.imm);
              end
              U_RET: begin
                pc_q     <= return_q[0];
                return_q <= {return_q[1], return_q[1]};
              end
              default: begin
                state_q <= ST_IDLE;
                done_q <= 1'b1;
                status_q <= end_status(uend_e'(inst.op));
                result_q <= (uend_e'(inst.op) == E_WITNESS && witness_q) ? RESULT_PASS : RESULT_NONE;
              end
            endcase
          end
        end

        ST_ISSUE: begin
          if (unit_accept) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (unit_done) begin
            state_q <= ST_RUN;
            pc_q    <= pc_q + pc_t'(1);
            if (inst.swap) begin
              acc_q <= !acc_q;
            end
            unique case (inst.kind)
              U_MMUL: begin
                if (dst_result && mmul_op_e'(inst.op[1:0]) inside {MMUL_MUL, MMUL_SQR}) begin
                  in_d_q[dst_index] <= mmul_rsp_i.sel_d;
                end
              end
              U_ALU: begin
                less_q  <= alu_rsp_i.less;
                equal_q <= alu_rsp_i.equal;
                if (dst_result) begin
                  in_d_q[dst_index] <= alu_dst_bank == BANK_D;
                end
              end
              default: begin
                if (sel_x.result && xfer_into) begin
                  in_d_q[sel_x.index] <= 1'b0;
                end
                if (xfer_rsp_i.error) begin
                  state_q  <= ST_IDLE;
                  done_q   <= 1'b1;
                  status_q <= ST_KEY_SLOT;
                  result_q <= RESULT_NONE;
                end
              end
            endcase
          end
        end

        ST_CHECK: begin
          read_phase_q <= read_phase_q + 2'd1;
          if (read_phase_q == 2'd1) begin
            low_q <= exp_rdata_i;
          end
          if (read_phase_q == 2'd2) begin
            read_phase_q <= '0;
            equal_q      <= check_pass;
            state_q      <= ST_RUN;
            pc_q         <= pc_q + pc_t'(1);
          end
        end

        ST_DIGIT: begin
          read_phase_q <= read_phase_q + 2'd1;
          if (read_phase_q == 2'd1) begin
            low_q <= exp_rdata_i;
          end
          if (read_phase_q == 2'd2) begin
            read_phase_q <= '0;
            digit_slot_q <= window_index;
            digit_zero_q <= window_digit == '0;
            shift_q      <= window_shift;
            count_q      <= count_t'(width_q);
            state_q      <= ST_RUN;
            pc_q         <= pc_q + pc_t'(1);
          end
        end

        default: begin
          if (scan_last) begin
            state_q <= ST_RUN;
            pc_q    <= pc_q + pc_t'(1);
          end
        end
      endcase
    end
  end

  assign busy_o   = state_q != ST_IDLE;
  assign done_o   = done_q;
  assign status_o = status_q;
  assign result_o = result_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_done_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, done_o, mmul_valid_o, alu_valid_o, xfer_valid_o, exp_rd_o.en}
  ));
`endif

endmodule
