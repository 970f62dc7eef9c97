// Key-generation requests, sub-jobs and their ends, with the per-size rules of generation.
package srg_keygen_pkg;
  import srg_pkg::*;

  // TYPES
  localparam int unsigned EXPONENT_W = 32;  // the public exponent e is below 2^32

  typedef logic [EXPONENT_W-1:0] exponent_t;

  // A generation request as the scheduler hands it over, with e read from staging.
  typedef struct packed {
    job_t      job;
    exponent_t exponent;
  } kg_req_t;

  // A sub-job of a context. A finish record uses no core and completes the request with status.
  typedef struct packed {
    job_t    job;
    logic    last;     // its end completes the request
    logic    finish;
    status_e status;   // finish records only
    cost_t   carried;  // cycles of the request's earlier sub-jobs
  } kg_sub_t;

  typedef struct packed {
    part_id_t     part;
    status_e      status;
    result_code_e result;
    cost_t        used;
    logic         aborted;  // dropped or stopped by a partition reset
  } kg_sub_end_t;

  // CONTEXT STEPS
  typedef enum logic [3:0] {
    STEP_IDLE   = 4'd0,
    STEP_CLEAR  = 4'd1,   // zero the record, which also proves every slot is owned
    STEP_DRAW   = 4'd2,   // a prime candidate or a private scalar from entropy
    STEP_SIEVE  = 4'd3,   // small primes, y = (p - 1) mod e, and |p - q| for q
    STEP_INVERT = 4'd4,   // x = y^-1 mod e, stored as e - x
    STEP_ROUNDS = 4'd5,   // Miller-Rabin sub-jobs
    STEP_EXACT  = 4'd6,   // dp or dq = (1 + (p - 1)(e - x)) / e
    STEP_QINV   = 4'd7,   // q^-1 mod p
    STEP_HEADER = 4'd8,
    STEP_FINAL  = 4'd9,   // the sub-job that completes the request
    STEP_ZERO   = 4'd10,  // zeroize and read back
    STEP_FINISH = 4'd11,  // complete the request without a core
    STEP_SWAP   = 4'd12   // exchange p with q and dp with dq when q came out above p
  } kg_step_e;

  typedef enum logic [2:0] {
    OUT_NEXT    = 3'd0,
    OUT_REJECT  = 3'd1,  // draw again
    OUT_ENTROPY = 3'd2,
    OUT_SLOT    = 3'd3,  // a slot of the record is not owned by the partition
    OUT_INVALID = 3'd4,
    OUT_FAULT   = 3'd5,  // zeroization read back a nonzero word
    OUT_ABORTED = 3'd6,
    OUT_YIELD   = 3'd7   // the draw ran out of entropy words and goes on later
  } kg_outcome_e;

  // scalar against the group order, most significant word first
  typedef enum logic [1:0] {
    ORDER_EQUAL = 2'd0,
    ORDER_BELOW = 2'd1,
    ORDER_ABOVE = 2'd2
  } kg_order_e;

  localparam int unsigned KG_DRAWN_W = 6;  // words of a prime at 4,096 bits

  // Draw progress, kept by the context while a draw waits for entropy.
  typedef struct packed {
    logic [KG_DRAWN_W-1:0] words;
    kg_order_e             order;
    logic                  nonzero;
  } kg_draw_t;

  // What the executor needs of a context for one step.
  typedef struct packed {
    part_id_t             part;
    kg_step_e             step;
    logic                 rsa;
    curve_e               curve;
    size_bits_t           size_bits;
    slot_id_t             base;
    logic [KEY_LEN_W-1:0] length;
    exponent_t            exponent;
    logic                 prime;      // 0 for p, 1 for q
    logic                 swap;       // q is above p
    kg_draw_t             draw;
  } kg_ticket_t;

  // OPCODE CLASSES
  function automatic logic is_keygen(opcode_e opcode);
    return opcode == OP_RSA_KEYGEN || opcode == OP_ECC_KEYGEN;
  endfunction

  // RSA RULES
  // Miller-Rabin rounds for a prime of prime_bits bits.
  function automatic logic [3:0] mr_rounds(size_bits_t prime_bits);
    logic [3:0] rounds;
    if (prime_bits < size_bits_t'(1024)) begin
      rounds = 4'd7;
    end else if (prime_bits < size_bits_t'(1536)) begin
      rounds = 4'd5;
    end else begin
      rounds = 4'd4;
    end
    return rounds;
  endfunction

  localparam int unsigned SMALL_PRIMES = 53;  // odd primes 3 to 251
  localparam int unsigned SMALL_PRIME_W = 8;

  typedef logic [SMALL_PRIMES-1:0][SMALL_PRIME_W-1:0] prime_table_t;

  function automatic prime_table_t small_primes();
    prime_table_t table_value;
    int unsigned  count;
    count = 0;
    for (int unsigned value = 3; value < 256; value += 2) begin
      logic prime;
      prime = 1'b1;
      for (int unsigned factor = 3; factor * factor <= value; factor += 2) begin
        if (value % factor == 0) prime = 1'b0;
      end
      if (prime && count < SMALL_PRIMES) begin
        table_value[count] = SMALL_PRIME_W'(value);
        count++;
      end
    end
    return table_value;
  endfunction

  // ENTROPY WORDS OF A SUB-JOB
  localparam int unsigned MR_ENTROPY_MAX = 16;  // the witness, capped at a full buffer
  localparam int unsigned PREP_ENTROPY_WORDS = 3;  // blinding factors for p and q, then the test value

  function automatic logic [ENTROPY_CNT_W-1:0] sub_entropy_words(
      opcode_e opcode, size_bits_t size_bits, curve_e curve);
    int unsigned witness_words;
    logic [ENTROPY_CNT_W-1:0] words;
    witness_words = (int'(size_bits) + 127) >> 7;
    if (witness_words > MR_ENTROPY_MAX) witness_words = MR_ENTROPY_MAX;
    case (opcode)
      OP_KG_MR_ROUND: words = ENTROPY_CNT_W'(witness_words);
      OP_KG_RSA_PREP: words = ENTROPY_CNT_W'(PREP_ENTROPY_WORDS);
      OP_KG_ECC_PUBLIC: words = (curve == CURVE_X25519) ? ENTROPY_CNT_W'(4) : ENTROPY_CNT_W'(1);
      default: words = '0;
    endcase
    return words;
  endfunction

  // CURVES
  localparam int unsigned CURVE_MAX_WORDS = 9;

  function automatic logic [3:0] curve_words(curve_e curve);
    logic [3:0] words;
    case (curve)
      CURVE_P384: words = 4'd6;
      CURVE_P521: words = 4'd9;
      default: words = 4'd4;
    endcase
    return words;
  endfunction

  function automatic size_bits_t curve_bits(curve_e curve);
    size_bits_t bits;
    case (curve)
      CURVE_P384: bits = size_bits_t'(384);
      CURVE_P521: bits = size_bits_t'(521);
      CURVE_X25519: bits = size_bits_t'(255);
      default: bits = size_bits_t'(256);
    endcase
    return bits;
  endfunction

  function automatic logic [KEY_LEN_W-1:0] ecc_record_slots(curve_e curve);
    logic [KEY_LEN_W-1:0] slots;
    case (curve)
      CURVE_P384: slots = KEY_LEN_W'(4);
      CURVE_P521: slots = KEY_LEN_W'(6);
      default: slots = KEY_LEN_W'(3);
    endcase
    return slots;
  endfunction

  function automatic key_kind_e curve_kind(curve_e curve);
    key_kind_e kind;
    case (curve)
      CURVE_P256: kind = KEY_KIND_P256;
      CURVE_P384: kind = KEY_KIND_P384;
      CURVE_P521: kind = KEY_KIND_P521;
      CURVE_X25519: kind = KEY_KIND_X25519;
      default: kind = KEY_KIND_NONE;
    endcase
    return kind;
  endfunction

  // word of the group order n, least significant first; the top word of P-521 holds 9 bits
  function automatic host_word_t curve_order_word(curve_e curve, logic [3:0] index);
    logic [CURVE_MAX_WORDS-1:0][63:0] order;
    case (curve)
      CURVE_P256:
      order = {
        64'h0,
        64'h0,
        64'h0,
        64'h0,
        64'h0,
        64'hFFFF_FFFF_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hBCE6_FAAD_A717_9E84,
        64'hF3B9_CAC2_FC63_2551
      };
      CURVE_P384:
      order = {
        64'h0,
        64'h0,
        64'h0,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hC763_4D81_F437_2DDF,
        64'h581A_0DB2_48B0_A77A,
        64'hECEC_196A_CCC5_2973
      };
      CURVE_P521:
      order = {
        64'h0000_0000_0000_01FF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFA,
        64'h5186_8783_BF2F_966B,
        64'h7FCC_0148_F709_A5D0,
        64'h3BB5_C9B8_899C_47AE,
        64'hBB6F_B71E_9138_6409
      };
      default: order = '0;
    endcase
    return (index < 4'(CURVE_MAX_WORDS)) ? order[index] : '0;
  endfunction

endpackage
