// Types shared by the units inside a core: multiplier, ALU, sequencers and core RAMs.
package srg_core_pkg;

  import srg_pkg::*;

  // CORE RAM MAP
  // M = max_operand_bits / 32 words. Registers are M words apart in every RAM.
  //   modulus RAM      single-port 2M x 32, two moduli (slot 0 at 0, slot 1 at M)
  //   operand A and B  single-port 8M x 32 each, eight registers each
  //   result C and D   1R1W 4M x 32 each, four registers, a value lives in C or in D
  localparam int unsigned OPND_REGS = 8;
  localparam int unsigned RES_REGS = 4;
  localparam int unsigned MAX_M = MAX_BITS / DIGIT_W;  // 128
  localparam int unsigned M_W = 8;  // holds 1 to 128
  localparam int unsigned RAM_ADDR_W = 10;  // covers 8M at the 4096-bit build

  typedef logic [M_W-1:0] words_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  typedef enum logic [1:0] {
    BANK_A = 2'd0,
    BANK_B = 2'd1,
    BANK_C = 2'd2,
    BANK_D = 2'd3
  } bank_e;

  // a register: a bank and an index within it
  typedef struct packed {
    bank_e      bank;
    logic [2:0] index;
    ram_addr_t  base;   // added to index * M, packs registers of m < M words (window table)
  } reg_ref_t;

  // RAM PORTS
  // Every RAM returns read data on the cycle after the request.
  typedef struct packed {
    logic      en;
    ram_addr_t addr;
  } ram_rd_t;

  typedef struct packed {
    logic      en;
    ram_addr_t addr;
    digit_t    data;
  } ram_wr_t;

  // MULTIPLIER
  // The multiplier sees logical streams, addressed by word index within a register.
  // The core maps them onto physical RAM ports from the request's register references.
  typedef enum logic [1:0] {
    MMUL_MUL   = 2'd0,  // C = A B 2^-32m mod p
    MMUL_SQR   = 2'd1,  // C = B B 2^-32m mod p, A digits captured from the B stream
    MMUL_QINIT = 2'd2,  // q = -p^-1 mod 2^32 from the word 0 of the modulus
    MMUL_CLEAR = 2'd3   // zero every datapath register (scrub)
  } mmul_op_e;

  typedef struct packed {
    mmul_op_e   op;
    words_t     m;        // operand words, 1 to M
    logic       mod_sel;  // modulus slot
    reg_ref_t   a_src;    // MUL only, a result register
    reg_ref_t   b_src;    // operand register (MUL), any register (SQR)
    reg_ref_t   fb_reg;   // pass feedback, a result register
    logic [1:0] dst;      // result register, written to C and to D
  } mmul_req_t;

  typedef struct packed {
    logic done;   // one cycle at result select
    logic sel_d;  // the reduced result is in bank D
  } mmul_rsp_t;

  // Cycles of a product from the accepting cycle to the done cycle, both included. The short
  // pass of ceil(m / P) passes runs first and holds m - (passes - 1) P digits. A pass lasts m + 1
  // cycles, or longer when its digits give the array less time than the feedback needs.
  // MMUL_QINIT takes 12 cycles and MMUL_CLEAR 3 in the same count.
  function automatic int unsigned mmul_cycles(int unsigned m, int unsigned num_pe);
    int unsigned passes = 1;
    int unsigned first_digits = m;
    int unsigned first_period;
    int unsigned full_period;
    for (int unsigned i = 0; i < MAX_M; i++) begin
      if (first_digits > num_pe) begin
        first_digits -= num_pe;
        passes++;
      end
    end
    if (passes == 1) begin
      return 4 * m + 9;
    end
    first_period = (m + 1 > 3 * first_digits + 3) ? m + 1 : 3 * first_digits + 3;
    full_period  = (m + 1 > 3 * num_pe + 3) ? m + 1 : 3 * num_pe + 3;
    return first_period + (passes - 2) * full_period + 3 * num_pe + m + 9;
  endfunction

  // ALU
  typedef enum logic [3:0] {
    ALU_MODADD = 4'd0,   // dst = (x + y) mod p
    ALU_MODSUB = 4'd1,   // dst = (x - y) mod p
    ALU_CMP    = 4'd2,   // flags: x < y, x == y
    ALU_COPY   = 4'd3,   // dst = x
    ALU_SHR    = 4'd4,   // dst = x >> 1
    ALU_MODDBL = 4'd5,   // dst = 2 x mod p
    ALU_CONST  = 4'd6,   // dst = small constant
    ALU_LMUL   = 4'd7,   // dst = x y, 2m words
    ALU_LADD   = 4'd8,   // dst = x + y, plain
    ALU_LSUB   = 4'd9,   // dst = x - y, plain, borrow flag
    ALU_ZERO   = 4'd10   // dst = 0 (scrub)
  } alu_op_e;

  typedef struct packed {
    alu_op_e  op;
    words_t   m;
    logic     mod_sel;
    reg_ref_t x;
    reg_ref_t y;
    reg_ref_t dst;
    digit_t   constant;
  } alu_req_t;

  typedef struct packed {
    logic done;
    logic less;
    logic equal;
    logic borrow;
  } alu_rsp_t;

  // cycles from the accepting cycle to the done cycle, both included
  function automatic int unsigned alu_cycles(alu_op_e op, int unsigned m);
    case (op)
      ALU_MODADD, ALU_MODSUB, ALU_MODDBL: return 2 * m + 4;
      ALU_LMUL: return m * m + 7;
      default: return m + 4;
    endcase
  endfunction

  // TRANSFERS
  // Moves between a core register and the ports outside the core. Host-side words are 64 bits,
  // so offsets count 64-bit words and m counts 32-bit words (always even).
  typedef enum logic [2:0] {
    XFER_STAGE_IN   = 3'd0,  // staging, job base + offset, into a register or modulus slot
    XFER_KEY_IN     = 3'd1,  // key store, first slot + offset, into a register or modulus slot
    XFER_KEY_OUT    = 3'd2,  // register into the key store (blinding-pair write-back)
    XFER_OUT        = 3'd3,  // register into the output slot at offset
    XFER_HO_OUT     = 3'd4,  // register into the CRT hand-over entry
    XFER_HO_IN      = 3'd5,  // CRT hand-over entry into a register
    XFER_ENTROPY_IN = 3'd6   // the job's entropy words into a register
  } xfer_op_e;

  typedef struct packed {
    xfer_op_e   op;
    words_t     m;
    reg_ref_t   target;   // register read or written
    logic       to_mod;   // destination is modulus slot mod_sel, not a register
    logic       mod_sel;
    logic [9:0] offset;
  } xfer_req_t;

  typedef struct packed {
    logic done;
    logic error;  // key port refused the access
  } xfer_rsp_t;

  localparam int unsigned XFER_TICK_W = 10;
  localparam int unsigned ENTROPY_W = $clog2(ENTROPY_WORDS);

  // cycles from the accepting cycle to the done cycle, both included
  function automatic int unsigned xfer_cycles(xfer_op_e op, int unsigned m);
    case (op)
      XFER_STAGE_IN, XFER_KEY_IN: return FRAME_LEN * (m >> 1) + FRAME_LEN + 4;
      XFER_KEY_OUT: return FRAME_LEN * (m >> 1) + FRAME_LEN + 5;
      default: return m + 3;
    endcase
  endfunction

  // SCRUB
  // Every word of every core RAM is zeroed, so the scrub does not depend on the job. Counted from
  // the cycle after the sequencer reports done to the cycle of the core's done report.
  function automatic int unsigned scrub_cycles(srg_cfg_t cfg);
    return OPND_REGS * max_words(cfg) + 1;
  endfunction

  // RSA COSTS
  // Cycles a core holds an RSA job, scrub included, as the exponentiation sequencer runs it. An
  // issued step lasts its unit's cycles plus one, a control step one cycle.
  localparam int unsigned QINIT_CYCLES = 12;  // MMUL_QINIT, counted as mmul_cycles counts
  localparam int unsigned MR_TAIL_BITS = 64;  // Miller-Rabin bits taken one squaring at a time

  function automatic int unsigned rsa_alu(alu_op_e op, int unsigned m);
    return alu_cycles(op, m) + 1;
  endfunction

  function automatic int unsigned rsa_xfer(xfer_op_e op, int unsigned m);
    return xfer_cycles(op, m) + 1;
  endfunction

  function automatic int unsigned rsa_product(int unsigned m, int unsigned num_pe);
    return mmul_cycles(m, num_pe) + 1;
  endfunction

  // R mod N = 2^(32 m) - N
  function automatic int unsigned rsa_reduce_r(int unsigned m);
    return rsa_alu(ALU_ZERO, m) + rsa_alu(ALU_LSUB, m) + rsa_alu(ALU_CMP, m) + 2;
  endfunction

  // R mod N for a modulus below 2^(32 m - 1), at its longest
  function automatic int unsigned rsa_short_r(int unsigned m, int unsigned num_pe);
    int unsigned product, copy, doubling, top, ones, cycles;
    product = rsa_product(m, num_pe);
    copy = rsa_alu(ALU_COPY, m);
    doubling = rsa_alu(ALU_MODDBL, m);
    top = 5;
    ones = 0;
    for (int unsigned bit_index = 0; bit_index < M_W; bit_index++) begin
      if (m[bit_index]) begin
        top = bit_index + 5;
        ones++;
      end
    end
    cycles = m + 8 + rsa_alu(ALU_ZERO, m) + 4 * copy + 2 * rsa_alu(ALU_CONST, 1);
    cycles += 32 * (doubling + 1) + doubling + top * (product + 6) + ones * product;
    return cycles + rsa_alu(ALU_CONST, m);
  endfunction

  // R^2 mod N from R mod N
  function automatic int unsigned rsa_square_r(int unsigned m, int unsigned num_pe);
    int unsigned doubling;
    doubling = rsa_alu(ALU_MODDBL, m);
    return rsa_alu(ALU_COPY, m) + 3 + m * (doubling + 1) + 5 * (rsa_product(m, num_pe) + 1);
  endfunction

  // ceil(value / width) for a width of 1 to 6, by reciprocal multiplication
  function automatic int unsigned rsa_digits(int unsigned value, int unsigned width);
    int unsigned sum;
    sum = value + width - 1;
    case (width)
      1: return value;
      2: return sum >> 1;
      3: return (sum * 43691) >> 17;
      4: return sum >> 2;
      5: return (sum * 52429) >> 18;
      default: return (sum * 43691) >> 18;
    endcase
  endfunction

  function automatic int unsigned rsa_window_width(int unsigned exp_bits, int unsigned m,
                                                   int unsigned max_m);
    int unsigned width;
    if (exp_bits <= 6) width = 1;
    else if (exp_bits <= 34) width = 2;
    else if (exp_bits <= 121) width = 3;
    else if (exp_bits <= 368) width = 4;
    else if (exp_bits <= 1043) width = 5;
    else width = 6;
    if (width == 6 && 4 * m > max_m) width = 5;
    if (width == 5 && 2 * m > max_m) width = 4;
    return width;
  endfunction

  // upper bound: every digit nonzero and a short modulus
  function automatic int unsigned rsa_modexp(int unsigned num_pe, int unsigned max_m,
                                             int unsigned n, int unsigned exp_bits);
    int unsigned m, width, digits, product, copy, stage, exp_words, cycles;
    m = n >> 5;
    width = rsa_window_width(exp_bits, m, max_m);
    digits = rsa_digits(exp_bits, width);
    product = rsa_product(m, num_pe);
    copy = rsa_alu(ALU_COPY, m);
    stage = rsa_xfer(XFER_STAGE_IN, m);
    exp_words = (exp_bits > 64) ? 2 * ((exp_bits + 63) >> 6) : 2;
    cycles = 2 + 3 * stage + rsa_xfer(XFER_STAGE_IN, exp_words) + QINIT_CYCLES + 1;
    cycles += rsa_reduce_r(m) + rsa_short_r(m, num_pe) + rsa_square_r(m, num_pe);
    cycles += product + copy + 3 + ((1 << width) - 2) * (product + copy + 1);
    cycles += copy + 3 + 6 * digits + exp_bits * (product + 1) + digits * product;
    return cycles + rsa_alu(ALU_CONST, m) + product + rsa_xfer(XFER_OUT, m);
  endfunction

  // One Miller-Rabin round on w words, from its first step to its return. The window covers w - 1
  // down to bit MR_TAIL_BITS, and each tail bit takes a squaring, a product and two compares.
  function automatic int unsigned rsa_round(int unsigned num_pe, int unsigned w);
    int unsigned product, copy, compare, cycles;
    product = rsa_product(w, num_pe);
    copy = rsa_alu(ALU_COPY, w);
    compare = rsa_alu(ALU_CMP, w);
    cycles = rsa_alu(ALU_CONST, w) + 2 * rsa_alu(ALU_LSUB, w) + w + 3;
    cycles += rsa_alu(ALU_ZERO, w) + rsa_alu(ALU_CMP, w);
    cycles += rsa_alu(ALU_MODSUB, w) + 1 + rsa_square_r(w, num_pe);
    cycles += 2 * product + 5 * copy + 7 + 7 * (product + copy + 1);
    cycles += (8 * w - MR_TAIL_BITS / 4) * (5 * product + 13);
    return cycles + MR_TAIL_BITS * (2 * compare + 2 * product + 8) + 1;
  endfunction

  function automatic int unsigned rsa_witness(int unsigned num_pe, int unsigned n);
    return 3 + 3 * rsa_xfer(XFER_STAGE_IN, n >> 5) + QINIT_CYCLES + 1 + rsa_round(num_pe, n >> 5);
  endfunction

  // both halves up to leaving Montgomery form
  function automatic int unsigned rsa_sign_half(int unsigned num_pe, int unsigned n);
    int unsigned m, h, even, product, copy, key_in, cycles;
    m = n >> 5;
    h = m >> 1;
    even = h + (h & 1);
    product = rsa_product(h, num_pe);
    copy = rsa_alu(ALU_COPY, h);
    key_in = rsa_xfer(XFER_KEY_IN, even);
    cycles = 7 + rsa_xfer(XFER_KEY_IN, m) + rsa_xfer(XFER_STAGE_IN, m) + rsa_alu(ALU_CMP, m);
    cycles += 6 * key_in + QINIT_CYCLES + 1 + 9 * product + 2 * rsa_xfer(XFER_KEY_OUT, even);
    cycles += 6 * copy + rsa_alu(ALU_CONST, h) + rsa_alu(ALU_MODADD, h);
    cycles += 14 * (product + copy + 1);
    cycles += rsa_alu(ALU_LSUB, h) + rsa_alu(ALU_ZERO, h) + rsa_xfer(XFER_ENTROPY_IN, 2);
    cycles += rsa_alu(ALU_LMUL, h) + rsa_alu(ALU_ZERO, m) + rsa_alu(ALU_LADD, m);
    return cycles + (8 * h + 16) * (5 * product + 9);
  endfunction

  // Garner recombination and verify
  function automatic int unsigned rsa_sign_second(int unsigned num_pe, int unsigned n);
    int unsigned m, h, even, product, copy, cycles;
    m = n >> 5;
    h = m >> 1;
    even = h + (h & 1);
    product = rsa_product(m, num_pe);
    copy = rsa_alu(ALU_COPY, m);
    cycles = rsa_alu(ALU_ZERO, m) + 3 * rsa_alu(ALU_COPY, h) + 4 * rsa_xfer(XFER_KEY_IN, even);
    cycles += QINIT_CYCLES + 1 + 3 * rsa_product(h, num_pe) + rsa_xfer(XFER_HO_IN, even);
    cycles += rsa_alu(ALU_MODSUB, h) + rsa_alu(ALU_LMUL, h) + rsa_alu(ALU_LADD, m);
    cycles += 2 * rsa_xfer(XFER_KEY_IN, m) + QINIT_CYCLES + 3 + rsa_reduce_r(m);
    cycles += rsa_square_r(m, num_pe) + product + 3 * copy + 4 + 2 * (product + copy + 1);
    cycles += rsa_xfer(XFER_KEY_IN, 2) + 16 * (3 * product + 7) + rsa_alu(ALU_CONST, m);
    return cycles + product + rsa_alu(ALU_CMP, m) + 1 + rsa_xfer(XFER_OUT, m);
  endfunction

  // KEY PREPARATION
  // h words of a prime, n the modulus bits
  function automatic int unsigned rsa_half_slots(int unsigned n);
    return ((n + 1023) >> 10) << 4;
  endfunction

  function automatic int unsigned rsa_full_slots(int unsigned n);
    return ((n + 511) >> 9) << 4;
  endfunction

  // R^2 and the blinding pair of one prime, written to the record, call and return included
  function automatic int unsigned rsa_prepare(int unsigned num_pe, int unsigned n);
    int unsigned h, slots, product, copy, store, cycles;
    h = n >> 6;
    slots = rsa_half_slots(n);
    product = rsa_product(h, num_pe);
    copy = rsa_alu(ALU_COPY, h);
    store = rsa_alu(ALU_ZERO, slots) + copy + rsa_xfer(XFER_KEY_OUT, slots);
    cycles = 1 + rsa_alu(ALU_CONST, h) + rsa_alu(ALU_LSUB, h) + 2 + rsa_reduce_r(h);
    cycles += rsa_square_r(h, num_pe) + 3 * store + rsa_alu(ALU_ZERO, h);
    cycles += rsa_xfer(XFER_ENTROPY_IN, 2) + product + 4 * copy + 6;
    cycles += 14 * (product + copy + 1) + (8 * h + 8) * (5 * product + 9);
    return cycles + 1;
  endfunction

  // qinv q = 1 mod p, then a CRT signature of a random value checked against N, call and return
  // included
  function automatic int unsigned rsa_consistency(int unsigned num_pe, int unsigned n);
    int unsigned m, h, even, product, copy, key_in, full, full_copy, setup, cycles;
    m = n >> 5;
    h = m >> 1;
    even = h + (h & 1);
    product = rsa_product(h, num_pe);
    copy = rsa_alu(ALU_COPY, h);
    key_in = rsa_xfer(XFER_KEY_IN, even);
    full = rsa_product(m, num_pe);
    full_copy = rsa_alu(ALU_COPY, m);

    // random value
    cycles = 3 + 2 * rsa_alu(ALU_ZERO, rsa_full_slots(n)) + rsa_xfer(XFER_ENTROPY_IN, 2);
    cycles += 2 * rsa_alu(ALU_CONST, h) + rsa_alu(ALU_LADD, h) + copy;

    // x^dp mod p and x^dq mod q, each with its own R^2
    setup = QINIT_CYCLES + 3 + rsa_reduce_r(h) + rsa_square_r(h, num_pe);
    cycles += 2 * (3 * key_in + setup + 2 * product + 5 * copy + 5);
    cycles += 2 * (14 * (product + copy + 1) + 8 * h * (5 * product + 9));

    // qinv check and Garner recombination
    cycles += 4 * key_in + setup + 5 * product + 3 * copy + rsa_alu(ALU_CMP, h);
    cycles += rsa_alu(ALU_MODSUB, h) + rsa_alu(ALU_LMUL, h) + rsa_alu(ALU_LADD, m) + 2;

    // s^e mod N
    cycles += 2 * rsa_xfer(XFER_KEY_IN, m) + QINIT_CYCLES + 3 + rsa_reduce_r(m);
    cycles += rsa_square_r(m, num_pe) + full + 3 * full_copy + 4 + 2 * (full + full_copy + 1);
    cycles += 16 * (3 * full + 7) + rsa_alu(ALU_CONST, m) + full + rsa_alu(ALU_CMP, m) + 1;
    return cycles + 1;
  endfunction

  // valid header, written last
  function automatic int unsigned rsa_header();
    int unsigned cycles;
    cycles = rsa_alu(ALU_ZERO, 2 * SLOT_WORDS) + 2 * rsa_alu(ALU_CONST, 1) + rsa_alu(ALU_COPY, 1);
    return cycles + rsa_xfer(XFER_KEY_OUT, 2 * SLOT_WORDS);
  endfunction

  // every slot of a record written with zero, after a failed key
  function automatic int unsigned rsa_discard(int unsigned n);
    int unsigned cycles;
    cycles = rsa_alu(ALU_ZERO, rsa_full_slots(n)) + rsa_xfer(XFER_KEY_OUT, 2 * SLOT_WORDS);
    cycles += 11 * rsa_xfer(XFER_KEY_OUT, rsa_half_slots(n));
    return cycles + 2 * rsa_xfer(XFER_KEY_OUT, rsa_full_slots(n));
  endfunction

  // checks of the blob, up to the last jump on a failed check
  function automatic int unsigned rsa_import_checks(int unsigned n);
    int unsigned m, h, even, cycles;
    m = n >> 5;
    h = m >> 1;
    even = h + (h & 1);
    cycles = 2 * rsa_alu(ALU_ZERO, m) + 2 * rsa_xfer(XFER_STAGE_IN, even) + rsa_alu(ALU_LMUL, h);
    cycles += rsa_alu(ALU_ZERO, rsa_full_slots(n)) + rsa_alu(ALU_COPY, m);
    return cycles + rsa_xfer(XFER_STAGE_IN, 2) + 20;
  endfunction

  // one prime of an import, from its first transfer to the jump after the round
  function automatic int unsigned rsa_import_round(int unsigned num_pe, int unsigned n);
    int unsigned h, even, cycles;
    h = n >> 6;
    even = h + (h & 1);
    cycles = 2 * rsa_xfer(XFER_STAGE_IN, even) + QINIT_CYCLES + 1 + rsa_alu(ALU_ZERO, h);
    return cycles + rsa_xfer(XFER_ENTROPY_IN, 2) + 1 + rsa_round(num_pe, h) + 2;
  endfunction

  // fields from the blob, d as zero and N
  function automatic int unsigned rsa_import_fields(int unsigned n);
    int unsigned h, even, half_slots, full_slots, field, cycles;
    h = n >> 6;
    even = h + (h & 1);
    half_slots = rsa_half_slots(n);
    full_slots = rsa_full_slots(n);
    field = rsa_alu(ALU_ZERO, half_slots) + rsa_xfer(XFER_STAGE_IN, even);
    field += rsa_xfer(XFER_KEY_OUT, half_slots);
    cycles = 2 * rsa_xfer(XFER_KEY_OUT, half_slots) + 2 + 3 * field;
    return cycles + rsa_alu(ALU_ZERO, full_slots) + 2 * rsa_xfer(XFER_KEY_OUT, full_slots);
  endfunction

  function automatic int unsigned rsa_import(int unsigned num_pe, int unsigned n);
    int unsigned h, even, prime, cycles;
    h = n >> 6;
    even = h + (h & 1);
    prime = 2 * rsa_xfer(XFER_STAGE_IN, even) + QINIT_CYCLES + 1 + rsa_prepare(num_pe, n) + 1;

    // both rounds, the consistency test, then R^2 and the blinding pair of each prime
    cycles = rsa_import_checks(n) + rsa_import_fields(n);
    cycles += 2 * (rsa_import_round(num_pe, n) + 1) + rsa_consistency(num_pe, n) + 2;
    return cycles + 2 * prime + rsa_header();
  endfunction

  // key-generation sub-jobs
  function automatic int unsigned rsa_kg_round(int unsigned num_pe, int unsigned n);
    int unsigned h, even, witness, cycles;
    h = n >> 6;
    even = h + (h & 1);
    witness = (even > 2 * ENTROPY_WORDS) ? 2 * ENTROPY_WORDS : even;
    cycles = 3 + 2 * rsa_xfer(XFER_KEY_IN, even) + QINIT_CYCLES + 1 + rsa_alu(ALU_ZERO, even);
    cycles += rsa_xfer(XFER_ENTROPY_IN, witness) + rsa_alu(ALU_SHR, h) + rsa_alu(ALU_CONST, h);
    cycles += rsa_alu(ALU_LADD, h) + rsa_alu(ALU_COPY, h) + 1;
    return cycles + rsa_round(num_pe, h);
  endfunction

  function automatic int unsigned rsa_kg_prep(int unsigned num_pe, int unsigned n);
    int unsigned m, h, even, prime, cycles;
    m = n >> 5;
    h = m >> 1;
    even = h + (h & 1);
    prime = 2 * rsa_xfer(XFER_KEY_IN, even) + QINIT_CYCLES + 1 + 1 + rsa_prepare(num_pe, n);
    cycles = 3 * rsa_alu(ALU_ZERO, m) + 2 * rsa_xfer(XFER_KEY_IN, even) + rsa_alu(ALU_LMUL, h);
    cycles += rsa_alu(ALU_ZERO, rsa_full_slots(n)) + rsa_alu(ALU_COPY, m);
    cycles += rsa_xfer(XFER_KEY_OUT, rsa_full_slots(n)) + rsa_xfer(XFER_KEY_IN, 2);
    cycles += rsa_alu(ALU_COPY, 1) + 2 + 2 * prime;
    cycles += rsa_consistency(num_pe, n) + rsa_xfer(XFER_KEY_IN, m) + rsa_xfer(XFER_OUT, m) + 2;
    return cycles + rsa_header();
  endfunction

  // ECC COSTS
  // Cycles of the ECC sequencer programs, counted as for RSA. A constant load takes six cycles
  // a word and a scalar bit read four. n is the curve size: 256, 384, 521, or 255 for X25519.
  localparam int unsigned ECC_BIT_CYCLES = 4;
  localparam int unsigned ECC_LADDER_BITS = 255;

  function automatic int unsigned ecc_lin(int unsigned words);
    return alu_cycles(ALU_COPY, words) + 1;
  endfunction

  function automatic int unsigned ecc_lmul(int unsigned words);
    return alu_cycles(ALU_LMUL, words) + 1;
  endfunction

  function automatic int unsigned ecc_xfer(xfer_op_e op, int unsigned words);
    return xfer_cycles(op, words) + 1;
  endfunction

  function automatic int unsigned ecc_order_bits(int unsigned n);
    return (n == 255) ? 253 : n;
  endfunction

  // set bits of p - 2 (or n - 2 for order) below the top bit, the products of an inversion
  function automatic int unsigned ecc_inverse_ones(int unsigned n, logic order);
    case (n)
      256: return order ? 168 : 127;
      384: return order ? 287 : 317;
      521: return order ? 394 : 519;
      default: return 252;
    endcase
  endfunction

  // Fermat inversion over a public exponent of bits bits
  function automatic int unsigned ecc_invert(int unsigned num_pe, int unsigned n, logic order);
    int unsigned m, bits, ones, product;
    m = (n + 31) >> 5;
    bits = order ? ecc_order_bits(n) : n;
    ones = ecc_inverse_ones(n, order);
    product = mmul_cycles(m, num_pe) + 1;
    return ecc_lin(
        m
    ) + 2 + (bits - 1) * (product + ECC_BIT_CYCLES + 2) + ones * product +
        (bits - 1 - ones) * ecc_lin(
        m
    );
  endfunction

  // double and add always over the blinded scalar, 13 + 14 products a bit
  function automatic int unsigned ecc_scalar_mult(int unsigned num_pe, int unsigned n);
    int unsigned m;
    m = (n + 31) >> 5;
    return 3 + 3 * ecc_lin(
        m
    ) + (n + 64) * (27 * (mmul_cycles(
        m, num_pe
    ) + 1) + 50 * (alu_cycles(
        ALU_MODADD, m
    ) + 1) + 35 * ecc_lin(
        m
    ) + ECC_BIT_CYCLES + 2);
  endfunction

  // RFC 7748 ladder over 255 bits and the inversion of z
  function automatic int unsigned ecc_ladder(int unsigned num_pe);
    return
        ECC_LADDER_BITS * (10 * (mmul_cycles(8, num_pe) + 1) + 8 * (alu_cycles(ALU_MODADD, 8) + 1) +
                           11 * ecc_lin(8) + ECC_BIT_CYCLES + 2) + ecc_invert(num_pe, 255, 1'b0);
  endfunction

  // bits 521 and up of a P-521 value cleared in place
  function automatic int unsigned ecc_mask(int unsigned n);
    return (n == 521) ? 4 * ecc_lin(1) + 2 * ecc_lmul(1) : 0;
  endfunction

  // the program of a P curve operation up to its end step
  // zeros after a record field of words 32-bit words, up to the end of its last slot
  function automatic int unsigned ecc_field_pad(int unsigned words);
    return (((words + 2 * SLOT_WORDS - 1) >> $clog2(2 * SLOT_WORDS)) << $clog2(2 * SLOT_WORDS)) -
        words;
  endfunction

  // the padding transfer of a public point, skipped when the point fills its slots
  function automatic int unsigned ecc_point_pad(int unsigned coord);
    return (ecc_field_pad(2 * coord) == 0) ? 0 : ecc_xfer(XFER_KEY_OUT, ecc_field_pad(2 * coord));
  endfunction

  function automatic int unsigned ecc_p_program(int unsigned num_pe, opcode_e opcode,
                                                int unsigned n);
    int unsigned m, coord, nonce, product, modular, common, cycles;
    m = (n + 31) >> 5;
    coord = ((n + 63) >> 6) << 1;
    nonce = ((n + 127) >> 6) << 1;
    product = mmul_cycles(m, num_pe) + 1;
    modular = alu_cycles(ALU_MODADD, m) + 1;
    common = 2 * (QINIT_CYCLES + 1) + ecc_xfer(XFER_ENTROPY_IN, 2) + ecc_lmul(m) +
        2 * ecc_lin(m + 2) + ecc_lin(2) + 6 * ecc_lin(coord) + ecc_scalar_mult(num_pe, n) +
        ecc_invert(num_pe, n, 1'b0);
    case (opcode)
      OP_ECDSA_SIGN: begin
        cycles = 31 * product + ecc_xfer(XFER_ENTROPY_IN, nonce) + 2 * ecc_xfer(XFER_KEY_IN, coord);
        cycles += 2 * ecc_xfer(XFER_OUT, coord) + 25 + 4 * ecc_lin(coord) + ecc_lin(nonce - m);
        cycles += 39 * ecc_lin(m) + 78 * m + 6 * modular + 2 * ecc_mask(n);
        cycles += ecc_invert(num_pe, n, 1'b1);
      end
      OP_ECDH: begin
        cycles = 18 * product + 3 * ecc_xfer(XFER_KEY_IN, coord) + ecc_xfer(XFER_OUT, coord);
        cycles += 19 + 5 * ecc_lin(coord) + 25 * ecc_lin(m) + 42 * m + 4 * modular;
      end
      default: begin
        cycles = 18 * product + ecc_xfer(XFER_KEY_IN, coord) + ecc_xfer(XFER_KEY_OUT, 16);
        cycles += 23 + 9 * ecc_lin(coord) + 26 * ecc_lin(m) + 2 * ecc_lin(1) + ecc_lin(16);
        cycles += 60 * m + 4 * modular + ecc_point_pad(coord) + 1;
        if (opcode == OP_ECC_IMPORT) begin
          cycles += 3 * ecc_xfer(XFER_KEY_OUT, coord) +
              ecc_xfer(XFER_KEY_OUT, ecc_field_pad(coord));
        end else begin
          cycles += 2 * ecc_xfer(XFER_KEY_OUT, coord) + 2 * ecc_xfer(XFER_OUT, coord);
        end
      end
    endcase
    return cycles + common;
  endfunction

  // ECDSA_VERIFY with nonzero digits of the joint scalar, at most L
  function automatic int unsigned ecc_verify(int unsigned num_pe, int unsigned n,
                                             int unsigned nonzero);
    int unsigned m, coord, product, modular, cycles;
    m = (n + 31) >> 5;
    coord = ((n + 63) >> 6) << 1;
    product = mmul_cycles(m, num_pe) + 1;
    modular = alu_cycles(ALU_MODADD, m) + 1;
    cycles = 47 * product + 2 * (QINIT_CYCLES + 1) + 5 * ecc_xfer(XFER_STAGE_IN, coord) + 31;
    cycles += 17 * ecc_lin(coord) + 75 * ecc_lin(m) + 78 * m + 35 * modular + ecc_mask(n);
    cycles += ecc_invert(num_pe, n, 1'b0) + ecc_invert(num_pe, n, 1'b1);
    cycles += n * (13 * product + 21 * modular + 10 * ecc_lin(m) + ECC_BIT_CYCLES + 3);
    return cycles + nonzero * (14 * product + 29 * modular + 22 * ecc_lin(m) + 1);
  endfunction

  function automatic int unsigned ecc_x25519_program(int unsigned num_pe, opcode_e opcode);
    int unsigned cycles;
    cycles = 7 * (mmul_cycles(8, num_pe) + 1) + QINIT_CYCLES + 1 + ecc_xfer(XFER_ENTROPY_IN, 8);
    cycles += ecc_xfer(XFER_STAGE_IN, 8) + 17 * ecc_lin(8) + 18 * 8 + ecc_ladder(num_pe);
    case (opcode)
      OP_X25519: begin
        cycles += ecc_xfer(XFER_KEY_IN, 8) + ecc_xfer(XFER_OUT, 8) + 11;
        cycles += 11 * ecc_lin(1) + 3 * ecc_lmul(1);
      end
      default: begin
        cycles += 14 + ecc_lin(8) + 25 * ecc_lin(1) + 5 * ecc_lmul(1) + ecc_lin(16);
        cycles += ecc_xfer(XFER_KEY_OUT, 16) + 2 * ecc_xfer(XFER_KEY_OUT, 8);
        if (opcode == OP_ECC_IMPORT) begin
          cycles += 2 * ecc_xfer(XFER_KEY_OUT, 8);
        end else begin
          cycles += ecc_xfer(XFER_OUT, 8);
        end
      end
    endcase
    return cycles;
  endfunction

  function automatic int unsigned ecc_program(int unsigned num_pe, opcode_e opcode, int unsigned n);
    if (n == 255) begin
      return ecc_x25519_program(num_pe, opcode);
    end
    if (opcode == OP_ECDSA_VERIFY) begin
      return ecc_verify(num_pe, n, n);
    end
    return ecc_p_program(num_pe, opcode, n);
  endfunction

  // Charge at dispatch: exact for a private job, an upper bound for a public one. Counted from the
  // dispatch cycle to the core's done report, both included, with the sequencer started in the
  // dispatch cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cost_t op_cost(srg_cfg_t cfg, opcode_e opcode, size_bits_t size_bits,
                                    size_bits_t exp_bits, crt_half_e half);
    int unsigned n, even, steps;
    n = int'(size_bits);
    even = ((n >> 6) + 1) & ~32'd1;
    case (opcode)
      OP_RSA_MODEXP: steps = 2 + rsa_modexp(cfg.num_pe, max_words(cfg), n, int'(exp_bits));
      OP_RSA_MR_ROUND: steps = rsa_witness(cfg.num_pe, n);
      OP_RSA_CRT_SIGN: begin
        steps = 2 + rsa_sign_half(cfg.num_pe, n);
        if (half == HALF_SECOND) begin
          steps += rsa_sign_second(cfg.num_pe, n);
        end else begin
          steps += rsa_xfer(XFER_HO_OUT, even);
        end
      end
      OP_RSA_IMPORT: steps = 2 + rsa_import(cfg.num_pe, n);
      OP_KG_MR_ROUND: steps = 2 + rsa_kg_round(cfg.num_pe, n);
      OP_KG_RSA_PREP: steps = 2 + rsa_kg_prep(cfg.num_pe, n);
      OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT, OP_KG_ECC_PUBLIC: begin
        steps = 1 + ecc_program(cfg.num_pe, opcode, n);
      end
      default: steps = 2;
    endcase
    return cost_t'(steps) + cost_t'(scrub_cycles(cfg)) + cost_t'(1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
