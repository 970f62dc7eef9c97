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
    ram_addr_t  base;  // added to index * M, packs registers of m < M words (window table)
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
    mmul_op_e op;
    words_t   m;         // operand words, 1 to M
    logic     mod_sel;   // modulus slot
    reg_ref_t a_src;     // MUL only, a result register
    reg_ref_t b_src;     // operand register (MUL), any register (SQR)
    reg_ref_t fb_reg;    // pass feedback, a result register
    logic [1:0] dst;     // result register, written to C and to D
  } mmul_req_t;

  typedef struct packed {
    logic done;          // one cycle at result select
    logic sel_d;         // the reduced result is in bank D
  } mmul_rsp_t;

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
    alu_op_e    op;
    words_t     m;
    logic       mod_sel;
    reg_ref_t   x;
    reg_ref_t   y;
    reg_ref_t   dst;
    digit_t     constant;
  } alu_req_t;

  typedef struct packed {
    logic done;
    logic less;
    logic equal;
    logic borrow;
  } alu_rsp_t;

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
    reg_ref_t   target;    // register read or written
    logic       to_mod;    // destination is modulus slot mod_sel, not a register
    logic       mod_sel;
    logic [9:0] offset;
  } xfer_req_t;

  typedef struct packed {
    logic done;
    logic error;           // key port refused the access
  } xfer_rsp_t;

endpackage
