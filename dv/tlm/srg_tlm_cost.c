#include "srg_tlm_cost.h"

static int num_pe = 8;
static int max_words = 128;
static int computes_n;  /* the import computes N on chip, and Miller-Rabin takes the 64-bit tail */

void cost_set_import_computes_n(int on) { computes_n = on; }

void cost_init(int pe, int max_bits) {
  num_pe = pe;
  max_words = max_bits / 32;
}

static int ceil_div(int a, int b) { return (a + b - 1) / b; }

static int max_int(int a, int b) { return a > b ? a : b; }

/* UNIT CYCLES */
int cost_product_cycles(int m) {
  int passes = ceil_div(m, num_pe);
  if (passes == 1) return 4 * m + 9;
  int first = m - (passes - 1) * num_pe;
  return max_int(m + 1, 3 * first + 3) + (passes - 2) * max_int(m + 1, 3 * num_pe + 3) +
         3 * num_pe + m + 9;
}

int cost_scrub_cycles(void) { return 8 * max_words + 1; }

enum { ALU_SHORT, ALU_MODULAR, ALU_LMUL };
enum { XFER_PORT_IN, XFER_PORT_OUT, XFER_SLOT };

#define QINIT 13

static int p(int w) { return cost_product_cycles(w) + 1; }

static int alu(int kind, int w) {
  switch (kind) {
    case ALU_MODULAR:
      return 2 * w + 5;
    case ALU_LMUL:
      return w * w + 8;
    default:
      return w + 5;
  }
}

/* short ALU operations: CMP, COPY, SHR, CONST, ZERO, LADD, LSUB */
static int a_short(int w) { return alu(ALU_SHORT, w); }
static int a_mod(int w) { return alu(ALU_MODULAR, w); }
static int a_lmul(int w) { return alu(ALU_LMUL, w); }

/* STAGE_IN and KEY_IN, KEY_OUT, and the two-cycle-a-word ports (OUT, HO_OUT, HO_IN, ENTROPY_IN) */
static int xfer(int kind, int w) {
  switch (kind) {
    case XFER_PORT_IN:
      return 5 * (w / 2) + 10;
    case XFER_PORT_OUT:
      return 5 * (w / 2) + 11;
    default:
      return w + 4;
  }
}

static int x_in(int w) { return xfer(XFER_PORT_IN, w); }
static int x_key_out(int w) { return xfer(XFER_PORT_OUT, w); }
static int x_slot(int w) { return xfer(XFER_SLOT, w); }

int cost_key_out_cycles(int w) { return x_key_out(w) - 1; }

static uint64_t finish(uint64_t steps) { return steps + (uint64_t)cost_scrub_cycles() + 1; }

/* SHARED BLOCKS */
static uint64_t block_r(int w) { return (uint64_t)(3 * a_short(w) + 2); }

static uint64_t block_q(int w) {
  return (uint64_t)a_short(w) + 3 + (uint64_t)w * (a_mod(w) + 1) + 5ull * (p(w) + 1);
}

static uint64_t window_cycles(int w) { return 5ull * p(w) + 6ull * a_short(w) + 24; }

/* Miller-Rabin round up to its window loop */
static uint64_t mr_head(int w) {
  return (uint64_t)a_short(w) + 2ull * a_short(w) + w + 3 + a_short(w) + a_short(w) + a_mod(w) +
         1 + block_q(w) + 2ull * p(w) + 5ull * a_short(w) + 4 + 7ull * (p(w) + a_short(w) + 1);
}

/* With the tail schedule the windows cover the bits above bit 64 and hold no compare, and each
   of the last 64 bits takes a step of its own that compares first. */
static uint64_t tail_window_cycles(int w) { return 5ull * p(w) + 13; }

static uint64_t tail_step_cycles(int w) { return 2ull * a_short(w) + 2ull * p(w) + 8; }

static uint64_t mr_body(int w) {
  if (computes_n)
    return mr_head(w) + 3 + (8ull * w - 16) * tail_window_cycles(w) + 64ull * tail_step_cycles(w) +
           1;
  return mr_head(w) + 8ull * w * window_cycles(w) + 1;
}

/* RSA_MODEXP */
static int public_window(int exp_bits, int m) {
  int k;
  if (exp_bits <= 6)
    k = 1;
  else if (exp_bits <= 34)
    k = 2;
  else if (exp_bits <= 121)
    k = 3;
  else if (exp_bits <= 368)
    k = 4;
  else if (exp_bits <= 1043)
    k = 5;
  else
    k = 6;
  if (m > max_words / 4 && k > 5) k = 5;
  if (m > max_words / 2 && k > 4) k = 4;
  return k;
}

static int exponent_bit(const uint32_t *exponent, int bit) {
  return (int)((exponent[bit / 32] >> (bit % 32)) & 1u);
}

static int zero_digits(const uint32_t *exponent, int exp_bits, int k) {
  int digits = ceil_div(exp_bits, k);
  int zeros = 0;
  for (int d = 0; d < digits; d++) {
    int top = exp_bits - 1 - d * k;
    int low = top - k + 1;
    if (low < 0) low = 0;
    int value = 0;
    for (int b = low; b <= top; b++) value |= exponent_bit(exponent, b);
    zeros += value == 0;
  }
  return zeros;
}

static uint64_t short_modulus(int m, int w, int c) {
  int t = 0;
  for (int v = m; v > 1; v >>= 1) t++;
  t += 5;
  int u = 0;
  for (int v = m; v; v >>= 1) u += v & 1;
  return (uint64_t)m + 8 + a_short(w) + 3ull * a_short(w) + a_short(m) + 2ull * a_short(1) +
         (uint64_t)c * (a_mod(w) + 1) + a_mod(w) + (uint64_t)t * (p(w) + 6) + (uint64_t)u * p(w) +
         a_short(w);
}

static uint64_t modexp_steps(int n, int exp_bits, int zeros, uint64_t short_part) {
  int m = n / 32;
  int k = public_window(exp_bits, m);
  int digits = ceil_div(exp_bits, k);
  int e_words = 2 * max_int(1, ceil_div(exp_bits, 64));
  uint64_t load = 4 + 3ull * x_in(m) + x_in(e_words) + QINIT + 3ull * a_short(m) + block_q(m);
  uint64_t table =
      (uint64_t)p(m) + a_short(m) + 3 + ((1ull << k) - 2) * (uint64_t)(p(m) + a_short(m) + 1);
  uint64_t loop = (uint64_t)a_short(m) + 3 + 6ull * digits + (uint64_t)exp_bits * (p(m) + 1) +
                  (uint64_t)(digits - zeros) * p(m);
  uint64_t out = (uint64_t)a_short(m) + p(m) + x_slot(m);
  return 2 + load + short_part + table + loop + out;
}

uint64_t cost_modexp_used(int n, const uint32_t *exponent, int exp_bits, int modulus_bits) {
  int m = n / 32;
  int k = public_window(exp_bits, m);
  uint64_t short_part = 0;
  if (modulus_bits < n) {
    int w = ceil_div(modulus_bits, 32);
    short_part = short_modulus(m, w, 32 * w - modulus_bits + 1);
  }
  return finish(modexp_steps(n, exp_bits, zero_digits(exponent, exp_bits, k), short_part));
}

uint64_t cost_modexp_charged(int n, int exp_bits) {
  int m = n / 32;
  return finish(modexp_steps(n, exp_bits, 0, short_modulus(m, m, 32)));
}

/* RSA_MR_ROUND */
static uint64_t mr_wrap(int m) { return 3 + 3ull * x_in(m) + QINIT; }

uint64_t cost_mr_round(int n) {
  int m = n / 32;
  return finish(mr_wrap(m) + mr_body(m));
}

/* Windows run from the top, four bits each. The multiplication of the window holding bit s
   follows its (4 - s mod 4)th squaring, and that of every lower, zero, window its fourth. */
uint64_t cost_mr_round_exit(int n, int s, int pos) {
  int m = n / 32;
  if (computes_n) {
    int step = pos - 1;
    uint64_t cycles = mr_head(m) + 3 + (8ull * m - 16) * tail_window_cycles(m) +
                      (uint64_t)(63 - step) * tail_step_cycles(m) + 2ull * a_short(m) + 3;
    return finish(mr_wrap(m) + cycles + 1);
  }
  int windows = 8 * m;
  int window = pos / 4;
  int step = 4 - pos % 4;
  int multiply_step = window == s / 4 ? 4 - s % 4 : 4;
  uint64_t square_part = (uint64_t)p(m) + a_short(m);
  uint64_t multiply_part = (uint64_t)p(m) + 2ull * a_short(m) + 3;
  uint64_t cycles = (uint64_t)(windows - 1 - window) * window_cycles(m) + 4;
  cycles += (uint64_t)(step - 1) * (square_part + 4);
  if (pos == s) {
    cycles += square_part + 3 + multiply_part;
  } else {
    if (multiply_step < step) cycles += multiply_part;
    cycles += square_part + 2;
  }
  return finish(mr_wrap(m) + mr_head(m) + cycles + 1);
}

uint64_t cost_mr_short_candidate(int n) {
  int m = n / 32;
  return finish(6 + 3ull * x_in(m) + QINIT + a_short(m) + 2ull * a_short(m) + a_short(m) +
                a_short(m) + m);
}

/* RSA_CRT_SIGN */
static uint64_t crt_common(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  return 7 + (uint64_t)x_in(m) + x_in(m) + a_short(m) + 6ull * x_in(eh) + QINIT + 9ull * p(h) +
         2ull * x_key_out(eh) + 6ull * a_short(h) + a_short(h) + a_mod(h) +
         14ull * (p(h) + a_short(h) + 1) + a_short(h) + a_short(h) + x_slot(2) + a_lmul(h) +
         a_short(m) + a_short(m) + (8ull * h + 16) * (5ull * p(h) + 9);
}

uint64_t cost_crt_first(int n) {
  int h = n / 64;
  return finish(2 + crt_common(n) + x_slot(h + h % 2));
}

uint64_t cost_crt_second(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  uint64_t garner = (uint64_t)a_short(m) + 3ull * a_short(h) + 4ull * x_in(eh) + QINIT +
                    3ull * p(h) + x_slot(eh) + a_mod(h) + a_lmul(h) + a_short(m);
  uint64_t verify = 2ull * x_in(m) + QINIT + 2 + block_r(m) + block_q(m) + p(m) +
                    3ull * a_short(m) + 4 + 2ull * (p(m) + a_short(m) + 1) + x_in(2) +
                    16ull * (3ull * p(m) + 7) + a_short(m) + p(m) + a_short(m) + 1 + x_slot(m);
  return finish(2 + crt_common(n) + garner + verify);
}

uint64_t cost_crt_verify_fail(int n) { return cost_crt_second(n) - (uint64_t)x_slot(n / 32); }

uint64_t cost_crt_out_of_range(int n) {
  int m = n / 32;
  return finish(4 + (uint64_t)x_in(m) + x_in(m) + a_short(m));
}

/* RSA_IMPORT */
static uint64_t import_checks_head(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  return 2ull * a_short(m) + 2ull * x_in(eh) + x_in(m) + a_lmul(h);
}

static uint64_t import_checks(int n) {
  return import_checks_head(n) + a_short(n / 32) + 21 + x_in(2);
}

static uint64_t import_fields(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  int fh = 16 * ceil_div(n, 1024);
  int ff = 16 * ceil_div(n, 512);
  return 2ull * x_key_out(fh) + 3ull * (a_short(fh) + x_in(eh) + x_key_out(fh)) +
         2ull * (a_short(ff) + x_in(m) + x_key_out(ff)) + 2;
}

static uint64_t import_prime_round(int n) {
  int h = n / 64;
  int eh = h + h % 2;
  return 3 + 2ull * x_in(eh) + a_short(h) + x_slot(2) + QINIT + mr_body(h);
}

static uint64_t import_prime(int n) {
  int h = n / 64;
  int eh = h + h % 2;
  int fh = 16 * ceil_div(n, 1024);
  uint64_t update = (uint64_t)a_short(fh) + a_short(h) + x_key_out(fh);
  return 3ull * x_in(eh) + 2ull * a_short(h) + 2ull * x_slot(2) + 3 + mr_body(h) + QINIT +
         a_short(h) + a_short(h) + 2 + block_r(h) + block_q(h) + 3 * update + p(h) +
         4ull * a_short(h) + 6 + 14ull * (p(h) + a_short(h) + 1) +
         (8ull * h + 8) * (5ull * p(h) + 9) + 1;
}

static uint64_t import_header(void) {
  return (uint64_t)a_short(16) + 2ull * a_short(1) + a_short(1) + x_key_out(16);
}

/* IMPORT WITH N COMPUTED */
static uint64_t blob_checks_head(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  int ff = 16 * ceil_div(n, 512);
  return 2ull * a_short(m) + 2ull * x_in(eh) + a_lmul(h) + a_short(ff) + a_short(m);
}

static uint64_t blob_checks(int n) { return blob_checks_head(n) + x_in(2) + 20; }

static uint64_t blob_fields(int n) {
  int m = n / 32;
  int eh = m / 2 + (m / 2) % 2;
  int fh = 16 * ceil_div(n, 1024);
  int ff = 16 * ceil_div(n, 512);
  return 2ull * x_key_out(fh) + 3ull * (a_short(fh) + x_in(eh) + x_key_out(fh)) + a_short(ff) +
         2ull * x_key_out(ff) + 2;
}

static uint64_t blob_round(int n) {
  int h = n / 64;
  int eh = h + h % 2;
  return 2ull * x_in(eh) + QINIT + a_short(h) + x_slot(2) + 1 + mr_body(h) + 2;
}

static uint64_t prime_constants(int h) {
  int n = 64 * h;
  int fh = 16 * ceil_div(n, 1024);
  uint64_t update = (uint64_t)a_short(fh) + a_short(h) + x_key_out(fh);
  return 2ull * a_short(h) + block_r(h) + block_q(h) + 3 * update + a_short(h) + x_slot(2) + p(h) +
         4ull * a_short(h) + 10 + 14ull * (p(h) + a_short(h) + 1) +
         (8ull * h + 8) * (5ull * p(h) + 9);
}

static uint64_t consistency_test(int n) {
  int m = n / 32;
  int h = m / 2;
  int eh = h + h % 2;
  int ff = 16 * ceil_div(n, 512);
  uint64_t g = QINIT + 2 + block_r(h) + block_q(h);
  uint64_t half = 3ull * x_in(eh) + g + 2ull * p(h) + 5ull * a_short(h) + 5 +
                  14ull * (p(h) + a_short(h) + 1) + 8ull * h * (5ull * p(h) + 9);
  return 3 + 2ull * a_short(ff) + x_slot(2) + 2ull * a_short(h) + a_short(h) + a_short(h) +
         2 * half + 4ull * x_in(eh) + g + 5ull * p(h) + 3ull * a_short(h) + a_short(h) + a_mod(h) +
         a_lmul(h) + a_short(m) + 2 + 2ull * x_in(m) + QINIT + 2 + block_r(m) + block_q(m) +
         4ull * p(m) + 5ull * a_short(m) + 6 + 16ull * (3ull * p(m) + 7) + a_short(m) + a_short(m) +
         2;
}

static uint64_t discard(int n) {
  int fh = 16 * ceil_div(n, 1024);
  int ff = 16 * ceil_div(n, 512);
  return (uint64_t)a_short(ff) + x_key_out(16) + 11ull * x_key_out(fh) + 2ull * x_key_out(ff);
}

uint64_t cost_import(int n) {
  if (computes_n) {
    int h = n / 64;
    int eh = h + h % 2;
    return finish(2 + blob_checks(n) + blob_fields(n) + 2 * (blob_round(n) + 1) +
                  consistency_test(n) + 2 + 2 * (2ull * x_in(eh) + QINIT + prime_constants(h) + 1) +
                  import_header());
  }
  return finish(2 + import_checks(n) + import_fields(n) + 2 * import_prime(n) + import_header());
}

/* Each check is followed by its jump: the compare of p q with N, the three top-bit checks
   (4 cycles each), then the load of e and its check. */
uint64_t cost_import_check_fail(int n, int check) {
  if (computes_n) {
    uint64_t cycles = blob_checks_head(n);
    if (check == IMPORT_CHECK_EXPONENT)
      cycles += 15 + x_in(2) + 5;
    else
      cycles += 5ull * check;
    return finish(2 + cycles);
  }
  uint64_t cycles = import_checks_head(n) + a_short(n / 32) + 1;
  if (check >= IMPORT_CHECK_P_BITS) cycles += 5ull * (check < IMPORT_CHECK_EXPONENT ? check : 3);
  if (check == IMPORT_CHECK_EXPONENT) cycles += x_in(2) + 5;
  return finish(2 + cycles);
}

uint64_t cost_import_prime_fail(int n, int prime) {
  if (computes_n)
    return finish(2 + blob_checks(n) + blob_fields(n) + (prime + 1) * blob_round(n) + prime +
                  discard(n));
  uint64_t cycles = 2 + import_checks(n) + import_fields(n) + import_prime_round(n);
  if (prime == 1) cycles += import_prime(n);
  return finish(cycles);
}
