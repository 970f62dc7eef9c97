// Microinstruction format of the exponentiation sequencer.
package srg_expseq_pkg;

  import srg_core_pkg::*;

  localparam int unsigned PC_W = 9;
  localparam int unsigned POS_W = 14;  // bit positions up to 8,192
  localparam int unsigned CNT_W = 13;
  localparam int unsigned SLOT_IDX_W = 6;  // window table slots 0 to 63
  localparam int unsigned OFFSET_W = 10;  // transfer offsets in 64-bit words

  typedef logic [PC_W-1:0] pc_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  // INSTRUCTION KINDS
  typedef enum logic [3:0] {
    U_MMUL  = 4'd0,   // product or quotient setup
    U_ALU   = 4'd1,
    U_XFER  = 4'd2,
    U_JUMP  = 4'd3,   // conditional, target in imm
    U_SET   = 4'd4,   // load a sequencer register
    U_DIGIT = 4'd5,   // next exponent digit
    U_SCAN  = 4'd6,   // trailing zeros or bit length of x, which becomes the exponent register
    U_FLAG  = 4'd7,   // Miller-Rabin witness flags from the last compare
    U_CALL  = 4'd8,
    U_RET   = 4'd9,
    U_END   = 4'd10,
    U_CHECK = 4'd11   // key field check through the exponent port
  } ukind_e;

  // REGISTER SELECTORS
  // Result registers are named by index and the bank is taken from the tracking table. ACC and
  // TMP are R0 and R1 in either order, swapped by a product or ALU operation with swap set.
  typedef enum logic [4:0] {
    RG_A0     = 5'd0,
    RG_A1     = 5'd1,
    RG_A2     = 5'd2,
    RG_A3     = 5'd3,
    RG_A4     = 5'd4,
    RG_A5     = 5'd5,
    RG_A6     = 5'd6,
    RG_A7     = 5'd7,
    RG_B0     = 5'd8,
    RG_B1     = 5'd9,
    RG_B2     = 5'd10,
    RG_B3     = 5'd11,
    RG_B4     = 5'd12,
    RG_B5     = 5'd13,
    RG_B6     = 5'd14,
    RG_B7     = 5'd15,
    RG_R0     = 5'd16,
    RG_R1     = 5'd17,
    RG_R2     = 5'd18,
    RG_R3     = 5'd19,
    RG_ACC    = 5'd20,
    RG_TMP    = 5'd21,
    RG_TDIGIT = 5'd22,  // table slot of the current digit
    RG_TCOUNT = 5'd23,  // table slot of the table counter
    RG_SLOT0  = 5'd24,
    RG_SLOT1  = 5'd25,
    RG_A4_HI  = 5'd26,  // upper half of A4 (message high words)
    RG_A6_W1  = 5'd27,  // A6 from word 1 (public exponent in the key header)
    RG_A5_W1  = 5'd28,  // header words under construction
    RG_A5_W2  = 5'd29,
    RG_B6_TOP = 5'd30,  // B6 from the word holding the top bit of the scanned length
    RG_NONE   = 5'd31
  } ureg_e;

  // OPERAND SIZES
  typedef enum logic [3:0] {
    SZ_M = 4'd0,  // working size, m unless S_WORDS changed it
    SZ_H    = 4'd1,  // m / 2
    SZ_HE   = 4'd2,  // m / 2 rounded up to even, for transfers
    SZ_E    = 4'd3,  // staged exponent words
    SZ_TWO  = 4'd4,
    SZ_HS   = 4'd5,  // half-size key field, whole slots
    SZ_FS   = 4'd6,  // full-size key field, whole slots
    SZ_SLOT = 4'd7,
    SZ_ONE  = 4'd8,
    SZ_WITNESS = 4'd9   // key-generation witness, m / 2 rounded up to even, 32 at most
  } usize_e;

  // JUMP CONDITIONS
  typedef enum logic [3:0] {
    J_ALWAYS     = 4'd0,
    J_LOOP       = 4'd1,   // decrement the loop counter, jump while not zero
    J_TABLE      = 4'd2,   // step the table counter, jump while within the table
    J_TABLE_DONE = 4'd3,   // table counter past the table
    J_DIGIT_ZERO = 4'd4,
    J_POS_ZERO   = 4'd5,
    J_POS_NZ     = 4'd6,
    J_NOT_LESS   = 4'd7,
    J_NOT_EQUAL  = 4'd8,
    J_NOT_PUBLIC = 4'd9,
    J_FIRST_HALF = 4'd10,
    J_NO_MUL     = 4'd11,  // the product of this window is not in this step
    J_EXIT_EARLY = 4'd12,  // public job with its witness outcome known
    J_LONG_EXP   = 4'd13,  // exponent longer than the operand
    J_NOT_HALF   = 4'd14,
    J_NEXT_PASS  = 4'd15   // first pass over the primes done, start the second
  } ujump_e;

  // SEQUENCER REGISTERS
  typedef enum logic [3:0] {
    S_COUNT      = 4'd0,   // loop counter from imm
    S_COUNT_M    = 4'd1,   // loop counter = m
    S_COUNT_W    = 4'd2,   // loop counter = 32 m
    S_TABLE      = 4'd3,   // table counter from imm
    S_TABLE_MAX  = 4'd4,   // last table slot from imm, or 2^k - 1 when imm is zero
    S_TABLE_ODD  = 4'd5,   // table counter steps by two
    S_POS_EXP    = 4'd6,   // bit position = exponent bits of the job
    S_POS_SIZE   = 4'd7,   // bit position = 32 times the working size, less imm
    S_POS_BLIND  = 4'd8,   // bit position = size / 2 + 64
    S_POS_IMM    = 4'd9,
    S_EXP_REG    = 4'd10,  // exponent register from x
    S_WITNESS    = 4'd11,  // clear the Miller-Rabin outcome
    S_WORDS      = 4'd12,  // working size: m, m / 2 (imm 1) or the scanned length (imm 2)
    S_POS_HALF   = 4'd13,  // bit position = size / 2, or the top bit of 32 m when imm is one
    S_PASS       = 4'd14,  // prime pass from imm[0], or from exp_bits[0] when imm[1] is set
    S_COUNT_FILL = 4'd15   // loop counter = 32 m - length + 1, doublings from the top bit
  } uset_e;

  // DIGIT MODES
  typedef enum logic [3:0] {
    DG_FIXED = 4'd0,  // table index = digit, product after the last squaring
    DG_ODD   = 4'd1   // table index = odd part, product moved up by its trailing zeros
  } udigit_e;

  // SCANS
  typedef enum logic [3:0] {
    SC_ZEROS  = 4'd0,  // trailing zeros
    SC_LENGTH = 4'd1   // bit length
  } uscan_e;

  // KEY CHECKS
  // A field checked with CK_TOP fills exactly its words: the top bit of its last word is set and
  // the padding word after an odd count is zero.
  typedef enum logic [3:0] {
    CK_TOP      = 4'd0,
    CK_EXPONENT = 4'd1   // odd, at least 3, below 2^32
  } ucheck_e;

  // ALU CONSTANTS
  typedef enum logic [2:0] {
    C_IMM    = 3'd0,
    C_HEADER = 3'd1,  // key header word 0: type 1 and n
    C_LENGTH = 3'd2,  // key record length in slots
    C_TOP    = 3'd3,  // top bit of the scanned length within its word
    C_BITS   = 3'd4   // 32 m, the exponent of R
  } uconst_e;

  // WITNESS FLAGS
  // The position is the bit position of the exponent digit, which the tail of a round takes one
  // bit at a time. A candidate with s above MR_TAIL_BITS never passes.
  typedef enum logic [3:0] {
    FL_MINUS_ONE = 4'd0,  // equal to n - 1 at a position 1 to s
    FL_ONE = 4'd1,  // equal to 1 at position s
    FL_RESULT = 4'd2  // outcome into the equal flag
  } uflag_e;

  // END CODES
  typedef enum logic [3:0] {
    E_OK           = 4'd0,
    E_WITNESS      = 4'd1,  // status OK, result = probable prime
    E_OUT_OF_RANGE = 4'd2,
    E_VERIFY_FAIL  = 4'd3,
    E_UNSUPPORTED  = 4'd4,
    E_BAD_FIELD    = 4'd5,
    E_BAD_SIZE     = 4'd6,
    E_KEY_INVALID  = 4'd7
  } uend_e;

  // MICROINSTRUCTION
  typedef struct packed {
    ukind_e     kind;
    logic [3:0] op;        // operation or mode of the kind
    ureg_e      x;         // MMUL A, ALU x, transfer register
    ureg_e      y;         // MMUL B, ALU y
    ureg_e      d;         // MMUL and ALU destination
    usize_e     size;
    logic       mod_sel;
    logic       to_mod;
    logic       swap;      // exchange ACC and TMP when done
    logic [8:0] imm;       // target, constant, count, or transfer offset in 64-bit words
    logic [1:0] off_w;     // transfer offset, multiples of size / 64
    logic       off_e;     // transfer offset, staged exponent words
    logic [3:0] off_h;     // transfer offset, multiples of a half-size key field
    logic [1:0] off_hs;    // as off_h, second CRT half or second prime only
    logic [1:0] off_f;     // transfer offset, multiples of a full-size key field
    logic [2:0] off_b;     // transfer offset, multiples of a half-size blob field
    logic       off_bs;    // as off_b, second prime only
    uconst_e    constant;
    logic       held;      // no abort at the boundary before this instruction
  } uinst_t;

  // SIZES OF THE JOB
  typedef struct packed {
    srg_pkg::size_bits_t size_bits;
    words_t              m;
    words_t              half;        // m / 2
    words_t              half_even;   // m / 2 rounded up to even
    words_t              exp_words;   // staged exponent, at least two
    words_t              work;        // working size, see S_WORDS
    offset_t             host;        // 64-bit words of an operand
    offset_t             exp_host;    // 64-bit words of the staged exponent
    offset_t             half_field;  // 64-bit words of a half-size key field
    offset_t             full_field;  // 64-bit words of a full-size key field
    offset_t             blob_field;  // 64-bit words of a half-size field of an import blob
  } sizes_t;

  // A selector resolved to a register, with its index when it is a result register.
  typedef struct packed {
    reg_ref_t   where;
    logic       result;
    logic [1:0] index;
  } resolved_t;

endpackage
