// Microinstruction format of the ECC sequencer.
package srg_eccseq_pkg;

  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_ecc_curves_pkg::*;

  localparam int unsigned EPC_W = 10;
  localparam int unsigned EREG_W = 6;
  localparam int unsigned EPOS_W = 10;  // bit positions up to 584
  localparam int unsigned EWORD_W = 5;
  localparam int unsigned REG_STRIDE = 20;  // words between operand registers

  typedef logic [EPC_W-1:0] epc_t;
  typedef logic [EREG_W-1:0] ereg_t;
  typedef logic [EPOS_W-1:0] epos_t;
  typedef logic [EWORD_W-1:0] eword_t;

  // REGISTER NUMBERS
  // 0 to 23 bank A and 24 to 47 bank B, REG_STRIDE words apart. A18 to A23 and B18 to B23 are
  // three swap pairs each (k and k + 3), exchanged while the select bit is set.
  localparam ereg_t EREG_B0 = 6'd24;
  localparam ereg_t EREG_R0 = 6'd48;
  localparam ereg_t EREG_R2 = 6'd50;
  localparam ereg_t EREG_TX = 6'd51;  // verify table entry of the digit, X, Y and Z
  localparam ereg_t EREG_TZ = 6'd53;
  localparam int unsigned SWAP_FIRST = 18;

  // INSTRUCTION KINDS
  typedef enum logic [3:0] {
    EK_MMUL  = 4'd0,
    EK_ALU   = 4'd1,
    EK_XFER  = 4'd2,
    EK_LOADC = 4'd3,  // curve constant, one ALU_CONST a word
    EK_BIT   = 4'd4,  // scalar bit or digit at the position
    EK_SET   = 4'd5,
    EK_JUMP  = 4'd6,
    EK_CALL  = 4'd7,
    EK_RET   = 4'd8,
    EK_END   = 4'd9
  } ekind_e;

  // OPERAND SIZES
  typedef enum logic [3:0] {
    EZ_M    = 4'd0,  // curve words
    EZ_H2   = 4'd1,  // a coordinate in host words, as 32-bit words
    EZ_BL   = 4'd2,  // blinded scalar, m + 2
    EZ_E    = 4'd3,  // nonce entropy words
    EZ_HI   = 4'd4,  // nonce words above m
    EZ_TWO  = 4'd5,
    EZ_ONE  = 4'd6,
    EZ_SLOT = 4'd7,
    EZ_HOLD = 4'd8,  // ALU copy as long as a coordinate transfer to the output slot
    EZ_DPAD = 4'd9,  // zeros after d up to the end of its slots
    EZ_QPAD = 4'd10  // zeros after the public point up to the end of its slots
  } esize_e;

  // BIT READS
  typedef enum logic [3:0] {
    EB_PLAIN = 4'd0,
    EB_DIGIT = 4'd1,  // bit of x and bit of y as a two-bit digit
    EB_CLAMP = 4'd2   // RFC 7748 clamping: bit 254 one, bits 2 to 0 zero
  } ebit_e;

  // SEQUENCER REGISTERS
  typedef enum logic [3:0] {
    ES_SEL             = 4'd0,  // select bit from imm
    ES_SEL_XOR_BIT     = 4'd1,
    ES_SEL_BIT         = 4'd2,
    ES_SEL_FLIP        = 4'd3,
    ES_RETRY_EQUAL     = 4'd4,
    ES_FAULT_NOT_EQUAL = 4'd5,  // unless a retry is already pending
    ES_INV             = 4'd6,  // modulus of the inversion from imm
    ES_POS_BLIND       = 4'd7,  // L + 63
    ES_POS_ORDER       = 4'd8,  // L - 1
    ES_POS_LADDER      = 4'd9,  // 254
    ES_POS_INV         = 4'd10  // exponent length - 2
  } eset_e;

  // JUMP CONDITIONS
  typedef enum logic [3:0] {
    EJ_ALWAYS     = 4'd0,
    EJ_NEXT_BIT   = 4'd1,   // step the position down, jump while it was not zero
    EJ_EQUAL      = 4'd2,
    EJ_NOT_EQUAL  = 4'd3,
    EJ_NOT_LESS   = 4'd4,
    EJ_BIT_ZERO   = 4'd5,
    EJ_DIGIT_ZERO = 4'd6,
    EJ_HELD       = 4'd7,   // retry or fault pending
    EJ_NOT_P521   = 4'd8,
    EJ_X25519     = 4'd9,
    EJ_KEYGEN     = 4'd10,
    EJ_NOT_KEYGEN = 4'd11,
    EJ_NO_QPAD    = 4'd12   // the public point fills its slots
  } ejump_e;

  // END CODES
  typedef enum logic [3:0] {
    EE_CHECKED       = 4'd0,  // OK, or RETRY or FAULT as the flags say
    EE_VALID         = 4'd1,  // OK with result 1
    EE_POINT_INVALID = 4'd2,
    EE_KEY_INVALID   = 4'd3,
    EE_SIG_INVALID   = 4'd4,
    EE_FAULT         = 4'd5,
    EE_UNSUPPORTED   = 4'd6
  } eend_e;

  // ALU CONSTANTS
  typedef enum logic [1:0] {
    EC_IMM    = 2'd0,
    EC_HEADER = 2'd1,  // key header word 0: type and curve size
    EC_LENGTH = 2'd2   // key record length in slots
  } econst_e;

  // MICROINSTRUCTION
  typedef struct packed {
    ekind_e       kind;
    logic [3:0]   op;
    ereg_t        x;
    ereg_t        y;
    ereg_t        d;
    eword_t       xw;      // word offset of x
    logic         xw_m;    // x offset by m words
    eword_t       dw;
    logic         dw_m;
    esize_e       size;
    logic [1:0]   mod;     // 0 p, 1 n, 2 the modulus of the inversion
    logic         to_mod;
    logic [31:0]  imm;     // target, constant or transfer offset
    logic [2:0]   off_w;   // transfer offset in coordinates
    logic         off_q;   // transfer offset of the public point in the key record
    logic         off_n;   // transfer offset of the sign blinding word
    curve_const_e cid;
    econst_e      csel;
  } einst_t;

  // CURVE SIZES
  typedef struct packed {
    words_t            m;
    logic [3:0]        host;         // 64-bit words of a coordinate
    logic [EPOS_W-1:0] order_bits;   // L
    logic [EPOS_W-1:0] field_bits;
    logic [3:0]        nonce_words;  // ceil((L + 64) / 64)
    logic [4:0]        key_q;        // record offset of the public point, host words
    words_t            d_pad;        // 32-bit words after d in its slots
    words_t            q_pad;        // 32-bit words after the public point in its slots
    logic [2:0]        slots;
    key_kind_e         kind;
  } curve_sizes_t;

  function automatic curve_sizes_t curve_sizes(curve_e curve);
    curve_sizes_t sizes;
    case (curve)
      CURVE_P384:
      sizes = '{
          m: 12,
          host: 6,
          order_bits: 384,
          field_bits: 384,
          nonce_words: 7,
          key_q: 16,
          d_pad: 4,
          q_pad: 8,
          slots: 4,
          kind: KEY_KIND_P384
      };
      CURVE_P521:
      sizes = '{
          m: 17,
          host: 9,
          order_bits: 521,
          field_bits: 521,
          nonce_words: 10,
          key_q: 24,
          d_pad: 14,
          q_pad: 12,
          slots: 6,
          kind: KEY_KIND_P521
      };
      CURVE_X25519:
      sizes = '{
          m: 8,
          host: 4,
          order_bits: 253,
          field_bits: 255,
          nonce_words: 5,
          key_q: 16,
          d_pad: 8,
          q_pad: 8,
          slots: 3,
          kind: KEY_KIND_X25519
      };
      default:
      sizes = '{
          m: 8,
          host: 4,
          order_bits: 256,
          field_bits: 256,
          nonce_words: 5,
          key_q: 16,
          d_pad: 8,
          q_pad: 0,
          slots: 3,
          kind: KEY_KIND_P256
      };
    endcase
    return sizes;
  endfunction

endpackage
