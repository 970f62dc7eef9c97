// Job cost and entropy demand, computed while the descriptor is checked.
module srg_qmgr_cost
  import srg_pkg::*;
  import srg_core_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       valid_i,
    input opcode_e    opcode_i,
    input size_bits_t size_bits_i,
    input size_bits_t exp_bits_i,

    output logic                      valid_o,
    output cost_t                     cost_o,
    output logic  [ENTROPY_CNT_W-1:0] entropy_words_o
);

  localparam int unsigned Sizes = CFG.max_operand_bits / HOST_WORD_W + 1;  // indexed by n / 64
  localparam int unsigned SizeW = $clog2(Sizes);
  localparam int unsigned Entries = 1 << SizeW;  // a whole power of two, unused ones zero
  localparam int unsigned MaxM = max_words(CFG);
  localparam int unsigned EntryW = 32;
  localparam int unsigned ProductW = 16;

  typedef logic [Entries-1:0][EntryW-1:0] table_t;

  // CONSTANT TABLES
  // The cost functions of the core package, evaluated once per operand size. A modular
  // exponentiation also depends on its exponent, so its table keeps the part that does not, and
  // the rest is added below in the same terms as the package function.
  function automatic int unsigned product_cycles(int unsigned k);
    return mmul_cycles(2 * k, CFG.num_pe) + 1;
  endfunction

  function automatic int unsigned table_step(int unsigned k);
    return product_cycles(k) + rsa_alu(ALU_COPY, 2 * k) + 1;
  endfunction

  function automatic int unsigned exponent_words(int unsigned exp_bits);
    return (exp_bits > 64) ? 2 * ((exp_bits + 63) >> 6) : 2;
  endfunction

  function automatic table_t product_table();
    table_t entries;
    entries = '0;
    for (int unsigned k = 1; k < Sizes; k++) entries[k] = EntryW'(product_cycles(k));
    return entries;
  endfunction

  function automatic table_t step_table();
    table_t entries;
    entries = '0;
    for (int unsigned k = 1; k < Sizes; k++) entries[k] = EntryW'(table_step(k));
    return entries;
  endfunction

  // rsa_modexp at an exponent of 2 bits (width 1, 2 digits), less its exponent terms
  function automatic table_t modexp_table();
    table_t entries;
    entries = '0;
    for (int unsigned k = 1; k < Sizes; k++) begin
      int unsigned whole;
      whole = 32'(op_cost(CFG, OP_RSA_MODEXP, size_bits_t'(64 * k), size_bits_t'(2), HALF_NONE));
      entries[k] = EntryW'(whole - rsa_xfer(XFER_STAGE_IN, 2) - 5 * 2 -
                           2 * (product_cycles(k) + 1) - 2 * product_cycles(k));
    end
    return entries;
  endfunction

  function automatic table_t fixed_table(opcode_e opcode);
    table_t entries;
    entries = '0;
    for (int unsigned k = 1; k < Sizes; k++) begin
      if (opcode == OP_RSA_CRT_SIGN) begin
        // the scheduler charges both halves at the first dispatch
        entries[k] = EntryW'(op_cost(CFG, opcode, size_bits_t'(64 * k), '0, HALF_FIRST) +
                             op_cost(CFG, opcode, size_bits_t'(64 * k), '0, HALF_SECOND));
      end else begin
        entries[k] = EntryW'(op_cost(CFG, opcode, size_bits_t'(64 * k), '0, HALF_NONE));
      end
    end
    return entries;
  endfunction

  localparam table_t ProductTable = product_table();
  localparam table_t StepTable = step_table();
  localparam table_t ModexpTable = modexp_table();
  localparam table_t WitnessTable = fixed_table(OP_RSA_MR_ROUND);
  localparam table_t SignTable = fixed_table(OP_RSA_CRT_SIGN);
  localparam table_t ImportTable = fixed_table(OP_RSA_IMPORT);

  // LOOKUP AND EXPONENT TERMS
  logic        [   SizeW-1:0] size_index;
  int unsigned                width;
  logic        [ProductW-1:0] digits;
  logic        [ProductW-1:0] exponent_load;

  always_comb begin
    size_index = (32'(size_bits_i >> 6) < Sizes) ? SizeW'(size_bits_i >> 6) : '0;
    width = rsa_window_width(32'(exp_bits_i), 32'(size_bits_i >> 5), MaxM);
    digits = ProductW'(rsa_digits(32'(exp_bits_i), width));
    exponent_load = ProductW'(rsa_xfer(XFER_STAGE_IN, exponent_words(32'(exp_bits_i))));
  end

  logic                           stage_valid_q;
  opcode_e                        opcode_q;
  logic       [       EntryW-1:0] base_q;
  logic       [     ProductW-1:0] product_q;
  logic       [     ProductW-1:0] step_q;
  size_bits_t                     exp_bits_q;
  logic       [              2:0] width_q;
  logic       [     ProductW-1:0] digits_q;
  logic       [     ProductW-1:0] exponent_load_q;
  logic       [ENTROPY_CNT_W-1:0] entropy_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      opcode_q <= OP_RSA_MODEXP;
      base_q <= '0;
      product_q <= '0;
      step_q <= '0;
      exp_bits_q <= '0;
      width_q <= '0;
      digits_q <= '0;
      exponent_load_q <= '0;
      entropy_words_q <= '0;
    end else begin
      stage_valid_q <= valid_i;
      if (valid_i) begin
        opcode_q <= opcode_i;
        product_q <= ProductW'(ProductTable[size_index]);
        step_q <= ProductW'(StepTable[size_index]);
        exp_bits_q <= exp_bits_i;
        width_q <= 3'(width);
        digits_q <= digits;
        exponent_load_q <= exponent_load;
        unique case (opcode_i)
          OP_RSA_MODEXP: base_q <= ModexpTable[size_index];
          OP_RSA_MR_ROUND: base_q <= WitnessTable[size_index];
          OP_RSA_CRT_SIGN: base_q <= SignTable[size_index];
          OP_RSA_IMPORT: base_q <= ImportTable[size_index];
          default: base_q <= '0;
        endcase
        unique case (opcode_i)
          OP_RSA_CRT_SIGN: entropy_words_q <= 1;  // per half
          OP_RSA_IMPORT: entropy_words_q <= 2;
          default: entropy_words_q <= '0;
        endcase
      end
    end
  end

  // EXPONENT TERMS OF A MODULAR EXPONENTIATION
  // table build ((2^width - 2) steps), digit handling and one product per exponent bit
  cost_t modexp_extra;

  always_comb begin
    cost_t table_build;
    table_build = (cost_t'(step_q) << width_q) - (cost_t'(step_q) << 1);
    modexp_extra = cost_t'(exponent_load_q) + table_build + cost_t'(digits_q) * 5
        + cost_t'(exp_bits_q) * (cost_t'(product_q) + 1'b1)
        + cost_t'(digits_q) * cost_t'(product_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      cost_o <= '0;
      entropy_words_o <= '0;
    end else begin
      valid_o <= stage_valid_q;
      if (stage_valid_q) begin
        cost_o <= cost_t'(base_q) + ((opcode_q == OP_RSA_MODEXP) ? modexp_extra : '0);
        entropy_words_o <= entropy_words_q;
      end
    end
  end

endmodule
