// Unit test of the ALU against the reference image from the Python model.
module tb_bnalu;
  import srg_pkg::*;
  import srg_core_pkg::*;

  localparam int unsigned MAX_CASES = 512;
  localparam int unsigned HEADER_WORDS = 4;
  localparam int unsigned RECORD_WORDS = HEADER_WORDS + 5 * MAX_M;
  localparam int unsigned IMAGE_WORDS = 1 + MAX_CASES * RECORD_WORDS;
  localparam digit_t SENTINEL = 32'hDEAD_BEEF;
  localparam int unsigned TIMEOUT_CYCLES = 20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic     clear;
  logic     req_valid;
  logic     req_ready;
  alu_req_t req;
  alu_rsp_t rsp;
  ram_rd_t  x_rd;
  ram_rd_t  y_rd;
  ram_rd_t  mod_rd;
  ram_wr_t  dst_wr;
  digit_t   x_rdata;
  digit_t   y_rdata;
  digit_t   mod_rdata;

  srg_bnalu #(
      .CFG      (SRG_DEFAULT_CFG),
      .alu_req_t(alu_req_t),
      .alu_rsp_t(alu_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_o      (rsp),
      .x_rd_o     (x_rd),
      .x_rdata_i  (x_rdata),
      .y_rd_o     (y_rd),
      .y_rdata_i  (y_rdata),
      .mod_rd_o   (mod_rd),
      .mod_rdata_i(mod_rdata),
      .dst_wr_o   (dst_wr)
  );

  // RAM MODELS
  digit_t          x_mem         [  MAX_M];
  digit_t          y_mem         [  MAX_M];
  digit_t          p_mem         [  MAX_M];
  digit_t          dst_mem       [2*MAX_M];
  int unsigned     m_now;
  int unsigned     out_words_now;
  int unsigned     errors = 0;
  int unsigned     writes_seen;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    x_rdata <= x_rd.en ? x_mem[x_rd.addr[6:0]] : SENTINEL;
    y_rdata <= y_rd.en ? y_mem[y_rd.addr[6:0]] : SENTINEL;
    mod_rdata <= mod_rd.en ? p_mem[mod_rd.addr[6:0]] : SENTINEL;
    if (rst_n) begin
      if ((x_rd.en && x_rd.addr >= m_now) || (y_rd.en && y_rd.addr >= m_now)
          || (mod_rd.en && mod_rd.addr >= m_now)) begin
        $error("read past word %0d", m_now);
        errors <= errors + 1;
      end
      if (dst_wr.en) begin
        if (dst_wr.addr >= out_words_now) begin
          $error("write to word %0d of %0d", dst_wr.addr, out_words_now);
          errors <= errors + 1;
        end else begin
          dst_mem[dst_wr.addr[7:0]] <= dst_wr.data;
        end
        writes_seen <= writes_seen + 1;
      end
    end
  end

  // STIMULUS
  digit_t          image                 [IMAGE_WORDS];
  string           path;
  int unsigned     cases;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  longint unsigned start_cycle;
  int unsigned     used;
  int unsigned     lmul_cycles_128 = 0;
  int unsigned     modadd_cycles_128 = 0;

  task automatic run_case(int unsigned index);
    int unsigned base;
    int unsigned expected_flags;
    int unsigned case_errors;
    alu_op_e     op;
    base = 1 + index * RECORD_WORDS;
    op = alu_op_e'(image[base][3:0]);
    m_now = image[base+1];
    expected_flags = image[base+3][2:0];
    out_words_now = image[base+3] >> 8;
    for (int i = 0; i < MAX_M; i++) begin
      x_mem[i] = image[base+HEADER_WORDS+i];
      y_mem[i] = image[base+HEADER_WORDS+MAX_M+i];
      p_mem[i] = image[base+HEADER_WORDS+2*MAX_M+i];
    end
    for (int i = 0; i < 2 * MAX_M; i++) dst_mem[i] = SENTINEL;
    writes_seen = 0;

    repeat ($urandom_range(0, 3)) @(negedge clk);
    req = '0;
    req.op = op;
    req.m = words_t'(m_now);
    req.mod_sel = 1'b0;
    req.x = '{bank: BANK_A, index: 3'd1, base: '0};
    req.y = '{bank: BANK_B, index: 3'd2, base: '0};
    req.dst = '{bank: BANK_C, index: 3'd0, base: '0};
    req.constant = image[base+2];
    req_valid = 1'b1;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
    while (!rsp.done) @(posedge clk);
    used = int'(cycle - start_cycle) + 1;
    @(negedge clk);

    case_errors = 0;
    if (used != alu_cycles(op, m_now)) begin
      $error("case %0d %s m=%0d: %0d cycles, formula gives %0d", index, op.name(), m_now, used,
             alu_cycles(op, m_now));
      case_errors++;
    end
    if (writes_seen != out_words_now) begin
      $error("case %0d %s m=%0d: %0d writes, expected %0d", index, op.name(), m_now, writes_seen,
             out_words_now);
      case_errors++;
    end
    for (int i = 0; i < 2 * MAX_M; i++) begin
      digit_t expected;
      expected = (i < out_words_now) ? image[base+HEADER_WORDS+3*MAX_M+i] : SENTINEL;
      if (dst_mem[i] !== expected) begin
        if (case_errors < 4)
          $error(
              "case %0d %s m=%0d word %0d: %08h, expected %08h",
              index,
              op.name(),
              m_now,
              i,
              dst_mem[i],
              expected
          );
        case_errors++;
      end
    end
    if ((op == ALU_CMP) && ({rsp.equal, rsp.less} != expected_flags[1:0])) begin
      $error("case %0d CMP m=%0d: less %0b equal %0b, expected flags %03b", index, m_now, rsp.less,
             rsp.equal, expected_flags);
      case_errors++;
    end
    if ((op inside {ALU_LADD, ALU_LSUB}) && (rsp.borrow != expected_flags[2])) begin
      $error("case %0d %s m=%0d: borrow %0b, expected %0b", index, op.name(), m_now, rsp.borrow,
             expected_flags[2]);
      case_errors++;
    end
    if (m_now == MAX_M && op == ALU_LMUL) lmul_cycles_128 = used;
    if (m_now == MAX_M && op == ALU_MODADD) modadd_cycles_128 = used;
    if (case_errors != 0) failed++;
    else passed++;
  endtask

  initial begin
    clear = 1'b0;
    req_valid = 1'b0;
    req = '0;
    m_now = MAX_M;
    out_words_now = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    for (int i = 0; i < IMAGE_WORDS; i++) image[i] = '0;
    $readmemh(path, image);
    cases = image[0];
    if (cases == 0 || cases > MAX_CASES) $fatal(1, "bad case count %0d in %s", cases, path);
    $urandom(1);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned index = 0; index < cases; index++) begin
      run_case(index);
      // scrub between some cases, the flags must read zero afterwards
      if (index % 7 == 3) begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        if (rsp.less || rsp.equal || rsp.borrow) begin
          $error("flags survive the clear");
          failed++;
        end
      end
    end

    $display("bnalu: LMUL m=128 %0d cycles, MODADD m=128 %0d cycles", lmul_cycles_128,
             modadd_cycles_128);
    $display("bnalu: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0 || passed != cases) $fatal(1, "bnalu test failed");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "timeout");
  end

endmodule
