// Register selectors and requests of the exponentiation sequencer.
module srg_expseq_decode
  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_expseq_pkg::*;
#(
    parameter type mmul_req_t = srg_core_pkg::mmul_req_t,
    parameter type alu_req_t  = srg_core_pkg::alu_req_t,
    parameter type xfer_req_t = srg_core_pkg::xfer_req_t
) (
    input logic clk_i,  // assertions only
    input logic rst_ni,

    // The kind and the control fields are decoded by the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  uinst_t                   inst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sizes_t                   sizes_i,
    input  crt_half_e                half_i,
    input  logic                     pass_i,          // second prime of an import
    input  logic                     acc_i,           // ACC is R1, TMP is R0
    input  logic      [RES_REGS-1:0] in_d_i,          // result register lives in bank D
    input  slot_idx_t                digit_slot_i,
    input  slot_idx_t                table_i,
    input  pos_t                     top_bit_i,       // top bit of the scanned length
    output words_t                   op_words_o,
    output resolved_t                sel_x_o,
    output logic                     dst_result_o,
    output logic      [         1:0] dst_index_o,
    output bank_e                    alu_dst_bank_o,
    output logic                     xfer_into_o,     // transfer writes its register
    output mmul_req_t                mmul_req_o,
    output alu_req_t                 alu_req_o,
    output xfer_req_t                xfer_req_o
);

  localparam int unsigned FEEDBACK_REG = RES_REGS - 1;

  words_t    op_words;
  resolved_t sel_x;
  /* verilator lint_off UNUSEDSIGNAL */
  resolved_t sel_y;  // never a destination, so its index is not used
  /* verilator lint_on UNUSEDSIGNAL */
  resolved_t sel_d;
  bank_e     alu_dst_bank;
  logic      xfer_into;
  offset_t   xfer_offset;
  logic      second;  // second CRT half or second prime of an import
  digit_t    alu_constant;
  mmul_req_t mmul_req;
  alu_req_t  alu_req;
  xfer_req_t xfer_req;

  // SIZES
  // Each size reads one field of the job sizes.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic words_t size_words(usize_e size, sizes_t sizes);
    words_t words;
    case (size)
      SZ_H: words = sizes.half;
      SZ_HE: words = sizes.half_even;
      SZ_E: words = sizes.exp_words;
      SZ_TWO: words = words_t'(2);
      SZ_HS: words = words_t'(sizes.half_field << 1);
      SZ_FS: words = words_t'(sizes.full_field << 1);
      SZ_SLOT: words = words_t'(2 * SLOT_WORDS);
      SZ_ONE: words = words_t'(1);
      SZ_WITNESS: begin
        if (32'(sizes.half_even) > 2 * ENTROPY_WORDS) begin
          words = words_t'(2 * ENTROPY_WORDS);
        end else begin
          words = sizes.half_even;
        end
      end
      default: words = sizes.work;
    endcase
    return words;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic reg_ref_t slot_ref(slot_idx_t slot, words_t stride);
    reg_ref_t where;
    where.bank  = slot[0] ? BANK_B : BANK_A;
    where.index = '0;
    where.base  = ram_addr_t'(slot[SLOT_IDX_W-1:1]) * ram_addr_t'(stride);
    return where;
  endfunction

  // REGISTER SELECTORS
  // Every input is an argument, so simulation and synthesis see the same dependences.
  function automatic resolved_t resolve(ureg_e sel, words_t stride, words_t half, logic acc,
                                        logic [RES_REGS-1:0] in_d, slot_idx_t digit_slot,
                                        slot_idx_t table_slot, pos_t top_position);
    resolved_t out;
    logic [1:0] index;
    out   = '0;
    index = '0;
    case (sel)
      RG_R0, RG_R1, RG_R2, RG_R3: begin
        index = 2'(sel - RG_R0);
        out.result = 1'b1;
      end
      RG_ACC: begin
        index = {1'b0, acc};
        out.result = 1'b1;
      end
      RG_TMP: begin
        index = {1'b0, !acc};
        out.result = 1'b1;
      end
      RG_TDIGIT: out.where = slot_ref(digit_slot, stride);
      RG_TCOUNT: out.where = slot_ref(table_slot, stride);
      RG_SLOT0:  out.where = slot_ref(slot_idx_t'(0), stride);
      RG_SLOT1:  out.where = slot_ref(slot_idx_t'(1), stride);
      RG_A4_HI: begin
        out.where.bank  = BANK_A;
        out.where.index = 3'd4;
        out.where.base  = ram_addr_t'(half);
      end
      RG_A6_W1: begin
        out.where.bank  = BANK_A;
        out.where.index = 3'd6;
        out.where.base  = ram_addr_t'(1);
      end
      RG_B6_TOP: begin
        out.where.bank  = BANK_B;
        out.where.index = 3'd6;
        out.where.base  = ram_addr_t'(top_position >> 5);
      end
      RG_A5_W1, RG_A5_W2: begin
        out.where.bank  = BANK_A;
        out.where.index = 3'd5;
        out.where.base  = (sel == RG_A5_W1) ? ram_addr_t'(1) : ram_addr_t'(2);
      end
      default: begin
        out.where.bank  = sel[3] ? BANK_B : BANK_A;
        out.where.index = sel[2:0];
      end
    endcase
    if (out.result) begin
      out.index = index;
      out.where.bank = in_d[index] ? BANK_D : BANK_C;
      out.where.index = {1'b0, index};
    end
    return out;
  endfunction

  function automatic bank_e other_result_bank(bank_e bank);
    return (bank == BANK_C) ? BANK_D : BANK_C;
  endfunction

  // DECODE
  assign op_words = size_words(inst_i.size, sizes_i);
  assign second = (half_i == HALF_SECOND) || pass_i;
  assign sel_x = resolve(
      inst_i.x, op_words, sizes_i.half, acc_i, in_d_i, digit_slot_i, table_i, top_bit_i
  );
  assign sel_y = resolve(
      inst_i.y, op_words, sizes_i.half, acc_i, in_d_i, digit_slot_i, table_i, top_bit_i
  );
  assign sel_d = resolve(
      inst_i.d, op_words, sizes_i.half, acc_i, in_d_i, digit_slot_i, table_i, top_bit_i
  );

  // An ALU result goes to the result bank that the operation does not read.
  assign alu_dst_bank = ((sel_x.result && sel_x.where.bank == BANK_C) ||
                         (sel_y.result && sel_y.where.bank == BANK_C)) ? BANK_D : BANK_C;

  assign xfer_into = xfer_op_e'(inst_i.op) inside {XFER_STAGE_IN, XFER_KEY_IN, XFER_HO_IN,
                                                 XFER_ENTROPY_IN};

  // TRANSFER OFFSET
  always_comb begin
    xfer_offset = offset_t'(inst_i.imm);
    xfer_offset += offset_t'(inst_i.off_w) * sizes_i.host;
    xfer_offset += inst_i.off_e ? sizes_i.exp_host : '0;
    xfer_offset += offset_t'(inst_i.off_h) * sizes_i.half_field;
    xfer_offset += offset_t'(inst_i.off_f) * sizes_i.full_field;
    xfer_offset += offset_t'(inst_i.off_b) * sizes_i.blob_field;
    if (second) begin
      xfer_offset += offset_t'(inst_i.off_hs) * sizes_i.half_field;
      xfer_offset += inst_i.off_bs ? sizes_i.blob_field : '0;
    end
    if (xfer_op_e'(inst_i.op[2:0]) == XFER_ENTROPY_IN && pass_i) begin
      xfer_offset += offset_t'(1);
    end
  end

  // ALU CONSTANTS
  // key record: header, eleven half-size fields and two full-size fields
  logic [OFFSET_W-1:0] record_slots;
  assign record_slots = offset_t'(1) + offset_t'(11) * (sizes_i.half_field >> 3) +
      offset_t'(2) * (sizes_i.full_field >> 3);

  always_comb begin
    case (inst_i.constant)
      C_HEADER: alu_constant = {8'd0, sizes_i.size_bits, 8'd1};
      C_LENGTH: alu_constant = digit_t'(record_slots);
      C_TOP: alu_constant = digit_t'(1) << top_bit_i[4:0];
      C_BITS: alu_constant = digit_t'(sizes_i.m) << 5;
      default: alu_constant = digit_t'(inst_i.imm);
    endcase
  end

  // REQUESTS
  always_comb begin
    mmul_req = '0;
    mmul_req.op = mmul_op_e'(inst_i.op[1:0]);
    mmul_req.m = op_words;
    mmul_req.mod_sel = inst_i.mod_sel;
    mmul_req.a_src = sel_x.where;
    mmul_req.b_src = sel_y.where;
    mmul_req.fb_reg.index = 3'(FEEDBACK_REG);
    if (mmul_req.op == MMUL_MUL) begin
      mmul_req.fb_reg.bank = other_result_bank(sel_x.where.bank);
    end else if (sel_y.result) begin
      mmul_req.fb_reg.bank = other_result_bank(sel_y.where.bank);
    end else begin
      mmul_req.fb_reg.bank = BANK_C;
    end
    mmul_req.dst = sel_d.index;
  end

  always_comb begin
    alu_req = '0;
    alu_req.op = alu_op_e'(inst_i.op);
    alu_req.m = op_words;
    alu_req.mod_sel = inst_i.mod_sel;
    alu_req.x = sel_x.where;
    alu_req.y = sel_y.where;
    alu_req.dst = sel_d.where;
    if (sel_d.result) begin
      alu_req.dst.bank = alu_dst_bank;
    end
    alu_req.constant = alu_constant;
  end

  always_comb begin
    xfer_req = '0;
    xfer_req.op = xfer_op_e'(inst_i.op[2:0]);
    xfer_req.m = op_words;
    xfer_req.target = sel_x.where;
    if (sel_x.result && xfer_into) begin
      xfer_req.target.bank = BANK_C;
    end
    xfer_req.to_mod  = inst_i.to_mod;
    xfer_req.mod_sel = inst_i.mod_sel;
    xfer_req.offset  = xfer_offset;
  end

  // OUTPUTS
  assign op_words_o     = op_words;
  assign sel_x_o        = sel_x;
  assign dst_result_o   = sel_d.result;
  assign dst_index_o    = sel_d.index;
  assign alu_dst_bank_o = alu_dst_bank;
  assign xfer_into_o    = xfer_into;
  assign mmul_req_o     = mmul_req;
  assign alu_req_o      = alu_req;
  assign xfer_req_o     = xfer_req;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every table word must hold in whatever state the job is in when the word is presented.
  logic issues;
  logic is_product;
  logic is_mul;

  assign issues = inst_i.kind inside {U_MMUL, U_ALU, U_XFER};
  assign is_product = inst_i.kind == U_MMUL && mmul_req.op inside {MMUL_MUL, MMUL_SQR};
  assign is_mul = inst_i.kind == U_MMUL && mmul_req.op == MMUL_MUL;

  a_words_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issues |-> op_words != '0 && 32'(op_words) <= MAX_M);

  a_mul_a_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_mul |-> sel_x.result);

  a_mul_b_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_mul |-> mmul_req.b_src.bank inside {BANK_A, BANK_B});

  a_mul_feedback_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_mul |-> mmul_req.fb_reg.bank != mmul_req.a_src.bank);

  a_sqr_feedback_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_product && !is_mul && sel_y.result |-> mmul_req.fb_reg.bank != mmul_req.b_src.bank);

  a_product_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_product |-> sel_d.result && 32'(sel_d.index) != FEEDBACK_REG);

  a_feedback_result_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_product |-> mmul_req.fb_reg.bank inside {BANK_C, BANK_D});

  a_alu_not_feedback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.kind == U_ALU && sel_d.result |-> 32'(sel_d.index) != FEEDBACK_REG);

  a_alu_result_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.kind == U_ALU && sel_d.result |->
      !(sel_x.result && sel_x.where.bank == alu_dst_bank) &&
      !(sel_y.result && sel_y.where.bank == alu_dst_bank));

  a_stage_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.kind == U_XFER && xfer_req.op == XFER_STAGE_IN |-> 32'(xfer_offset) < STAGE_WORDS);

  a_entropy_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_i.kind == U_XFER && xfer_req.op == XFER_ENTROPY_IN |->
      32'(xfer_offset) + (32'(op_words) >> 1) <= ENTROPY_WORDS);
`endif

endmodule
