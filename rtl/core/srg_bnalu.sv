// Word-serial big-number ALU working on the core RAMs.
module srg_bnalu
  import srg_pkg::*;
  import srg_core_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type alu_req_t = srg_core_pkg::alu_req_t,
    parameter type alu_rsp_t = srg_core_pkg::alu_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clear_i,      // zero the datapath registers, idle only
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  alu_req_t req_i,
    output alu_rsp_t rsp_o,
    output ram_rd_t  x_rd_o,
    input  digit_t   x_rdata_i,
    output ram_rd_t  y_rd_o,
    input  digit_t   y_rdata_i,
    output ram_rd_t  mod_rd_o,
    input  digit_t   mod_rdata_i,
    output ram_wr_t  dst_wr_o
);

  localparam int unsigned ACC_W = DIGIT_W + $clog2(MAX_M) + 3;
  localparam int unsigned HALF_W = DIGIT_W / 2;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [2*DIGIT_W-1:0] product_t;

  // one word in flight
  typedef struct packed {
    logic      valid;
    logic      first;     // first word of a pass
    logic      last;      // last word of a pass
    logic      pass;      // second pass of a modular op
    logic      final_op;  // last issue of the operation
    logic      col_end;   // long multiply: last product of a column
    ram_addr_t word;      // word index written
  } slot_t;

  // OP CLASSES
  function automatic logic op_modular(alu_op_e op);
    return op inside {ALU_MODADD, ALU_MODSUB, ALU_MODDBL};
  endfunction

  function automatic logic op_reads_x(alu_op_e op);
    return !(op inside {ALU_CONST, ALU_ZERO});
  endfunction

  function automatic logic op_reads_y(alu_op_e op);
    return op inside {ALU_MODADD, ALU_MODSUB, ALU_CMP, ALU_LMUL, ALU_LADD, ALU_LSUB};
  endfunction

  function automatic logic op_writes(alu_op_e op);
    return op != ALU_CMP;
  endfunction

  // REQUEST
  // Only the op, the size and the constant are kept. The core holds the register references.
  typedef struct packed {
    alu_op_e op;
    words_t  m;
    digit_t  constant;
  } active_t;

  active_t op_q;
  logic    busy_q;
  logic    done_q;
  logic    accept;

  assign req_ready_o = !busy_q;
  assign accept = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      op_q   <= '0;
    end else begin
      if (accept) begin
        busy_q        <= 1'b1;
        op_q.op       <= req_i.op;
        op_q.m        <= req_i.m;
        op_q.constant <= req_i.constant;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end
      if (clear_i) begin
        op_q <= '0;
      end
    end
  end

  // ISSUE
  // Plain ops walk the words once (the shift walks them downwards), modular ops walk them
  // twice, and the long multiply walks the columns of the schoolbook product.
  logic    issue_q;
  words_t  count_q;
  logic    pass_q;
  words_t  mul_i_q;
  words_t  mul_j_q;
  words_t  start_i_q;
  words_t  start_j_q;
  ram_addr_t column_q;
  words_t  last_word;
  logic    pass_last;
  logic    column_end;
  logic    issue_final;
  words_t  x_word;
  words_t  y_word;
  slot_t   issue_slot;

  assign last_word  = op_q.m - words_t'(1);
  assign pass_last  = count_q == last_word;
  assign column_end = (mul_i_q == last_word) || (mul_j_q == '0);

  always_comb begin
    issue_final = 1'b0;
    x_word = count_q;
    y_word = count_q;
    if (op_q.op == ALU_LMUL) begin
      issue_final = column_end && (start_i_q == last_word);
      x_word = mul_i_q;
      y_word = mul_j_q;
    end else if (op_q.op == ALU_SHR) begin
      issue_final = pass_last;
      x_word = last_word - count_q;
    end else begin
      issue_final = pass_last && (pass_q || !op_modular(op_q.op));
    end
  end

  always_comb begin
    issue_slot = '0;
    issue_slot.valid = issue_q;
    issue_slot.first = count_q == '0;
    issue_slot.last = pass_last;
    issue_slot.pass = pass_q;
    issue_slot.final_op = issue_final;
    issue_slot.col_end = column_end;
    issue_slot.word = (op_q.op == ALU_LMUL) ? column_q : ram_addr_t'(x_word);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= 1'b0;
      count_q   <= '0;
      pass_q    <= 1'b0;
      mul_i_q   <= '0;
      mul_j_q   <= '0;
      start_i_q <= '0;
      start_j_q <= '0;
      column_q  <= '0;
    end else if (accept) begin
      issue_q   <= 1'b1;
      count_q   <= '0;
      pass_q    <= 1'b0;
      mul_i_q   <= '0;
      mul_j_q   <= '0;
      start_i_q <= '0;
      start_j_q <= '0;
      column_q  <= '0;
    end else if (issue_q) begin
      if (issue_final) begin
        issue_q <= 1'b0;
      end

      if (op_q.op != ALU_LMUL) begin
        if (pass_last) begin
          count_q <= '0;
          pass_q  <= 1'b1;
        end else begin
          count_q <= count_q + words_t'(1);
        end
      end else if (column_end) begin
        // next product: along the column, or to the start of the next column
        column_q <= column_q + ram_addr_t'(1);
        if (start_j_q != last_word) begin
          start_j_q <= start_j_q + words_t'(1);
          mul_i_q   <= start_i_q;
          mul_j_q   <= start_j_q + words_t'(1);
        end else begin
          start_i_q <= start_i_q + words_t'(1);
          mul_i_q   <= start_i_q + words_t'(1);
          mul_j_q   <= start_j_q;
        end
      end else begin
        mul_i_q <= mul_i_q + words_t'(1);
        mul_j_q <= mul_j_q - words_t'(1);
      end
    end
  end

  always_comb begin
    x_rd_o = '0;
    y_rd_o = '0;
    mod_rd_o = '0;
    x_rd_o.en = issue_q && op_reads_x(op_q.op);
    x_rd_o.addr = ram_addr_t'(x_word);
    y_rd_o.en = issue_q && op_reads_y(op_q.op);
    y_rd_o.addr = ram_addr_t'(y_word);
    mod_rd_o.en = issue_q && op_modular(op_q.op);
    mod_rd_o.addr = ram_addr_t'(count_q);
  end

  // READ DATA
  slot_t  read_slot_q;
  slot_t  exec_slot_q;
  digit_t exec_x_q;
  digit_t exec_y_q;
  digit_t exec_p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      exec_slot_q <= '0;
    end else begin
      read_slot_q <= issue_slot;
      exec_slot_q <= read_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      exec_x_q <= '0;
      exec_y_q <= '0;
      exec_p_q <= '0;
    end else if (read_slot_q.valid) begin
      exec_x_q <= x_rdata_i;
      exec_y_q <= y_rdata_i;
      exec_p_q <= mod_rdata_i;
    end
  end

  // ADD AND SUBTRACT
  // Chain 1 forms x + y or x - y, chain 2 adds or subtracts p from that. A modular op runs
  // pass 1 for the final carries only, then pass 2 writes the chosen chain word by word.
  logic   sub_first;
  logic   sub_second;
  digit_t operand_b;
  digit_t first_sum;
  digit_t second_sum;
  logic   first_carry_in;
  logic   first_carry;
  logic   second_carry_in;
  logic   second_carry;
  logic   first_carry_q;
  logic   second_carry_q;
  logic   shift_bit_q;
  logic   equal_run;
  logic   equal_run_q;
  logic   use_second_q;
  logic   use_second_next;
  digit_t exec_word;

  assign sub_first = op_q.op inside {ALU_MODSUB, ALU_CMP, ALU_LSUB};
  assign sub_second = op_q.op inside {ALU_MODADD, ALU_MODDBL};
  assign operand_b = (op_q.op == ALU_MODDBL) ? exec_x_q : exec_y_q;
  assign first_carry_in = exec_slot_q.first ? sub_first : first_carry_q;
  assign second_carry_in = exec_slot_q.first ? sub_second : second_carry_q;
  assign {first_carry, first_sum} = {1'b0, exec_x_q} + {1'b0, sub_first ? ~operand_b : operand_b}
      + {{DIGIT_W{1'b0}}, first_carry_in};
  assign {second_carry, second_sum} = {1'b0, first_sum} + {1'b0, sub_second ? ~exec_p_q : exec_p_q}
      + {{DIGIT_W{1'b0}}, second_carry_in};
  assign equal_run = (exec_slot_q.first || equal_run_q) && (exec_x_q == exec_y_q);

  // modular add keeps x + y - p unless it borrowed without a carry out of x + y
  assign use_second_next = (op_q.op == ALU_MODSUB) ? !first_carry : (first_carry || second_carry);

  always_comb begin
    unique case (op_q.op)
      ALU_MODADD, ALU_MODSUB, ALU_MODDBL: exec_word = use_second_q ? second_sum : first_sum;
      ALU_SHR: exec_word = {shift_bit_q && !exec_slot_q.first, exec_x_q[DIGIT_W-1:1]};
      ALU_CONST: exec_word = (exec_slot_q.word == '0) ? op_q.constant : '0;
      ALU_LADD, ALU_LSUB: exec_word = first_sum;
      ALU_COPY: exec_word = exec_x_q;
      default: exec_word = '0;
    endcase
  end

  // FLAGS
  logic less_q;
  logic equal_q;
  logic borrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_carry_q  <= 1'b0;
      second_carry_q <= 1'b0;
      shift_bit_q    <= 1'b0;
      equal_run_q    <= 1'b0;
      use_second_q   <= 1'b0;
      less_q         <= 1'b0;
      equal_q        <= 1'b0;
      borrow_q       <= 1'b0;
    end else if (clear_i) begin
      first_carry_q  <= 1'b0;
      second_carry_q <= 1'b0;
      shift_bit_q    <= 1'b0;
      equal_run_q    <= 1'b0;
      use_second_q   <= 1'b0;
      less_q         <= 1'b0;
      equal_q        <= 1'b0;
      borrow_q       <= 1'b0;
    end else if (accept) begin
      less_q   <= 1'b0;
      equal_q  <= 1'b0;
      borrow_q <= 1'b0;
    end else if (exec_slot_q.valid && op_q.op != ALU_LMUL) begin
      first_carry_q  <= first_carry;
      second_carry_q <= second_carry;
      shift_bit_q    <= exec_x_q[0];
      equal_run_q    <= equal_run;
      if (exec_slot_q.last && !exec_slot_q.pass) begin
        use_second_q <= use_second_next;
      end
      if (exec_slot_q.final_op) begin
        less_q   <= (op_q.op == ALU_CMP) && !first_carry;
        equal_q  <= (op_q.op == ALU_CMP) && equal_run;
        borrow_q <= (op_q.op == ALU_LSUB) ? !first_carry : (op_q.op == ALU_LADD) && first_carry;
      end
    end
  end

  // LONG MULTIPLY
  // Partial products, then the 64-bit product, then the accumulator. The accumulator keeps
  // the low and high product halves in two sums with guard bits and joins them once a column.
  slot_t     part_slot_q;
  // verilator lint_off UNUSEDSIGNAL
  // The pass fields ride along the multiply stages and are not read there.
  slot_t     prod_slot_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      tail_q;  // top word of the product still to write
  digit_t    part_ll_q;
  digit_t    part_lh_q;
  digit_t    part_hl_q;
  digit_t    part_hh_q;
  product_t  product_q;
  acc_t      acc_low_q;
  acc_t      acc_high_q;
  acc_t      low_sum;
  acc_t      high_sum;
  ram_addr_t tail_word_q;
  logic      mul_exec;

  assign mul_exec = exec_slot_q.valid && (op_q.op == ALU_LMUL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_slot_q <= '0;
      prod_slot_q <= '0;
      tail_q      <= 1'b0;
      tail_word_q <= '0;
    end else begin
      part_slot_q <= mul_exec ? exec_slot_q : '0;
      prod_slot_q <= part_slot_q;
      tail_q      <= prod_slot_q.valid && prod_slot_q.final_op;
      tail_word_q <= prod_slot_q.word + ram_addr_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      part_ll_q <= '0;
      part_lh_q <= '0;
      part_hl_q <= '0;
      part_hh_q <= '0;
      product_q <= '0;
    end else begin
      if (mul_exec) begin
        part_ll_q <= exec_x_q[HALF_W-1:0] * exec_y_q[HALF_W-1:0];
        part_lh_q <= exec_x_q[HALF_W-1:0] * exec_y_q[DIGIT_W-1:HALF_W];
        part_hl_q <= exec_x_q[DIGIT_W-1:HALF_W] * exec_y_q[HALF_W-1:0];
        part_hh_q <= exec_x_q[DIGIT_W-1:HALF_W] * exec_y_q[DIGIT_W-1:HALF_W];
      end
      if (part_slot_q.valid) begin
        product_q <= {part_hh_q, part_ll_q}
            + ({{(DIGIT_W - 1) {1'b0}}, {1'b0, part_lh_q} + {1'b0, part_hl_q}} << HALF_W);
      end
    end
  end

  assign low_sum  = acc_low_q + acc_t'(product_q[DIGIT_W-1:0]);
  assign high_sum = acc_high_q + acc_t'(product_q[2*DIGIT_W-1:DIGIT_W]);

  always_ff @(posedge clk_i) begin
    if (clear_i || accept) begin
      acc_low_q  <= '0;
      acc_high_q <= '0;
    end else if (prod_slot_q.valid) begin
      if (prod_slot_q.col_end) begin
        acc_low_q  <= high_sum + (low_sum >> DIGIT_W);
        acc_high_q <= '0;
      end else begin
        acc_low_q  <= low_sum;
        acc_high_q <= high_sum;
      end
    end
  end

  // WRITE
  ram_wr_t write_q;
  logic    exec_writes;

  assign exec_writes = exec_slot_q.valid && op_writes(
      op_q.op
  ) && (op_q.op != ALU_LMUL) && (exec_slot_q.pass || !op_modular(
      op_q.op
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      done_q  <= 1'b0;
    end else if (clear_i) begin
      write_q <= '0;
      done_q  <= 1'b0;
    end else begin
      write_q.en <= 1'b0;
      done_q <= 1'b0;
      if (exec_writes) begin
        write_q.en   <= 1'b1;
        write_q.addr <= exec_slot_q.word;
        write_q.data <= exec_word;
      end
      if (exec_slot_q.valid && exec_slot_q.final_op && op_q.op != ALU_LMUL) begin
        done_q <= 1'b1;
      end
      if (prod_slot_q.valid && prod_slot_q.col_end) begin
        write_q.en   <= 1'b1;
        write_q.addr <= prod_slot_q.word;
        write_q.data <= low_sum[DIGIT_W-1:0];
      end
      if (tail_q) begin
        write_q.en   <= 1'b1;
        write_q.addr <= tail_word_q;
        write_q.data <= acc_low_q[DIGIT_W-1:0];
        done_q       <= 1'b1;
      end
    end
  end

  assign dst_wr_o = write_q;

  always_comb begin
    rsp_o = '0;
    rsp_o.done = done_q;
    rsp_o.less = less_q;
    rsp_o.equal = equal_q;
    rsp_o.borrow = borrow_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned elapsed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= 0;
    end else if (accept) begin
      elapsed_q <= 1;
    end else if (busy_q) begin
      elapsed_q <= elapsed_q + 1;
    end
  end

  // done falls exactly on the documented cycle count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q |-> busy_q && (elapsed_q + 1 == alu_cycles(
      op_q.op, int'(op_q.m)
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.m != '0 && int'(req_i.m) <= max_words(
      CFG
  ));

  // two reads in one cycle need two RAMs
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && op_reads_x(
      req_i.op
  ) && op_reads_y(
      req_i.op
  ) |-> req_i.x.bank != req_i.y.bank);

  // a single-port destination must not be read by the same op
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && op_writes(
      req_i.op
  ) && req_i.dst.bank inside {BANK_A, BANK_B} |-> !(op_reads_x(
      req_i.op
  ) && req_i.x.bank == req_i.dst.bank) && !(op_reads_y(
      req_i.op
  ) && req_i.y.bank == req_i.dst.bank));

  // the long multiply reads x and y after early columns are written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.op == ALU_LMUL |-> req_i.dst != req_i.x && req_i.dst != req_i.y);

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_q && !req_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_wr_o.en |-> busy_q);
`endif

endmodule
