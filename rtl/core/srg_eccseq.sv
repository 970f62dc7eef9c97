// Microprogrammed ECC sequencer of one core: P-256, P-384, P-521 and X25519.
module srg_eccseq
  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_ecc_curves_pkg::*;
  import srg_eccseq_pkg::*;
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
    input  logic         start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dispatch_t    dispatch_i,  // valid with start_i
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         abort_i,
    output logic         busy_o,
    output logic         done_o,
    output status_e      status_o,
    output result_code_e result_o,

    // MULTIPLIER
    output logic      mmul_valid_o,
    input  logic      mmul_ready_i,
    output mmul_req_t mmul_req_o,
    input  mmul_rsp_t mmul_rsp_i,

    // ALU
    output logic     alu_valid_o,
    input  logic     alu_ready_i,
    output alu_req_t alu_req_o,
    output logic     alu_to_mod_o,  // the ALU writes the modulus slot of the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_rsp_t alu_rsp_i,     // the borrow is not used
    /* verilator lint_on UNUSEDSIGNAL */

    // TRANSFERS
    output logic      xfer_valid_o,
    input  logic      xfer_ready_i,
    output xfer_req_t xfer_req_o,
    input  xfer_rsp_t xfer_rsp_i,

    // SCALAR BITS
    output ram_rd_t exp_rd_o,
    output bank_e   exp_bank_o,
    input  digit_t  exp_rdata_i
);

  localparam int unsigned FEEDBACK_REG = RES_REGS - 1;
  localparam int unsigned BANK_WORDS = OPND_REGS * max_words(CFG);

  // 24 registers of REG_STRIDE words in each operand bank
  if (24 * REG_STRIDE > BANK_WORDS) begin : g_bank_check
    $error("srg_eccseq: the operand banks cannot hold the ECC registers");
  end

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_ISSUE,
    ST_WAIT,
    ST_LOADC,  // next word of a constant
    ST_BIT
  } state_e;

  // JOB CONSTANTS
  curve_e                      curve_q;
  curve_sizes_t                sizes_q;
  logic                        keygen_q;

  // SEQUENCER STATE
  state_e                      state_q;
  epc_t                        pc_q;
  epc_t         [         1:0] return_q;
  epc_t                        entry;
  einst_t                      inst;
  logic         [RES_REGS-1:0] in_d_q;
  epos_t                       pos_q;
  logic                        sel_q;
  logic                        bit_q;
  logic         [         1:0] digit_q;
  logic                        inv_q;
  logic                        retry_q;
  logic                        fault_q;
  logic                        less_q;
  logic                        equal_q;
  logic                        abort_q;
  eword_t                      word_q;  // constant word being loaded
  logic         [         1:0] read_phase_q;
  digit_t                      low_q;
  logic                        done_q;
  status_e                     status_q;
  result_code_e                result_q;

  logic                        alu_to_mod_q;

  srg_eccseq_rom u_rom (
      .opcode_i(dispatch_i.job.opcode),
      .entry_o (entry),
      .pc_i    (pc_q),
      .word_o  (inst)
  );

  // SIZES
  words_t op_words;
  words_t host_coord;  // a coordinate as 32-bit words

  assign host_coord = words_t'(sizes_q.host) << 1;

  always_comb begin
    case (inst.size)
      EZ_H2: op_words = host_coord;
      EZ_BL: op_words = sizes_q.m + words_t'(2);
      EZ_E: op_words = words_t'(sizes_q.nonce_words) << 1;
      EZ_HI: op_words = (words_t'(sizes_q.nonce_words) << 1) - sizes_q.m;
      EZ_TWO: op_words = words_t'(2);
      EZ_ONE: op_words = words_t'(1);
      EZ_SLOT: op_words = words_t'(2 * SLOT_WORDS);
      EZ_HOLD: op_words = host_coord - words_t'(1);
      EZ_DPAD: op_words = sizes_q.d_pad;
      EZ_QPAD: op_words = sizes_q.q_pad;
      default: op_words = sizes_q.m;
    endcase
  end

  // REGISTER SELECTORS
  // Every input is an argument, so simulation and synthesis see the same dependences.
  function automatic ereg_t swapped(ereg_t sel, logic swap, logic [1:0] digit);
    ereg_t reg_number;
    logic [4:0] in_bank;
    reg_number = sel;
    if (sel >= EREG_TX && sel <= EREG_TZ) begin
      reg_number = EREG_B0 + ereg_t'(3) * (ereg_t'(digit) - ereg_t'(1)) + (sel - EREG_TX);
    end
    in_bank = (reg_number >= EREG_B0) ? 5'(reg_number - EREG_B0) : 5'(reg_number);
    if (swap && reg_number < EREG_R0 && in_bank >= 5'(SWAP_FIRST)) begin
      reg_number = (in_bank < 5'(SWAP_FIRST + 3)) ? reg_number + ereg_t'(3)
                                                  : reg_number - ereg_t'(3);
    end
    return reg_number;
  endfunction

  function automatic reg_ref_t resolve(ereg_t sel, logic swap, logic [1:0] digit,
                                       logic [RES_REGS-1:0] in_d, ram_addr_t offset);
    reg_ref_t where;
    ereg_t reg_number;
    ereg_t in_b;
    reg_number = swapped(sel, swap, digit);
    in_b = reg_number - EREG_B0;
    where = '0;
    if (reg_number >= EREG_R0) begin
      where.bank  = in_d[2'(reg_number-EREG_R0)] ? BANK_D : BANK_C;
      where.index = 3'(reg_number - EREG_R0);
      where.base  = offset;
    end else if (reg_number >= EREG_B0) begin
      where.bank = BANK_B;
      where.base = ram_addr_t'(in_b) * ram_addr_t'(REG_STRIDE) + offset;
    end else begin
      where.bank = BANK_A;
      where.base = ram_addr_t'(reg_number) * ram_addr_t'(REG_STRIDE) + offset;
    end
    return where;
  endfunction

  function automatic logic is_result(ereg_t sel);
    return sel >= EREG_R0 && sel <= EREG_R2;
  endfunction

  function automatic bank_e other_result_bank(bank_e bank);
    return (bank == BANK_C) ? BANK_D : BANK_C;
  endfunction

  ram_addr_t       x_offset;
  ram_addr_t       d_offset;
  reg_ref_t        sel_x;
  reg_ref_t        sel_y;
  reg_ref_t        sel_d;
  logic            x_result;
  logic            y_result;
  logic            d_result;
  logic      [1:0] d_index;
  bank_e           alu_dst_bank;
  logic            mod_sel;

  assign x_offset = ram_addr_t'(inst.xw) + (inst.xw_m ? ram_addr_t'(sizes_q.m) : '0);
  assign d_offset = ram_addr_t'(inst.dw) + (inst.dw_m ? ram_addr_t'(sizes_q.m) : '0) +
      ((inst.kind == EK_LOADC) ? ram_addr_t'(word_q) : '0);
  assign sel_x = resolve(inst.x, sel_q, digit_q, in_d_q, x_offset);
  assign sel_y = resolve(inst.y, sel_q, digit_q, in_d_q, '0);
  assign sel_d = resolve(inst.d, sel_q, digit_q, in_d_q, d_offset);
  assign x_result = is_result(inst.x);
  assign y_result = is_result(inst.y);
  assign d_result = is_result(inst.d);
  assign d_index = 2'(inst.d - EREG_R0);
  assign mod_sel = (inst.mod == 2'd2) ? inv_q : inst.mod[0];

  // An ALU result goes to the result bank that the operation does not read.
  assign alu_dst_bank = ((x_result && sel_x.bank == BANK_C) ||
                         (y_result && sel_y.bank == BANK_C)) ? BANK_D : BANK_C;

  // REQUESTS
  mmul_req_t    mmul_req;
  alu_req_t     alu_req;
  xfer_req_t    xfer_req;
  digit_t       constant;
  const_value_t curve_value;

  assign curve_value = curve_const(curve_q, inst.cid);

  always_comb begin
    case (inst.csel)
      EC_HEADER: constant = {8'd0, 6'd0, sizes_q.field_bits, 4'd0, sizes_q.kind};
      EC_LENGTH: constant = digit_t'(sizes_q.slots);
      default:   constant = inst.imm;
    endcase
    if (inst.kind == EK_LOADC) begin
      constant = curve_value[DIGIT_W*word_q+:DIGIT_W];
    end
  end

  always_comb begin
    mmul_req = '0;
    mmul_req.op = mmul_op_e'(inst.op[1:0]);
    mmul_req.m = sizes_q.m;
    mmul_req.mod_sel = mod_sel;
    mmul_req.a_src = sel_x;
    mmul_req.b_src = sel_y;
    mmul_req.fb_reg.index = 3'(FEEDBACK_REG);
    if (mmul_req.op == MMUL_MUL) begin
      mmul_req.fb_reg.bank = other_result_bank(sel_x.bank);
    end else if (y_result) begin
      mmul_req.fb_reg.bank = other_result_bank(sel_y.bank);
    end else begin
      mmul_req.fb_reg.bank = BANK_C;
    end
    mmul_req.dst = d_index;
  end

  always_comb begin
    alu_req = '0;
    alu_req.op = (inst.kind == EK_LOADC) ? ALU_CONST : alu_op_e'(inst.op);
    alu_req.m = (inst.kind == EK_LOADC) ? words_t'(1) : op_words;
    alu_req.mod_sel = mod_sel;
    alu_req.x = sel_x;
    alu_req.y = sel_y;
    alu_req.dst = sel_d;
    if (d_result) begin
      alu_req.dst.bank = alu_dst_bank;
    end
    if (inst.to_mod) begin
      alu_req.dst = '0;
      alu_req.dst.base = ram_addr_t'(word_q);
    end
    alu_req.constant = constant;
  end

  always_comb begin
    xfer_req = '0;
    xfer_req.op = xfer_op_e'(inst.op[2:0]);
    xfer_req.m = op_words;
    xfer_req.target = sel_x;
    xfer_req.to_mod = inst.to_mod;
    xfer_req.mod_sel = mod_sel;
    xfer_req.offset = 10'(inst.imm) + 10'(inst.off_w) * 10'(sizes_q.host) +
        (inst.off_q ? 10'(sizes_q.key_q) : 10'd0) + (inst.off_n ? 10'(sizes_q.nonce_words) : 10'd0);
  end

  // SCALAR BITS
  // Two words are read, x then y, one cycle apart. The addresses are registered in the RUN
  // cycle, so the port is driven from registers only and the core's RAM select sees it early.
  // Only the bank and the base of a bit source are used, the index is zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg_ref_t  bit_x;
  reg_ref_t  bit_y;
  /* verilator lint_on UNUSEDSIGNAL */
  ram_addr_t read_x_addr_q;
  ram_addr_t read_y_addr_q;
  bank_e     read_x_bank_q;
  bank_e     read_y_bank_q;
  logic      bit_seen;

  assign bit_x = resolve(inst.x, sel_q, digit_q, in_d_q, ram_addr_t'(pos_q >> 5));
  assign bit_y = resolve(
      (ebit_e'(inst.op) == EB_DIGIT) ? inst.y : inst.x,
      sel_q,
      digit_q,
      in_d_q,
      ram_addr_t'(pos_q >> 5)
  );
  always_comb begin
    exp_rd_o   = '0;
    exp_bank_o = (read_phase_q == 2'd0) ? read_x_bank_q : read_y_bank_q;
    if (state_q == ST_BIT && read_phase_q != 2'd2) begin
      exp_rd_o.en   = 1'b1;
      exp_rd_o.addr = (read_phase_q == 2'd0) ? read_x_addr_q : read_y_addr_q;
    end
  end

  always_comb begin
    bit_seen = low_q[pos_q[4:0]];
    if (ebit_e'(inst.op) == EB_CLAMP) begin
      if (pos_q == epos_t'(254)) begin
        bit_seen = 1'b1;
      end else if (pos_q < epos_t'(3)) begin
        bit_seen = 1'b0;
      end
    end
  end

  // CONDITIONS
  logic jump_taken;

  always_comb begin
    case (ejump_e'(inst.op))
      EJ_ALWAYS: jump_taken = 1'b1;
      EJ_NEXT_BIT: jump_taken = pos_q != '0;
      EJ_EQUAL: jump_taken = equal_q;
      EJ_NOT_EQUAL: jump_taken = !equal_q;
      EJ_NOT_LESS: jump_taken = !less_q;
      EJ_BIT_ZERO: jump_taken = !bit_q;
      EJ_DIGIT_ZERO: jump_taken = digit_q == 2'd0;
      EJ_HELD: jump_taken = retry_q || fault_q;
      EJ_NOT_P521: jump_taken = curve_q != CURVE_P521;
      EJ_X25519: jump_taken = curve_q == CURVE_X25519;
      EJ_KEYGEN: jump_taken = keygen_q;
      EJ_NOT_KEYGEN: jump_taken = !keygen_q;
      EJ_NO_QPAD: jump_taken = sizes_q.q_pad == '0;
      default: jump_taken = 1'b0;
    endcase
  end

  function automatic status_e end_status(eend_e code, logic retry, logic fault);
    status_e status;
    case (code)
      EE_POINT_INVALID: status = ST_POINT_INVALID;
      EE_KEY_INVALID: status = ST_KEY_INVALID;
      EE_SIG_INVALID: status = ST_SIG_INVALID;
      EE_FAULT: status = ST_FAULT;
      EE_UNSUPPORTED: status = ST_UNSUPPORTED;
      EE_CHECKED: status = retry ? ST_RETRY : (fault ? ST_FAULT : ST_OK);
      default: status = ST_OK;
    endcase
    return status;
  endfunction

  // HANDSHAKES
  logic unit_done;
  logic unit_accept;
  logic mmul_issue;
  logic alu_issue;
  logic xfer_issue;

  always_comb begin
    case (inst.kind)
      EK_MMUL: unit_done = mmul_rsp_i.done;
      EK_ALU, EK_LOADC: unit_done = alu_rsp_i.done;
      default: unit_done = xfer_rsp_i.done;
    endcase
  end

  assign mmul_issue = state_q == ST_RUN && !abort_q && inst.kind == EK_MMUL;
  assign alu_issue = (state_q == ST_RUN && !abort_q && inst.kind inside {EK_ALU, EK_LOADC}) ||
                     state_q == ST_LOADC;
  assign xfer_issue = state_q == ST_RUN && !abort_q && inst.kind == EK_XFER;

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

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      pc_q          <= '0;
      return_q      <= '0;
      curve_q       <= CURVE_NONE;
      sizes_q       <= '0;
      keygen_q      <= 1'b0;
      in_d_q        <= '0;
      pos_q         <= '0;
      sel_q         <= 1'b0;
      bit_q         <= 1'b0;
      digit_q       <= '0;
      inv_q         <= 1'b0;
      retry_q       <= 1'b0;
      fault_q       <= 1'b0;
      less_q        <= 1'b0;
      equal_q       <= 1'b0;
      abort_q       <= 1'b0;
      word_q        <= '0;
      read_phase_q  <= '0;
      read_x_addr_q <= '0;
      read_y_addr_q <= '0;
      read_x_bank_q <= BANK_A;
      read_y_bank_q <= BANK_A;
      low_q         <= '0;
      done_q        <= 1'b0;
      status_q      <= ST_OK;
      result_q      <= RESULT_NONE;
      alu_to_mod_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (state_q != ST_IDLE && abort_i) begin
        abort_q <= 1'b1;
      end
      if (alu_issue) begin
        alu_to_mod_q <= inst.kind == EK_LOADC && inst.to_mod;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q      <= ST_RUN;
            pc_q         <= entry;
            abort_q      <= abort_i;
            curve_q      <= dispatch_i.job.curve;
            sizes_q      <= curve_sizes(dispatch_i.job.curve);
            keygen_q     <= dispatch_i.job.opcode == OP_KG_ECC_PUBLIC;
            in_d_q       <= '0;
            sel_q        <= 1'b0;
            bit_q        <= 1'b0;
            digit_q      <= '0;
            inv_q        <= 1'b0;
            retry_q      <= 1'b0;
            fault_q      <= 1'b0;
            less_q       <= 1'b0;
            equal_q      <= 1'b0;
            read_phase_q <= '0;
          end
        end

        ST_RUN: begin
          if (abort_q) begin
            state_q  <= ST_IDLE;
            done_q   <= 1'b1;
            status_q <= ST_FAULT;
            result_q <= RESULT_NONE;
          end else begin
            unique case (inst.kind)
              EK_MMUL, EK_ALU, EK_LOADC, EK_XFER: state_q <= ST_ISSUE;
              EK_BIT: begin
                read_phase_q  <= '0;
                read_x_addr_q <= bit_x.base;
                read_y_addr_q <= bit_y.base;
                read_x_bank_q <= bit_x.bank;
                read_y_bank_q <= bit_y.bank;
                state_q       <= ST_BIT;
              end
              EK_SET: begin
                pc_q <= pc_q + epc_t'(1);
                unique case (eset_e'(inst.op))
                  ES_SEL:             sel_q <= inst.imm[0];
                  ES_SEL_XOR_BIT:     sel_q <= sel_q ^ bit_q;
                  ES_SEL_BIT:         sel_q <= bit_q;
                  ES_SEL_FLIP:        sel_q <= !sel_q;
                  ES_RETRY_EQUAL:     retry_q <= retry_q || equal_q;
                  ES_FAULT_NOT_EQUAL: fault_q <= fault_q || (!equal_q && !retry_q);
                  ES_INV:             inv_q <= inst.imm[0];
                  ES_POS_BLIND:       pos_q <= sizes_q.order_bits + epos_t'(63);
                  ES_POS_ORDER:       pos_q <= sizes_q.order_bits - epos_t'(1);
                  ES_POS_LADDER:      pos_q <= epos_t'(254);
                  ES_POS_INV: begin
                    pos_q <= (inv_q ? sizes_q.order_bits : sizes_q.field_bits) - epos_t'(2);
                  end
                  default:            ;
                endcase
              end
              EK_JUMP: begin
                pc_q <= jump_taken ? epc_t'(inst.imm) : pc_q + epc_t'(1);
                if (ejump_e'(inst.op) == EJ_NEXT_BIT && pos_q != '0) begin
                  pos_q <= pos_q - epos_t'(1);
                end
              end
              EK_CALL: begin
                return_q <= {return_q[0], pc_q + epc_t'(1)};
                pc_q     <= epc_t'(inst.imm);
              end
              EK_RET: begin
                pc_q     <= return_q[0];
                return_q <= {return_q[1], return_q[1]};
              end
              default: begin
                state_q  <= ST_IDLE;
                done_q   <= 1'b1;
                status_q <= end_status(eend_e'(inst.op), retry_q, fault_q);
                result_q <= (eend_e'(inst.op) == EE_VALID) ? RESULT_PASS : RESULT_NONE;
              end
            endcase
          end
        end

        // later words of a constant, one cycle each as the RUN cycle of an ALU step
        ST_LOADC: state_q <= ST_ISSUE;

        ST_ISSUE: begin
          if (unit_accept) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (unit_done) begin
            state_q <= ST_RUN;
            pc_q    <= pc_q + epc_t'(1);
            unique case (inst.kind)
              EK_MMUL: begin
                if (d_result && mmul_op_e'(inst.op[1:0]) inside {MMUL_MUL, MMUL_SQR}) begin
                  in_d_q[d_index] <= mmul_rsp_i.sel_d;
                end
              end
              EK_ALU: begin
                less_q  <= alu_rsp_i.less;
                equal_q <= alu_rsp_i.equal;
                if (d_result) begin
                  in_d_q[d_index] <= alu_dst_bank == BANK_D;
                end
              end
              EK_LOADC: begin
                word_q <= '0;
                if (words_t'(word_q) + words_t'(1) != sizes_q.m) begin
                  word_q  <= word_q + eword_t'(1);
                  state_q <= ST_LOADC;
                  pc_q    <= pc_q;
                end
              end
              default: begin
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

        default: begin
          read_phase_q <= read_phase_q + 2'd1;
          if (read_phase_q == 2'd1) begin
            low_q <= exp_rdata_i;
          end
          if (read_phase_q == 2'd2) begin
            read_phase_q <= '0;
            bit_q        <= bit_seen;
            digit_q      <= {exp_rdata_i[pos_q[4:0]], low_q[pos_q[4:0]]};
            state_q      <= ST_RUN;
            pc_q         <= pc_q + epc_t'(1);
          end
        end
      endcase
    end
  end

  assign busy_o       = state_q != ST_IDLE;
  assign done_o       = done_q;
  assign status_o     = status_q;
  assign result_o     = result_q;
  assign alu_to_mod_o = alu_to_mod_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic xfer_into;

  assign xfer_into = xfer_op_e'(inst.op[2:0]) inside {XFER_STAGE_IN, XFER_KEY_IN, XFER_HO_IN,
                                                    XFER_ENTROPY_IN};

  // No program loads a result register from a transfer, and the sequencer keeps no record of
  // which result bank such a load would fill. The program table is checked for it as well.
  a_no_transfer_into_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_issue |-> !(x_result && xfer_into));

  // a table entry is named only for a nonzero digit
  a_table_digit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ST_RUN && (inst.x >= EREG_TX && inst.x <= EREG_TZ ||
                            inst.y >= EREG_TX && inst.y <= EREG_TZ) |-> digit_q != 2'd0);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_done_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  a_constant_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> words_t'(word_q) < sizes_q.m);

  // only constant loads write the modulus RAM
  a_modulus_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alu_valid_o && alu_to_mod_o |-> alu_req_o.op == ALU_CONST && alu_req_o.m == words_t'(1));

  a_pc_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> !$isunknown(pc_q));

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, done_o, mmul_valid_o, alu_valid_o, xfer_valid_o, exp_rd_o.en}
  ));
`endif

endmodule
