// Trial-division engine: residues of one prime candidate by the small primes and by e.
module srg_keygen_sieve
  import srg_pkg::*;
  import srg_keygen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      start_i,     // clears every residue and takes e
    input logic      clear_i,     // scrub at the end of a step
    input exponent_t exponent_i,
    input logic      half_top_i,  // the prime's top word holds 32 bits

    // p's top two words before those of q, then the candidate, most significant word first
    input  logic       ref_valid_i,
    input  logic       word_valid_i,
    input  host_word_t word_i,
    output logic       ready_o,

    // valid while ready_o is high after the last word
    output logic      composite_o,
    output exponent_t y_o,          // (candidate - 1) mod e
    output logic      close_o,      // the top words of p and q are too close
    output logic      above_o       // q is above p, valid when close_o is low
);

  localparam int unsigned Lanes = SMALL_PRIMES;
  localparam int unsigned LaneW = SMALL_PRIME_W;
  localparam int unsigned StepBits = 2;
  localparam int unsigned Steps = HOST_WORD_W / StepBits;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned ProductW = LaneW + StepBits;  // r * 4 + bits stays below 2^10
  localparam int unsigned MuW = 9;
  localparam prime_table_t Primes = small_primes();
  localparam int unsigned TopW = 2 * HOST_WORD_W;

  typedef logic [Lanes-1:0][MuW-1:0] mu_table_t;

  function automatic mu_table_t barrett_constants();
    mu_table_t table_value;
    for (int lane = 0; lane < Lanes; lane++) begin
      table_value[lane] = MuW'((1 << ProductW) / int'(Primes[lane]));
    end
    return table_value;
  endfunction

  localparam mu_table_t Mu = barrett_constants();

  // WORD SHIFTER
  logic                      busy_q;
  logic       [   StepW-1:0] step_q;
  host_word_t                word_q;
  logic       [StepBits-1:0] bits;

  assign ready_o = !busy_q;
  assign bits = word_q[HOST_WORD_W-1-:StepBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      word_q <= '0;
    end else if (start_i || clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
      word_q <= '0;
    end else if (word_valid_i && !busy_q) begin
      busy_q <= 1'b1;
      step_q <= '0;
      word_q <= word_i;
    end else if (busy_q) begin
      word_q <= word_q << StepBits;
      step_q <= step_q + 1'b1;
      if (step_q == StepW'(Steps - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // SMALL-PRIME LANES
  // Each lane reduces r * 4 + bits with its Barrett constant floor(2^10 / prime), after which
  // one subtraction is always enough.
  logic [Lanes-1:0][LaneW-1:0] residue_q;
  logic [Lanes-1:0][LaneW-1:0] residue_next;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [ProductW-1:0] value;
    // verilator lint_off UNUSEDSIGNAL
    logic [ProductW+MuW-1:0] estimate_product;  // top bits only
    // verilator lint_on UNUSEDSIGNAL
    logic [MuW-1:0] quotient;
    logic [ProductW-1:0] remainder;

    assign value = {residue_q[lane], bits};
    assign estimate_product = value * Mu[lane];
    assign quotient = estimate_product[ProductW+MuW-1:ProductW];
    assign remainder = value - ProductW'({1'b0, quotient} * {2'b00, Primes[lane]});
    assign residue_next[lane] = (remainder >= ProductW'(Primes[lane]))
        ? LaneW'(remainder - ProductW'(Primes[lane])) : LaneW'(remainder);
  end

  // EXPONENT LANE
  // Shift and subtract, two bits a cycle.
  exponent_t exp_q;
  exponent_t exp_residue_q;
  exponent_t exp_next;

  always_comb begin
    logic [EXPONENT_W:0] modulus;
    logic [EXPONENT_W:0] partial;
    exponent_t reduced;
    modulus  = {1'b0, exp_q};
    partial  = {exp_residue_q, bits[1]};
    reduced  = (partial >= modulus) ? exponent_t'(partial - modulus) : exponent_t'(partial);
    partial  = {reduced, bits[0]};
    exp_next = (partial >= modulus) ? exponent_t'(partial - modulus) : exponent_t'(partial);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_q <= '0;
      exp_residue_q <= '0;
      exp_q <= '0;
    end else if (start_i || clear_i) begin
      residue_q <= '0;
      exp_residue_q <= '0;
      exp_q <= start_i ? exponent_i : '0;
    end else if (busy_q) begin
      residue_q <= residue_next;
      exp_residue_q <= exp_next;
    end
  end

  always_comb begin
    composite_o = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      composite_o |= residue_q[lane] == '0;
    end
  end

  // The candidate is odd, so (candidate - 1) mod e is one below its residue, or e - 1 at zero.
  assign y_o = (exp_residue_q == '0) ? exp_q - exponent_t'(1) : exp_residue_q - exponent_t'(1);

  // TOP WORDS
  // A difference of the top 128 bits of at most 2^28, or of the top 96 bits (32-bit top word) of
  // at most 1, rejects q. Both are stricter than |p - q| > 2^(n/2 - 100). Beyond that margin the
  // sign of the difference orders p and q exactly.
  logic [TopW-1:0] ref_q;
  logic [TopW-1:0] top_q;
  logic [     1:0] seen_q;
  logic [  TopW:0] difference;
  logic [  TopW:0] reverse;  // top words of q minus those of p
  logic [  TopW:0] magnitude;
  logic [  TopW:0] threshold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q  <= '0;
      top_q  <= '0;
      seen_q <= '0;
    end else if (start_i || clear_i) begin
      ref_q  <= '0;
      top_q  <= '0;
      seen_q <= '0;
    end else begin
      if (ref_valid_i) begin
        ref_q <= {ref_q[HOST_WORD_W-1:0], word_i};
      end
      if (word_valid_i && !busy_q && seen_q != 2'd2) begin
        top_q  <= {top_q[HOST_WORD_W-1:0], word_i};
        seen_q <= seen_q + 1'b1;
      end
    end
  end

  // Both differences are formed side by side. Negating the first after its sign is known gave
  // synthesis a chain of two wide carries.
  assign difference = {1'b0, ref_q} - {1'b0, top_q};
  assign reverse    = {1'b0, top_q} - {1'b0, ref_q};
  assign magnitude  = difference[TopW] ? reverse : difference;
  assign threshold  = half_top_i ? (TopW + 1)'(1) : (TopW + 1)'(1) << 28;

  // The comparison is registered to keep the wide subtract off the executor's state update. Each
  // word keeps the sieve busy for Steps cycles, so the registers settle before ready_o returns.
  logic close_q;
  logic above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
      above_q <= 1'b0;
    end else begin
      close_q <= magnitude <= threshold;
      above_q <= difference[TopW];
    end
  end

  assign close_o = close_q;
  assign above_o = above_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  word_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> ready_o)
  else $error("candidate word while the sieve is busy");

  exponent_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> exponent_i[0])
  else $error("sieve started with an even e");
`endif

endmodule
