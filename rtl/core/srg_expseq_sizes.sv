// Operand sizes and window width of a job, decoded at dispatch for the exponentiation sequencer.
module srg_expseq_sizes
  import srg_pkg::*;
  import srg_core_pkg::*;
  import srg_expseq_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input  size_bits_t       size_bits_i,
    input  size_bits_t       exp_bits_i,
    output sizes_t           sizes_o,
    output logic       [2:0] width_o       // window width k
);

  localparam int unsigned M = max_words(CFG);

  // WINDOW WIDTH
  // Optimal widths of "Modular Exponentiation by 2^k-Numeral System" (Table 3), capped so that
  // 2^k - 1 entries and the exponent fit 16 registers of M words.
  function automatic logic [2:0] window_width(size_bits_t exp_bits, words_t words);
    logic [2:0] width;
    if (exp_bits <= 6) width = 3'd1;
    else if (exp_bits <= 34) width = 3'd2;
    else if (exp_bits <= 121) width = 3'd3;
    else if (exp_bits <= 368) width = 3'd4;
    else if (exp_bits <= 1043) width = 3'd5;
    else width = 3'd6;
    if (width == 3'd6 && 32'(words) > M / 4) width = 3'd5;
    if (width == 3'd5 && 32'(words) > M / 2) width = 3'd4;
    return width;
  endfunction

  // JOB SIZES
  words_t  job_words;
  words_t  half_even;
  offset_t exp_host;

  assign job_words = words_t'(size_bits_i >> 5);
  assign half_even = ((job_words >> 1) + words_t'(1)) & ~words_t'(1);
  assign exp_host  = offset_t'((17'(exp_bits_i) + 17'd63) >> 6);

  always_comb begin
    sizes_o.size_bits  = size_bits_i;
    sizes_o.m          = job_words;
    sizes_o.half       = job_words >> 1;
    sizes_o.half_even  = half_even;
    sizes_o.exp_words  = (exp_host == '0) ? words_t'(2) : words_t'(exp_host << 1);
    sizes_o.work       = job_words;
    sizes_o.host       = offset_t'(size_bits_i >> 6);
    sizes_o.exp_host   = exp_host;
    sizes_o.half_field = offset_t'((size_bits_i + 16'd1023) >> 10) << 3;
    sizes_o.full_field = offset_t'((size_bits_i + 16'd511) >> 9) << 3;
    sizes_o.blob_field = offset_t'(half_even) >> 1;
  end

  assign width_o = window_width(exp_bits_i, job_words);

endmodule
