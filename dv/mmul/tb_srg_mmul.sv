`ifndef TB_NUM_PE
`define TB_NUM_PE 8
`endif

module tb_srg_mmul;

  import srg_pkg::*;
  import srg_core_pkg::*;

  // CONFIGURATION
  localparam int unsigned NUM_PE = `TB_NUM_PE;

  function automatic srg_cfg_t tb_cfg();
    srg_cfg_t cfg = SRG_DEFAULT_CFG;
    cfg.num_pe = NUM_PE;
    return cfg;
  endfunction

  localparam srg_cfg_t CFG = tb_cfg();
  localparam int M = int'(max_words(CFG));  // register pitch in every RAM
  localparam int W = 128;  // model array size
  localparam int ERROR_LIMIT = 20;
  localparam int DUMP_LIMIT = 4;  // failures printed with full operands

  typedef int unsigned big_t[W];

  // REFERENCE MODEL
  import "DPI-C" function int srg_mont_mul(output int unsigned c[W], input int unsigned a[W],
                                           input int unsigned b[W], input int unsigned p[W],
                                           input int m);
  import "DPI-C" function int srg_mod_reduce(output int unsigned r[W], input int unsigned a[W],
                                             input int na, input int unsigned p[W],
                                             input int m);
  import "DPI-C" function int srg_bn_cmp(input int unsigned a[W], input int unsigned b[W],
                                         input int n);
  import "DPI-C" function int unsigned srg_bn_add(output int unsigned r[W],
                                                  input int unsigned a[W],
                                                  input int unsigned b[W], input int n);
  import "DPI-C" function int unsigned srg_bn_sub(output int unsigned r[W],
                                                  input int unsigned a[W],
                                                  input int unsigned b[W], input int n);

  // DUT
  logic       clk_i = 1'b0;
  logic       rst_ni = 1'b0;
  logic       req_valid_i = 1'b0;
  logic       req_ready_o;
  mmul_req_t  req_i = '0;
  mmul_rsp_t  rsp_o;
  ram_rd_t    mod_rd_o;
  digit_t     mod_rdata_i;
  ram_rd_t    b_rd_o;
  digit_t     b_rdata_i;
  ram_rd_t    a_rd_o;
  digit_t     a_rdata_i;
  ram_wr_t    fb_wr_o;
  ram_rd_t    fb_rd_o;
  digit_t     fb_rdata_i;
  ram_wr_t    res_c_wr_o;
  ram_wr_t    res_d_wr_o;

  always #5 clk_i = ~clk_i;

  srg_mmul #(
    .CFG       (CFG),
    .mmul_req_t(mmul_req_t),
    .mmul_rsp_t(mmul_rsp_t)
  ) dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req_i),
    .rsp_o      (rsp_o),
    .mod_rd_o   (mod_rd_o),
    .mod_rdata_i(mod_rdata_i),
    .b_rd_o     (b_rd_o),
    .b_rdata_i  (b_rdata_i),
    .a_rd_o     (a_rd_o),
    .a_rdata_i  (a_rdata_i),
    .fb_wr_o    (fb_wr_o),
    .fb_rd_o    (fb_rd_o),
    .fb_rdata_i (fb_rdata_i),
    .res_c_wr_o (res_c_wr_o),
    .res_d_wr_o (res_d_wr_o)
  );

  // CORE RAMS
  // Backdoor loads from the stimulus and port writes from the monitor share these arrays.
  logic [31:0] mod_mem [2*M];
  logic [31:0] opnd_mem[2][8*M];  // banks A and B, single-port
  logic [31:0] res_mem [2][4*M];  // banks C and D, one read and one write port each
  bit          written [2][W];    // result words of the product in flight, per bank

  function automatic int bank_depth(bank_e bank);
    return (bank == BANK_A || bank == BANK_B) ? 8 * M : 4 * M;
  endfunction

  function automatic logic [31:0] mem_read(bank_e bank, int addr);
    case (bank)
      BANK_A:  return opnd_mem[0][addr];
      BANK_B:  return opnd_mem[1][addr];
      BANK_C:  return res_mem[0][addr];
      default: return res_mem[1][addr];
    endcase
  endfunction

  function automatic void mem_write(bank_e bank, int addr, logic [31:0] data);
    case (bank)
      BANK_A:  opnd_mem[0][addr] = data;
      BANK_B:  opnd_mem[1][addr] = data;
      BANK_C:  res_mem[0][addr] = data;
      default: res_mem[1][addr] = data;
    endcase
  endfunction

  function automatic int reg_start(reg_ref_t r);
    return int'(r.index) * M + int'(r.base);
  endfunction

  function automatic void put_reg(reg_ref_t r, int m, big_t value);
    for (int i = 0; i < m; i++) mem_write(r.bank, reg_start(r) + i, value[i]);
  endfunction

  function automatic big_t get_reg(reg_ref_t r, int m);
    big_t value = '{default: 0};
    for (int i = 0; i < m; i++) value[i] = mem_read(r.bank, reg_start(r) + i);
    return value;
  endfunction

  function automatic void put_modulus(bit slot, int m, big_t value);
    for (int i = 0; i < M; i++) mod_mem[int'(slot) * M + i] = (i < m) ? value[i] : $urandom;
  endfunction

  function automatic big_t get_modulus(bit slot, int m);
    big_t value = '{default: 0};
    for (int i = 0; i < m; i++) value[i] = mod_mem[int'(slot) * M + i];
    return value;
  endfunction

  // REPORTING
  int errors = 0;
  int checks = 0;
  int dumps = 0;
  longint cycle = 0;

  function automatic string hex(big_t value, int m);
    string text = "0x";
    for (int i = m - 1; i >= 0; i--) text = {text, $sformatf("%08x", value[i])};
    return text;
  endfunction

  function automatic string reg_name(reg_ref_t r);
    if (r.base == 0) return $sformatf("%s%0d", r.bank.name(), r.index);
    return $sformatf("%s%0d+%0d", r.bank.name(), r.index, r.base);
  endfunction

  function automatic string req_text(mmul_req_t req);
    return $sformatf("%s m=%0d slot=%0d a=%s b=%s fb=%s dst=%0d NUM_PE=%0d", req.op.name(),
                     req.m, req.mod_sel, reg_name(req.a_src), reg_name(req.b_src),
                     reg_name(req.fb_reg), req.dst, NUM_PE);
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "mmul: too many errors");
  endfunction

  // MONITOR
  // The request in flight maps each logical port onto a physical RAM port the way the core does.
  typedef enum int {
    PORT_MOD,
    PORT_A,
    PORT_B,
    PORT_C_RD,
    PORT_C_WR,
    PORT_D_RD,
    PORT_D_WR,
    PORT_COUNT
  } port_e;

  bit        busy = 1'b0;
  mmul_req_t cur_req;
  longint    accept_cycle;
  int        accept_count = 0;
  int        done_count = 0;
  int        aborted_count = 0;
  bit        last_sel_d;
  big_t      expected;
  big_t      operand_a;
  big_t      operand_b;
  big_t      modulus;
  bit        q_valid = 1'b0;  // a QINIT ran since reset or clear
  bit        q_slot;
  big_t      q_modulus;

  // COVER POINTS
  typedef enum int {
    COV_ABOVE_P,
    COV_SHORT_MODULUS,
    COV_P_THREE,
    COV_LOW_ONES,
    COV_ZERO,
    COV_P_MINUS_1,
    COV_IN_PLACE_A,
    COV_IN_PLACE_B,
    COV_SQR_RESULT_BANK,
    COV_OFFSET_REG,
    COV_SEL_C,
    COV_SEL_D,
    COV_PRESENTED_BUSY,
    COV_ACCEPT_AT_DONE,
    COV_RESET_MID,
    COV_CLEAR,
    COV_COUNT
  } cover_e;

  int covered[COV_COUNT];
  int fb_top_word = 0;  // feedback accesses to word m, counted but not required

  function automatic bit low_word_ones(big_t p);
    return p[0] == '1;
  endfunction

  // products per m: cycle counts seen, index 0 for MUL and 1 for SQR
  int cycles_min[2][M+1];
  int cycles_max[2][M+1];
  int products[2][M+1];

  function automatic port_e read_port(bank_e bank);
    case (bank)
      BANK_A:  return PORT_A;
      BANK_B:  return PORT_B;
      BANK_C:  return PORT_C_RD;
      default: return PORT_D_RD;
    endcase
  endfunction

  function automatic port_e write_port(bank_e bank);
    return (bank == BANK_C) ? PORT_C_WR : PORT_D_WR;
  endfunction

  function automatic int watchdog_limit(int m);
    return 8 * (m + 8) * ((m + int'(NUM_PE) - 1) / int'(NUM_PE) + 2) + 500;
  endfunction

  // one logical access: port use, bounds, and the physical address
  function automatic int map_access(string name, reg_ref_t r, int addr, int limit,
                                    ref int uses[PORT_COUNT], input port_e port);
    int physical = reg_start(r) + addr;
    uses[port]++;
    if (addr >= limit) fail($sformatf("%s address %0d beyond word %0d", name, addr, limit - 1));
    if (physical >= bank_depth(r.bank)) begin
      fail($sformatf("%s address %0d leaves bank %s", name, physical, r.bank.name()));
      return -1;
    end
    return physical;
  endfunction

  function automatic bit is_x(logic value);
    return $isunknown(value);
  endfunction

  function automatic reg_ref_t result_ref(bank_e bank, logic [1:0] index);
    reg_ref_t r = '0;
    r.bank = bank;
    r.index = {1'b0, index};
    return r;
  endfunction

  function automatic void check_result(mmul_req_t req, bit sel_d);
    big_t seen;
    int   missing = 0;
    int   bank = sel_d ? 1 : 0;
    reg_ref_t dst_ref;
    dst_ref = result_ref(sel_d ? BANK_D : BANK_C, req.dst);
    seen = get_reg(dst_ref, req.m);
    for (int i = 0; i < req.m; i++) if (!written[bank][i]) missing++;
    checks++;
    if (missing != 0 || srg_bn_cmp(seen, expected, req.m) != 0) begin
      fail($sformatf("%s: wrong result in %s (%0d words not written)", req_text(req),
                     reg_name(dst_ref), missing));
      if (dumps < DUMP_LIMIT) begin
        dumps++;
        $display("  p        = %s", hex(modulus, req.m));
        $display("  a        = %s", hex(operand_a, req.m));
        $display("  b        = %s", hex(operand_b, req.m));
        $display("  expected = %s", hex(expected, req.m));
        $display("  seen     = %s", hex(seen, req.m));
      end
    end
  endfunction

  function automatic void record_cycles(mmul_req_t req, int cycles);
    int op = (req.op == MMUL_SQR) ? 1 : 0;
    int m = int'(req.m);
    if (products[op][m] == 0 || cycles < cycles_min[op][m]) cycles_min[op][m] = cycles;
    if (products[op][m] == 0 || cycles > cycles_max[op][m]) cycles_max[op][m] = cycles;
    products[op][m]++;
`ifdef SRG_HAVE_MMUL_CYCLES
    if (cycles != int'(mmul_cycles(m, NUM_PE))) begin
      fail($sformatf("%s: took %0d cycles, expected %0d", req_text(req), cycles,
                     mmul_cycles(m, NUM_PE)));
    end
`endif
  endfunction

  function automatic bit either_equals(big_t value, int m);
    return srg_bn_cmp(operand_a, value, m) == 0 || srg_bn_cmp(operand_b, value, m) == 0;
  endfunction

  function automatic void sample_operands(mmul_req_t req);
    int   m = int'(req.m);
    big_t zero = '{default: 0};
    big_t p_minus_1;
    void'(srg_bn_sub(p_minus_1, modulus, small_value(1), m));
    if (srg_bn_cmp(operand_a, modulus, m) >= 0 || srg_bn_cmp(operand_b, modulus, m) >= 0) begin
      covered[COV_ABOVE_P]++;
    end
    if (m > 1 && modulus[m-1] == 0) covered[COV_SHORT_MODULUS]++;
    if (srg_bn_cmp(modulus, small_value(3), m) == 0) covered[COV_P_THREE]++;
    if (m > 1 && low_word_ones(modulus)) covered[COV_LOW_ONES]++;
    if (either_equals(zero, m)) covered[COV_ZERO]++;
    if (either_equals(p_minus_1, m)) covered[COV_P_MINUS_1]++;
    if (req.op == MMUL_MUL && req.a_src.base == 0 && req.a_src.index == {1'b0, req.dst}) begin
      covered[COV_IN_PLACE_A]++;
    end
    if (req.op == MMUL_SQR && req.b_src.bank inside {BANK_C, BANK_D}) begin
      covered[COV_SQR_RESULT_BANK]++;
      if (req.b_src.base == 0 && req.b_src.index == {1'b0, req.dst}) covered[COV_IN_PLACE_B]++;
    end
    if (req.b_src.base != 0) covered[COV_OFFSET_REG]++;
  endfunction

  function automatic void check_control_cycles(mmul_req_t req, int cycles);
`ifdef SRG_HAVE_MMUL_CYCLES
    int expected_cycles = (req.op == MMUL_QINIT) ? 12 : 3;
    if (cycles != expected_cycles) begin
      fail($sformatf("%s: took %0d cycles, expected %0d", req_text(req), cycles, expected_cycles));
    end
`endif
  endfunction

  // snapshot of the operands at acceptance
  function automatic void start_request(mmul_req_t req);
    cur_req = req;
    accept_cycle = cycle;
    accept_count++;
    foreach (written[b, i]) written[b][i] = 1'b0;

    if (req.m < 1 || int'(req.m) > M) fail($sformatf("stimulus: m = %0d", req.m));
    case (req.op)
      MMUL_QINIT: begin
        q_valid = 1'b1;
        q_slot = req.mod_sel;
        q_modulus = get_modulus(req.mod_sel, req.m);
      end
      MMUL_CLEAR: q_valid = 1'b0;
      default: begin
        modulus = get_modulus(req.mod_sel, req.m);
        operand_b = get_reg(req.b_src, req.m);
        operand_a = (req.op == MMUL_SQR) ? operand_b : get_reg(req.a_src, req.m);
        if (!q_valid || q_slot != req.mod_sel || q_modulus[0] != modulus[0]) begin
          fail($sformatf("stimulus: %s without QINIT on its modulus", req_text(req)));
        end
        if (srg_bn_cmp(operand_a, modulus, req.m) >= 0 && srg_bn_cmp(operand_b, modulus, req.m) >= 0) begin
          fail($sformatf("stimulus: %s with both operands at or above p", req_text(req)));
        end
        void'(srg_mont_mul(expected, operand_a, operand_b, modulus, req.m));
        sample_operands(req);
      end
    endcase
    if (req.op == MMUL_CLEAR) covered[COV_CLEAR]++;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : monitor
    if (!rst_ni) begin
      if (busy) begin
        aborted_count++;
        if (cur_req.op inside {MMUL_MUL, MMUL_SQR}) covered[COV_RESET_MID]++;
      end
      busy = 1'b0;
      q_valid = 1'b0;
      mod_rdata_i <= $urandom;
      a_rdata_i <= $urandom;
      b_rdata_i <= $urandom;
      fb_rdata_i <= $urandom;
    end else begin
      int        uses[PORT_COUNT];
      bit        accept_now;
      bit        done_now;
      bit        active;
      mmul_req_t rd_req;
      mmul_req_t wr_req;
      reg_ref_t  fb_ref;
      reg_ref_t  c_ref;
      reg_ref_t  d_ref;
      int        mod_addr;
      int        a_addr;
      int        b_addr;
      int        fb_rd_addr;
      int        fb_wr_addr;
      int        c_addr;
      int        d_addr;
      port_e     b_port;
      port_e     fb_port;
      int        cycles;

      cycle++;
      foreach (uses[i]) uses[i] = 0;

      if (is_x(req_ready_o) || is_x(rsp_o.done)) fail("req_ready_o or rsp_o.done unknown");
      if (is_x(mod_rd_o.en) || is_x(a_rd_o.en) || is_x(b_rd_o.en) || is_x(fb_rd_o.en) ||
          is_x(fb_wr_o.en) || is_x(res_c_wr_o.en) || is_x(res_d_wr_o.en)) begin
        fail("RAM port enable unknown");
      end
      if ((mod_rd_o.en && $isunknown(mod_rd_o.addr)) || (a_rd_o.en && $isunknown(a_rd_o.addr)) ||
          (b_rd_o.en && $isunknown(b_rd_o.addr)) || (fb_rd_o.en && $isunknown(fb_rd_o.addr)) ||
          (fb_wr_o.en && $isunknown(fb_wr_o)) || (res_c_wr_o.en && $isunknown(res_c_wr_o)) ||
          (res_d_wr_o.en && $isunknown(res_d_wr_o))) begin
        fail("RAM port address or write data unknown");
      end

      accept_now = req_valid_i && req_ready_o === 1'b1;
      done_now = rsp_o.done === 1'b1;
      active = busy || accept_now;

      // Reads in the accepting cycle belong to the new request, writes in the done cycle
      // to the one that ends.
      rd_req = accept_now ? req_i : cur_req;
      wr_req = busy ? cur_req : req_i;

      // PORT RULES
      if (!active && (mod_rd_o.en || a_rd_o.en || b_rd_o.en || fb_rd_o.en || fb_wr_o.en ||
                      res_c_wr_o.en || res_d_wr_o.en)) begin
        fail("RAM port access with no request in flight");
      end
      if (fb_wr_o.en && (res_c_wr_o.en || res_d_wr_o.en)) begin
        fail($sformatf("%s: fb write in a cycle with a result write", req_text(wr_req)));
      end
      if (active && (rd_req.op == MMUL_QINIT || rd_req.op == MMUL_CLEAR) &&
          (a_rd_o.en || b_rd_o.en || fb_rd_o.en)) begin
        fail($sformatf("%s: operand read", req_text(rd_req)));
      end
      if (active && (wr_req.op == MMUL_QINIT || wr_req.op == MMUL_CLEAR) &&
          (fb_wr_o.en || res_c_wr_o.en || res_d_wr_o.en)) begin
        fail($sformatf("%s: RAM write", req_text(wr_req)));
      end
      if (active && rd_req.op == MMUL_SQR && a_rd_o.en) begin
        fail($sformatf("%s: a_rd_o used by a squaring", req_text(rd_req)));
      end

      // READ PORTS
      mod_addr = -1;
      a_addr = -1;
      b_addr = -1;
      fb_rd_addr = -1;
      b_port = read_port(rd_req.b_src.bank);
      fb_port = read_port(rd_req.fb_reg.bank);
      if (active && mod_rd_o.en) begin
        uses[PORT_MOD]++;
        mod_addr = int'(mod_rd_o.addr);
        if (mod_addr >= int'(rd_req.m)) fail($sformatf("%s: mod_rd_o address %0d", req_text(rd_req), mod_addr));
        mod_addr += int'(rd_req.mod_sel) * M;
      end
      if (active && a_rd_o.en) begin
        a_addr = map_access("a_rd_o", rd_req.a_src, int'(a_rd_o.addr), int'(rd_req.m), uses,
                            read_port(rd_req.a_src.bank));
      end
      if (active && b_rd_o.en) begin
        b_addr = map_access("b_rd_o", rd_req.b_src, int'(b_rd_o.addr), int'(rd_req.m), uses,
                            b_port);
      end
      if (active && fb_rd_o.en) begin
        fb_rd_addr = map_access("fb_rd_o", rd_req.fb_reg, int'(fb_rd_o.addr), int'(rd_req.m) + 1,
                                uses, fb_port);
      end

      // WRITE PORTS
      fb_wr_addr = -1;
      c_addr = -1;
      d_addr = -1;
      fb_ref = wr_req.fb_reg;
      c_ref = result_ref(BANK_C, wr_req.dst);
      d_ref = result_ref(BANK_D, wr_req.dst);
      if (active && ((fb_wr_o.en && int'(fb_wr_o.addr) == int'(wr_req.m)) ||
                     (fb_rd_o.en && int'(fb_rd_o.addr) == int'(rd_req.m)))) begin
        fb_top_word++;
      end
      if (active && fb_wr_o.en) begin
        fb_wr_addr = map_access("fb_wr_o", fb_ref, int'(fb_wr_o.addr), int'(wr_req.m) + 1, uses,
                                write_port(fb_ref.bank));
      end
      if (active && res_c_wr_o.en) begin
        c_addr = map_access("res_c_wr_o", c_ref, int'(res_c_wr_o.addr), int'(wr_req.m), uses,
                            PORT_C_WR);
      end
      if (active && res_d_wr_o.en) begin
        d_addr = map_access("res_d_wr_o", d_ref, int'(res_d_wr_o.addr), int'(wr_req.m), uses,
                            PORT_D_WR);
      end

      for (int port = 0; port < int'(PORT_COUNT); port++) begin
        if (uses[port] > 1) begin
          port_e name;
          name = port_e'(port);
          fail($sformatf("%s: %0d accesses on RAM port %s in one cycle", req_text(rd_req),
                         uses[port], name.name()));
        end
      end

      // The 1R1W banks are not asked to resolve a read and a write of one word.
      if (a_addr >= 0 && rd_req.a_src.bank inside {BANK_C, BANK_D}) begin
        if ((rd_req.a_src.bank == BANK_C && a_addr == c_addr) ||
            (rd_req.a_src.bank == BANK_D && a_addr == d_addr) ||
            (rd_req.a_src.bank == fb_ref.bank && a_addr == fb_wr_addr)) begin
          fail($sformatf("%s: a_rd_o reads a word written in the same cycle", req_text(rd_req)));
        end
      end
      if (b_addr >= 0 && rd_req.b_src.bank inside {BANK_C, BANK_D}) begin
        if ((rd_req.b_src.bank == BANK_C && b_addr == c_addr) ||
            (rd_req.b_src.bank == BANK_D && b_addr == d_addr) ||
            (rd_req.b_src.bank == fb_ref.bank && b_addr == fb_wr_addr)) begin
          fail($sformatf("%s: b_rd_o reads a word written in the same cycle", req_text(rd_req)));
        end
      end
      if (fb_rd_addr >= 0) begin
        if ((rd_req.fb_reg.bank == BANK_C && fb_rd_addr == c_addr) ||
            (rd_req.fb_reg.bank == BANK_D && fb_rd_addr == d_addr) ||
            (rd_req.fb_reg.bank == fb_ref.bank && fb_rd_addr == fb_wr_addr)) begin
          fail($sformatf("%s: fb_rd_o reads a word written in the same cycle", req_text(rd_req)));
        end
      end

      // Read data follows one cycle later, and is random on a cycle without a read.
      mod_rdata_i <= (mod_addr >= 0) ? mod_mem[mod_addr] : $urandom;
      a_rdata_i <= (a_addr >= 0) ? mem_read(rd_req.a_src.bank, a_addr) : $urandom;
      b_rdata_i <= (b_addr >= 0) ? mem_read(rd_req.b_src.bank, b_addr) : $urandom;
      fb_rdata_i <= (fb_rd_addr >= 0) ? mem_read(rd_req.fb_reg.bank, fb_rd_addr) : $urandom;

      if (fb_wr_addr >= 0) mem_write(fb_ref.bank, fb_wr_addr, fb_wr_o.data);
      if (c_addr >= 0) begin
        mem_write(BANK_C, c_addr, res_c_wr_o.data);
        if (int'(res_c_wr_o.addr) < W) written[0][res_c_wr_o.addr] = 1'b1;
      end
      if (d_addr >= 0) begin
        mem_write(BANK_D, d_addr, res_d_wr_o.data);
        if (int'(res_d_wr_o.addr) < W) written[1][res_d_wr_o.addr] = 1'b1;
      end

      // COMPLETION
      if (done_now && !busy) fail("rsp_o.done with no request in flight");
      if (done_now && busy) begin
        cycles = int'(cycle - accept_cycle) + 1;
        done_count++;
        busy = 1'b0;
        last_sel_d = rsp_o.sel_d;
        if (cur_req.op inside {MMUL_MUL, MMUL_SQR}) covered[rsp_o.sel_d ? COV_SEL_D : COV_SEL_C]++;
        if (accept_now) covered[COV_ACCEPT_AT_DONE]++;
        if (cur_req.op inside {MMUL_MUL, MMUL_SQR}) begin
          check_result(cur_req, rsp_o.sel_d);
          record_cycles(cur_req, cycles);
        end else begin
          check_control_cycles(cur_req, cycles);
        end
      end
      if (busy && cycle - accept_cycle > longint'(watchdog_limit(int'(cur_req.m)))) begin
        $fatal(1, "mmul: %s: no done after %0d cycles", req_text(cur_req), cycle - accept_cycle);
      end

      // ACCEPTANCE
      if (accept_now) begin
        if (busy) fail($sformatf("%s: accepted while %s is busy", req_text(req_i), req_text(cur_req)));
        busy = 1'b1;
        start_request(req_i);
      end
    end
  end

  // STIMULUS HELPERS
  function automatic big_t random_words(int m);
    big_t value = '{default: 0};
    for (int i = 0; i < m; i++) value[i] = $urandom;
    return value;
  endfunction

  function automatic big_t small_value(int unsigned word);
    big_t value = '{default: 0};
    value[0] = word;
    return value;
  endfunction

  typedef enum int {
    MOD_RANDOM,
    MOD_TOP_BIT,
    MOD_SHORT,
    MOD_THREE,
    MOD_LOW_ONES,
    MOD_ALL_ONES
  } modulus_kind_e;

  function automatic big_t make_modulus(int m, modulus_kind_e kind);
    big_t p = random_words(m);
    int   bits;
    case (kind)
      MOD_TOP_BIT: p[m-1][31] = 1'b1;
      MOD_SHORT: begin
        // a modulus of fewer significant words than the declared length
        bits = (m == 1) ? 2 + $urandom_range(29) : 2 + $urandom_range(32 * (m - 1) - 2);
        for (int i = 0; i < m; i++) begin
          if (32 * i >= bits) p[i] = 0;
          else if (32 * i + 32 > bits) p[i] = p[i] & ((32'd1 << (bits - 32 * i)) - 1);
        end
        p[(bits - 1) / 32][(bits - 1) % 32] = 1'b1;
      end
      MOD_THREE: p = small_value(3);
      MOD_LOW_ONES: begin
        int ones = 1 + $urandom_range(m - 1);
        for (int i = 0; i < ones; i++) p[i] = '1;
      end
      MOD_ALL_ONES: for (int i = 0; i < m; i++) p[i] = '1;
      default: ;
    endcase
    if (kind != MOD_SHORT && kind != MOD_THREE && p[m-1] == 0) p[m-1] = 1;
    p[0][0] = 1'b1;
    if (m == 1 && p[0] == 1) p[0] = 3;
    return p;
  endfunction

  typedef enum int {
    VAL_RANDOM,
    VAL_ZERO,
    VAL_ONE,
    VAL_P_MINUS_1,
    VAL_ABOVE
  } value_kind_e;

  // VAL_ABOVE gives a value in [p, 2^32m)
  function automatic big_t make_value(big_t p, int m, value_kind_e kind);
    big_t value;
    big_t span;
    big_t zero = '{default: 0};
    case (kind)
      VAL_ZERO: value = zero;
      VAL_ONE: value = small_value(1);
      VAL_P_MINUS_1: void'(srg_bn_sub(value, p, small_value(1), m));
      VAL_ABOVE: begin
        void'(srg_bn_sub(span, zero, p, m));
        void'(srg_mod_reduce(value, random_words(m), m, span, m));
        void'(srg_bn_add(value, value, p, m));
        if ($urandom_range(7) == 0) value = p;
      end
      default: void'(srg_mod_reduce(value, random_words(m), m, p, m));
    endcase
    return value;
  endfunction

  function automatic value_kind_e below_kind();
    case ($urandom_range(9))
      0: return VAL_ZERO;
      1: return VAL_ONE;
      2: return VAL_P_MINUS_1;
      default: return VAL_RANDOM;
    endcase
  endfunction

  function automatic reg_ref_t make_ref(bank_e bank, int index, int base = 0);
    reg_ref_t r = '0;
    r.bank = bank;
    r.index = 3'(index);
    r.base = ram_addr_t'(base);
    return r;
  endfunction

  function automatic bank_e other_result_bank(bank_e bank);
    return (bank == BANK_C) ? BANK_D : BANK_C;
  endfunction

  // words [start, start + length) of one bank
  typedef struct {
    bank_e bank;
    int    start;
    int    length;
  } span_t;

  function automatic span_t span_of(reg_ref_t r, int length);
    span_t span;
    span.bank = r.bank;
    span.start = reg_start(r);
    span.length = length;
    return span;
  endfunction

  function automatic bit overlap(span_t x, span_t y);
    return x.bank == y.bank && x.start < y.start + y.length && y.start < x.start + x.length;
  endfunction

  // feedback register in the given bank, clear of dst and of the bank end (it uses word m)
  function automatic reg_ref_t pick_feedback(bank_e bank, int dst, int m);
    reg_ref_t r;
    do begin
      r = make_ref(bank, $urandom_range(RES_REGS - 1));
    end while (overlap(span_of(r, m + 1), span_of(result_ref(bank, 2'(dst)), m)) ||
               reg_start(r) + m + 1 > bank_depth(bank));
    return r;
  endfunction

  // DRIVER
  task automatic send(mmul_req_t req);
    int accepted = accept_count;
    int waited = 0;
    req_i = req;
    req_valid_i = 1'b1;
    if (busy) covered[COV_PRESENTED_BUSY]++;
    do begin
      @(negedge clk_i);
      if (!busy) waited++;
      if (waited > 200) $fatal(1, "mmul: %s never accepted", req_text(req));
    end while (accept_count == accepted);
    req_valid_i = 1'b0;
    req_i = mmul_req_t'($urandom);
  endtask

  task automatic wait_idle();
    while (busy) @(negedge clk_i);
  endtask

  task automatic gap(int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  task automatic random_gap();
    case ($urandom_range(3))
      0: ;
      1: gap(1);
      default: gap($urandom_range(5));
    endcase
  endtask

  task automatic run(mmul_req_t req);
    send(req);
    wait_idle();
  endtask

  function automatic mmul_req_t control_req(mmul_op_e op, int m, bit slot);
    mmul_req_t req = mmul_req_t'($urandom);
    req.op = op;
    req.m = words_t'(m);
    req.mod_sel = slot;
    return req;
  endfunction

  task automatic new_modulus(bit slot, int m, big_t p);
    put_modulus(slot, m, p);
    random_gap();
    run(control_req(MMUL_QINIT, m, slot));
  endtask

  // words that the request in flight may still read or write
  function automatic bit in_use(reg_ref_t r, int m);
    span_t span = span_of(r, m);
    int    cur_m = int'(cur_req.m);
    if (!busy || !(cur_req.op inside {MMUL_MUL, MMUL_SQR})) return 1'b0;
    if (cur_req.op == MMUL_MUL && overlap(span, span_of(cur_req.a_src, cur_m))) return 1'b1;
    return overlap(span, span_of(cur_req.b_src, cur_m)) ||
           overlap(span, span_of(cur_req.fb_reg, cur_m + 1)) ||
           overlap(span, span_of(result_ref(BANK_C, cur_req.dst), cur_m)) ||
           overlap(span, span_of(result_ref(BANK_D, cur_req.dst), cur_m));
  endfunction

  // Operand registers sometimes sit at an offset, as packed window table entries do.
  function automatic reg_ref_t pick_source(bit result_bank, int m);
    reg_ref_t r;
    do begin
      if (result_bank) begin
        r = make_ref($urandom_range(1) ? BANK_C : BANK_D, $urandom_range(RES_REGS - 1));
      end else if ($urandom_range(3) == 0) begin
        r = make_ref($urandom_range(1) ? BANK_A : BANK_B, $urandom_range(OPND_REGS - 1),
                     m * $urandom_range(M / m - 1));
      end else begin
        r = make_ref($urandom_range(1) ? BANK_A : BANK_B, $urandom_range(OPND_REGS - 1));
      end
    end while (in_use(r, m) || reg_start(r) + m > bank_depth(r.bank));
    return r;
  endfunction

  // a product on registers that the request in flight leaves alone
  function automatic mmul_req_t place_product(mmul_op_e op, int m, bit slot);
    mmul_req_t req = control_req(op, m, slot);
    bank_e     fb_bank;
    req.dst = 2'($urandom_range(RES_REGS - 1));
    if (op == MMUL_MUL) begin
      req.a_src = pick_source(1'b1, m);
      req.b_src = pick_source(1'b0, m);
      fb_bank = other_result_bank(req.a_src.bank);
    end else begin
      req.b_src = pick_source($urandom_range(2) == 0, m);
      if (req.b_src.bank inside {BANK_C, BANK_D}) fb_bank = other_result_bank(req.b_src.bank);
      else fb_bank = $urandom_range(1) ? BANK_C : BANK_D;
    end
    req.fb_reg = pick_feedback(fb_bank, int'(req.dst), m);
    return req;
  endfunction

  // SEQUENCES
  // Products on one modulus with random operands, gaps and requests presented while busy.
  task automatic seq_products(int m, modulus_kind_e mod_kind, int count);
    bit   slot = 1'($urandom);
    big_t p = make_modulus(m, mod_kind);
    new_modulus(slot, m, p);
    for (int n = 0; n < count; n++) begin
      mmul_op_e  op = $urandom_range(2) == 0 ? MMUL_SQR : MMUL_MUL;
      mmul_req_t req = place_product(op, m, slot);
      value_kind_e a_kind = below_kind();
      value_kind_e b_kind = below_kind();
      if (op == MMUL_MUL) begin
        case ($urandom_range(3))
          0: a_kind = VAL_ABOVE;
          1: b_kind = VAL_ABOVE;
          default: ;
        endcase
        put_reg(req.a_src, m, make_value(p, m, a_kind));
      end
      put_reg(req.b_src, m, make_value(p, m, b_kind));
      if ($urandom_range(2) == 0) wait_idle();
      random_gap();
      send(req);
    end
    wait_idle();
  endtask

  // dependent products as an exponentiation runs them, following sel_d
  task automatic seq_chain(int m, int steps);
    bit        slot = 1'($urandom);
    big_t      p = make_modulus(m, $urandom_range(1) ? MOD_TOP_BIT : MOD_RANDOM);
    reg_ref_t  acc = make_ref($urandom_range(1) ? BANK_C : BANK_D, $urandom_range(RES_REGS - 1));
    reg_ref_t  table_ref = make_ref($urandom_range(1) ? BANK_A : BANK_B, $urandom_range(OPND_REGS - 1),
                                    m * $urandom_range(M / m - 1));
    new_modulus(slot, m, p);
    put_reg(acc, m, make_value(p, m, VAL_RANDOM));
    put_reg(table_ref, m, make_value(p, m, VAL_RANDOM));
    for (int n = 0; n < steps; n++) begin
      mmul_req_t req = control_req($urandom_range(3) == 0 ? MMUL_MUL : MMUL_SQR, m, slot);
      req.dst = $urandom_range(2) == 0 ? 2'(acc.index) : 2'($urandom_range(RES_REGS - 1));
      if (req.op == MMUL_MUL) begin
        req.a_src = acc;
        req.b_src = table_ref;
      end else begin
        req.b_src = acc;
      end
      req.fb_reg = pick_feedback(other_result_bank(acc.bank), int'(req.dst), m);
      if ($urandom_range(1)) random_gap();
      run(req);
      acc = make_ref(last_sel_d ? BANK_D : BANK_C, int'(req.dst));
    end
  endtask

  // reset in the middle of a product, then a request in the first cycle after reset
  task automatic seq_reset(int m);
    bit        slot = 1'($urandom);
    big_t      p = make_modulus(m, MOD_RANDOM);
    mmul_req_t req;
    put_modulus(slot, m, p);
    if ($urandom_range(3) == 0) begin
      send(control_req(MMUL_QINIT, m, slot));
      gap($urandom_range(3));
    end else begin
      run(control_req(MMUL_QINIT, m, slot));
      req = place_product(MMUL_MUL, m, slot);
      put_reg(req.a_src, m, make_value(p, m, VAL_RANDOM));
      put_reg(req.b_src, m, make_value(p, m, VAL_RANDOM));
      send(req);
      gap($urandom_range(spec_cycles(m) + 8));
    end
    rst_ni = 1'b0;
    gap(1 + $urandom_range(2));
    rst_ni = 1'b1;
    run(control_req(MMUL_QINIT, m, slot));
    req = place_product($urandom_range(1) ? MMUL_MUL : MMUL_SQR, m, slot);
    if (req.op == MMUL_MUL) put_reg(req.a_src, m, make_value(p, m, VAL_ABOVE));
    put_reg(req.b_src, m, make_value(p, m, VAL_RANDOM));
    run(req);
  endtask

  // MMUL_CLEAR between products
  task automatic seq_clear(int m);
    bit   slot = 1'($urandom);
    big_t p = make_modulus(m, MOD_RANDOM);
    seq_products(m, MOD_RANDOM, 1);
    run(control_req(MMUL_CLEAR, 1 + $urandom_range(M - 1), slot));
    new_modulus(slot, m, p);
    for (int n = 0; n < 2; n++) begin
      mmul_req_t req = place_product(MMUL_MUL, m, slot);
      put_reg(req.a_src, m, make_value(p, m, VAL_RANDOM));
      put_reg(req.b_src, m, make_value(p, m, below_kind()));
      random_gap();
      run(req);
    end
  endtask

  task automatic sweep_size(int m, int count);
    seq_products(m, MOD_RANDOM, count);
    seq_products(m, MOD_TOP_BIT, count);
    seq_products(m, MOD_LOW_ONES, 1 + count / 2);
    seq_products(m, MOD_THREE, 1 + count / 2);
    if (m > 1) seq_products(m, MOD_SHORT, 1 + count / 2);
    if (m == M || $urandom_range(3) == 0) seq_products(m, MOD_ALL_ONES, 1);
    seq_chain(m, 2 * count);
  endtask

  // CYCLE REPORT
  // the specification's T(m), printed beside the measured count
  function automatic int spec_cycles(int m);
    int p = int'(NUM_PE);
    int passes = (m + p - 1) / p;
    int last = m - (passes - 1) * p;
    int spacing = (m + 1 > 3 * p) ? m + 1 : 3 * p;
    return 4 + (passes - 1) * spacing + (last - 1) * 3 + (m + 1) + 2;
  endfunction

  task automatic report_cover();
    string  text = "mmul cover:";
    cover_e point;
    for (int i = 0; i < int'(COV_COUNT); i++) begin
      point = cover_e'(i);
      text = {text, $sformatf(" %s=%0d", point.name(), covered[i])};
      if (covered[i] == 0) fail($sformatf("cover point %s not reached", point.name()));
    end
    $display("%s fb_top_word=%0d", text, fb_top_word);
  endtask

  task automatic report_cycles();
    int shown[$] = '{8, 12, 16, 17, 32, 64, 128};
    for (int m = 1; m <= M; m++) begin
      if (products[0][m] != 0) begin
        $display("mmul table NUM_PE=%0d m=%0d: %0d cycles (T(m) = %0d)", NUM_PE, m,
                 cycles_max[0][m], spec_cycles(m));
      end
    end
    foreach (shown[i]) begin
      int m = shown[i];
      if (m > M || products[0][m] == 0) begin
        if (NUM_PE == 8) fail($sformatf("no product measured at m = %0d", m));
        continue;
      end
      $display("mmul cycles NUM_PE=%0d m=%0d: MUL %0d..%0d SQR %0d..%0d", NUM_PE, m,
               cycles_min[0][m], cycles_max[0][m], cycles_min[1][m], cycles_max[1][m]);
    end
    for (int m = 1; m <= M; m++) begin
      for (int op = 0; op < 2; op++) begin
        if (products[op][m] != 0 && cycles_min[op][m] != cycles_max[op][m]) begin
          fail($sformatf("m=%0d %s: cycle count varies from %0d to %0d", m, op ? "SQR" : "MUL",
                         cycles_min[op][m], cycles_max[op][m]));
        end
      end
    end
    if (NUM_PE == 8) begin
      int slowest_32 = (cycles_max[0][32] > cycles_max[1][32]) ? cycles_max[0][32] : cycles_max[1][32];
      int slowest_128 = (cycles_max[0][128] > cycles_max[1][128]) ? cycles_max[0][128] : cycles_max[1][128];
      if (slowest_32 > 170) fail($sformatf("m=32 takes %0d cycles, target 170", slowest_32));
      if (slowest_128 > 2300) fail($sformatf("m=128 takes %0d cycles, target 2300", slowest_128));
    end
  endtask

  // MAIN
  initial begin : main
    bit full;
    int count;

    full = $test$plusargs("full");
    count = full ? 6 : 2;

    foreach (products[op, m]) products[op][m] = 0;
    foreach (covered[i]) covered[i] = 0;
    foreach (mod_mem[i]) mod_mem[i] = $urandom;
    foreach (opnd_mem[b, i]) opnd_mem[b][i] = $urandom;
    foreach (res_mem[b, i]) res_mem[b][i] = $urandom;

    gap(3);
    rst_ni = 1'b1;
    gap(1);

    for (int m = 1; m <= M; m++) sweep_size(m, count);
    for (int n = 0; n < (full ? 8 : 3); n++) seq_reset(1 + $urandom_range(M - 1));
    for (int n = 0; n < (full ? 8 : 3); n++) seq_clear(1 + $urandom_range(M - 1));
    if (!full) begin
      seq_reset(M);
      seq_chain(M, 3);
    end

    wait_idle();
    gap(4);
    report_cycles();
    report_cover();
    if (done_count + aborted_count != accept_count) begin
      fail($sformatf("%0d requests, %0d done, %0d reset", accept_count, done_count, aborted_count));
    end
    $display("mmul NUM_PE=%0d: %0d products checked, %0d requests", NUM_PE, checks, accept_count);
    $display("mmul: %0d passed, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "mmul: FAILED");
    $finish;
  end

endmodule
