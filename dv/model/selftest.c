#include <openssl/bn.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

#define MAXW SRG_MODEL_MAX_WORDS
#define WIDE SRG_MODEL_WIDE_WORDS

static long passed;
static long failed;
static BN_CTX *bn_ctx;

/* RANDOM SOURCE */
static uint64_t rng_state = 0x5352470153524701ull;

static uint64_t rand64(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t rand32(void) { return (uint32_t)rand64(); }

static int rand_range(int low, int high) { return low + (int)(rand64() % (uint64_t)(high - low + 1)); }

/* sizes from 32 to max_bits, weighted towards the small end */
static int rand_bits(int max_bits) {
  switch (rand_range(0, 3)) {
    case 0: return rand_range(32, 256 < max_bits ? 256 : max_bits);
    case 1: return rand_range(32, 1024 < max_bits ? 1024 : max_bits);
    default: return rand_range(32, max_bits);
  }
}

/* a random value of exactly bits bits in n limbs */
static void rand_exact(uint32_t *a, int n, int bits) {
  memset(a, 0, sizeof(uint32_t) * (size_t)n);
  for (int i = 0; i < (bits + 31) / 32; i++) a[i] = rand32();
  if (bits % 32) a[(bits - 1) / 32] &= (1u << (bits % 32)) - 1;
  if (bits > 0) a[(bits - 1) / 32] |= 1u << ((bits - 1) % 32);
}

/* a random value below p, with some zero, one and p - 1 values */
static void rand_below(uint32_t *a, const uint32_t *p, int n) {
  uint32_t one[MAXW + 1] = {1};
  switch (rand_range(0, 15)) {
    case 0: memset(a, 0, sizeof(uint32_t) * (size_t)n); return;
    case 1: srg_bn_sub(a, p, one, n); return;
    case 2: memset(a, 0, sizeof(uint32_t) * (size_t)n); a[0] = 1; return;
    default: break;
  }
  uint32_t wide[MAXW + 1];
  for (int i = 0; i < n; i++) wide[i] = rand32();
  srg_bn_divmod(NULL, a, wide, n, p, n);
}

/* OPENSSL BRIDGE */
static BIGNUM *to_bn(const uint32_t *a, int n) {
  unsigned char bytes[4 * (2 * WIDE + 4)];
  for (int i = 0; i < n; i++) {
    for (int b = 0; b < 4; b++) bytes[4 * i + b] = (unsigned char)(a[i] >> (8 * b));
  }
  return BN_lebin2bn(bytes, 4 * n, NULL);
}

static int from_bn(uint32_t *a, int n, const BIGNUM *value) {
  unsigned char bytes[4 * (2 * WIDE + 4)];
  if (BN_num_bytes(value) > 4 * n) return -1;
  if (BN_bn2lebinpad(value, bytes, 4 * n) < 0) return -1;
  for (int i = 0; i < n; i++) {
    a[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 |
           (uint32_t)bytes[4 * i + 2] << 16 | (uint32_t)bytes[4 * i + 3] << 24;
  }
  return 0;
}

static void print_hex(const char *name, const uint32_t *a, int n) {
  fprintf(stderr, "  %s = 0x", name);
  for (int i = n - 1; i >= 0; i--) fprintf(stderr, "%08x", a[i]);
  fprintf(stderr, "\n");
}

static int check_equal_bn(const char *what, const uint32_t *seen, int n, const BIGNUM *expected) {
  uint32_t want[2 * WIDE + 4];
  if (from_bn(want, n, expected) == 0 && srg_bn_cmp(seen, want, n) == 0) {
    passed++;
    return 1;
  }
  failed++;
  if (failed <= 20) {
    fprintf(stderr, "FAIL %s\n", what);
    print_hex("seen", seen, n);
    char *hex = BN_bn2hex(expected);
    fprintf(stderr, "  expected = 0x%s\n", hex);
    OPENSSL_free(hex);
  }
  return 0;
}

static void check(int condition, const char *format, ...) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  if (failed <= 20) {
    va_list args;
    va_start(args, format);
    fprintf(stderr, "FAIL ");
    vfprintf(stderr, format, args);
    fprintf(stderr, "\n");
    va_end(args);
  }
}

/* BN helpers for the independent side */
static BIGNUM *bn_pow2(int bits) {
  BIGNUM *r = BN_new();
  BN_zero(r);
  BN_set_bit(r, bits);
  return r;
}

/* QUOTIENT CONSTANT */
static void test_qinv(void) {
  BIGNUM *modulus = bn_pow2(32);
  BIGNUM *x = BN_new();
  BIGNUM *inverse = BN_new();
  uint32_t fixed[] = {1, 3, 5, 0xFFFFFFFFu, 0x80000001u, 0xFFFFFFFDu};
  for (int i = 0; i < 10000 + 6; i++) {
    uint32_t p0 = i < 6 ? fixed[i] : rand32() | 1;
    uint32_t q = srg_mont_qinv(p0);
    BN_set_word(x, p0);
    BN_mod_inverse(inverse, x, modulus, bn_ctx);
    BN_sub(inverse, modulus, inverse);
    check(BN_get_word(inverse) == q && (uint32_t)(p0 * q) == 0xFFFFFFFFu,
          "qinv p0=%08x q=%08x", p0, q);
  }
  check(srg_mont_qinv(3) == 0x55555555u, "qinv(3) = %08x", srg_mont_qinv(3));
  BN_free(modulus);
  BN_free(x);
  BN_free(inverse);
}

/* PLAIN ARITHMETIC */
static void test_plain(void) {
  uint32_t a[2 * WIDE + 4];
  uint32_t d[WIDE + 1];
  uint32_t quotient[2 * WIDE + 4];
  uint32_t remainder[WIDE + 1];
  uint32_t product[2 * WIDE + 4];
  BIGNUM *bq = BN_new();
  BIGNUM *br = BN_new();
  BIGNUM *bp = BN_new();

  for (int i = 0; i < 4000; i++) {
    int na = rand_range(1, WIDE + 1);
    int nd = rand_range(1, MAXW);
    rand_exact(a, na, rand_range(1, 32 * na));
    rand_exact(d, nd, rand_range(1, 32 * nd));
    if (i % 7 == 0) {
      for (int w = 0; w < nd; w++) d[w] = 0xFFFFFFFFu;
    }
    if (i % 11 == 0 && na >= nd) memcpy(a + na - nd, d, sizeof(uint32_t) * (size_t)nd);
    BIGNUM *ba = to_bn(a, na);
    BIGNUM *bd = to_bn(d, nd);
    BN_div(bq, br, ba, bd, bn_ctx);
    srg_bn_divmod(quotient, remainder, a, na, d, nd);
    check_equal_bn("divmod quotient", quotient, na, bq);
    check_equal_bn("divmod remainder", remainder, nd, br);

    int nb = rand_range(1, MAXW);
    int nc = rand_range(1, MAXW);
    rand_exact(a, nb, rand_range(1, 32 * nb));
    rand_exact(d, nc, rand_range(1, 32 * nc));
    BIGNUM *x = to_bn(a, nb);
    BIGNUM *y = to_bn(d, nc);
    BN_mul(bp, x, y, bn_ctx);
    srg_bn_mul(product, a, nb, d, nc);
    check_equal_bn("mul", product, nb + nc, bp);
    BN_free(ba);
    BN_free(bd);
    BN_free(x);
    BN_free(y);
  }

  /* divisors with a quotient digit estimate that needs the add-back step */
  uint32_t num[3] = {0, 0, 0x80000000u};
  uint32_t den[2] = {1, 0x80000000u};
  srg_bn_divmod(quotient, remainder, num, 3, den, 2);
  BIGNUM *ba = to_bn(num, 3);
  BIGNUM *bd = to_bn(den, 2);
  BN_div(bq, br, ba, bd, bn_ctx);
  check_equal_bn("divmod add-back quotient", quotient, 3, bq);
  check_equal_bn("divmod add-back remainder", remainder, 2, br);
  BN_free(ba);
  BN_free(bd);
  BN_free(bq);
  BN_free(br);
  BN_free(bp);
}

/* MONTGOMERY PRODUCT */
typedef enum { OPERANDS_BELOW, A_ABOVE, B_ABOVE, BOTH_ANY } operand_kind_e;

static void mont_case(const uint32_t *p, int m, operand_kind_e kind) {
  uint32_t a[MAXW + 1];
  uint32_t b[MAXW + 1];
  uint32_t c[MAXW + 1];
  uint32_t raw[MAXW + 1];
  rand_below(a, p, m);
  rand_below(b, p, m);
  if (kind == A_ABOVE || kind == BOTH_ANY) {
    for (int i = 0; i < m; i++) a[i] = rand32();
    if (rand_range(0, 3) == 0) memcpy(a, p, sizeof(uint32_t) * (size_t)m);
  }
  if (kind == B_ABOVE || kind == BOTH_ANY) {
    for (int i = 0; i < m; i++) b[i] = rand32();
  }

  int status = srg_mont_mul(c, a, b, p, m);
  srg_mont_mul_raw(raw, a, b, p, m);
  check(status == 0, "mont_mul status m=%d", m);

  BIGNUM *bp = to_bn(p, m);
  BIGNUM *ba = to_bn(a, m);
  BIGNUM *bb = to_bn(b, m);
  BIGNUM *r = bn_pow2(32 * m);
  BIGNUM *rinv = BN_new();
  BIGNUM *expected = BN_new();
  BN_mod_inverse(rinv, r, bp, bn_ctx);
  BN_mod_mul(expected, ba, bb, bp, bn_ctx);
  BN_mod_mul(expected, expected, rinv, bp, bn_ctx);
  check_equal_bn("mont_mul", c, m, expected);
  check(srg_bn_cmp(c, p, m) < 0, "mont_mul result below p, m=%d", m);

  /* raw result below 2p when at most one operand is at or above p */
  if (kind != BOTH_ANY) {
    BIGNUM *braw = to_bn(raw, m + 1);
    BIGNUM *twice = BN_new();
    BN_lshift1(twice, bp);
    check(BN_cmp(braw, twice) < 0, "mont_mul_raw below 2p, m=%d", m);
    BN_free(braw);
    BN_free(twice);
  }

  /* OpenSSL's own Montgomery product where its R is 2^32m */
  int bits = BN_num_bits(bp);
  if (bits > 1 && ((bits + 63) / 64) * 64 == 32 * m && BN_cmp(ba, bp) < 0 && BN_cmp(bb, bp) < 0) {
    BN_MONT_CTX *mont = BN_MONT_CTX_new();
    BIGNUM *mont_out = BN_new();
    BN_MONT_CTX_set(mont, bp, bn_ctx);
    BN_mod_mul_montgomery(mont_out, ba, bb, mont, bn_ctx);
    check_equal_bn("BN_mod_mul_montgomery", c, m, mont_out);
    BN_free(mont_out);
    BN_MONT_CTX_free(mont);
  }

  BN_free(bp);
  BN_free(ba);
  BN_free(bb);
  BN_free(r);
  BN_free(rinv);
  BN_free(expected);
}

static void test_mont(void) {
  uint32_t p[MAXW + 1];

  for (int i = 0; i < 6000; i++) {
    int bits = rand_bits(4096);
    int m = (bits + 31) / 32;
    if (rand_range(0, 3) == 0) m = rand_range(m, MAXW);
    rand_exact(p, m, bits);
    p[0] |= 1;
    if (bits < 2) continue;
    if (i % 13 == 0) {
      int low = rand_range(1, m);
      for (int w = 0; w < low; w++) p[w] = 0xFFFFFFFFu;
    }
    mont_case(p, m, (operand_kind_e)(i % 4));
  }

  /* p = 3 at several declared lengths */
  for (int m = 1; m <= 8; m++) {
    memset(p, 0, sizeof(p));
    p[0] = 3;
    for (int i = 0; i < 20; i++) mont_case(p, m, (operand_kind_e)(i % 4));
  }

  /* the constants */
  for (int i = 0; i < 200; i++) {
    int bits = rand_bits(4096);
    int m = (bits + 31) / 32;
    rand_exact(p, m, bits);
    p[0] |= 1;
    if (bits < 2) continue;
    uint32_t one[MAXW];
    uint32_t r2[MAXW];
    srg_mont_one(one, p, m);
    srg_mont_r2(r2, p, m);
    BIGNUM *bp = to_bn(p, m);
    BIGNUM *expected = bn_pow2(32 * m);
    BN_mod(expected, expected, bp, bn_ctx);
    check_equal_bn("mont_one", one, m, expected);
    BN_mod_sqr(expected, expected, bp, bn_ctx);
    check_equal_bn("mont_r2", r2, m, expected);
    BN_free(bp);
    BN_free(expected);
  }
}

/* EXPONENTIATION */
static void test_window(void) {
  const int bounds[][3] = {{2, 6, 1},      {7, 34, 2},      {35, 121, 3},     {122, 368, 4},
                           {369, 1043, 5}, {1044, 2048, 6}, {2049, 4160, 6}};
  for (size_t i = 0; i < sizeof(bounds) / sizeof(bounds[0]); i++) {
    for (int l = bounds[i][0]; l <= bounds[i][1]; l++) {
      check(srg_public_window(l) == bounds[i][2], "window for %d bits", l);
    }
  }

  /* a table region of 2,048 words */
  check(srg_public_window_capped(4096, 128, 2048) == 4, "capped window at m = 128");
  check(srg_public_window_capped(4096, 64, 2048) == 5, "capped window at m = 64");
  check(srg_public_window_capped(2048, 33, 2048) == 5, "capped window at m = 33");
  check(srg_public_window_capped(1100, 32, 2048) == 6, "capped window at m = 32");
  check(srg_public_window_capped(20, 128, 2048) == 2, "capped window below the cap");
}

static void test_modexp(void) {
  uint32_t p[MAXW];
  uint32_t base[MAXW];
  uint32_t exp[SRG_MODEL_EXP_WORDS];
  uint32_t r[MAXW];
  BIGNUM *expected = BN_new();

  for (int i = 0; i < 400; i++) {
    int bits = i < 300 ? rand_bits(1024) : rand_bits(4096);
    int m = (bits + 31) / 32;
    if (rand_range(0, 4) == 0) m = rand_range(m, MAXW < m + 4 ? MAXW : m + 4);
    rand_exact(p, m, bits);
    p[0] |= 1;
    if (bits < 2) continue;
    if (i % 5 == 0) {
      for (int w = 0; w < m; w++) base[w] = rand32();
    } else {
      rand_below(base, p, m);
    }
    int ebits = i % 3 == 0 ? rand_range(0, 40) : rand_range(1, bits + 64);
    if (i >= 300) ebits = rand_range(bits / 2, bits);
    memset(exp, 0, sizeof(exp));
    rand_exact(exp, SRG_MODEL_EXP_WORDS, ebits);

    BIGNUM *bp = to_bn(p, m);
    BIGNUM *bb = to_bn(base, m);
    BIGNUM *be = to_bn(exp, SRG_MODEL_EXP_WORDS);
    BN_mod_exp(expected, bb, be, bp, bn_ctx);

    srg_exp_count_t count;
    srg_modexp_public(r, base, exp, ebits, p, m, 0, &count);
    check_equal_bn("modexp public", r, m, expected);

    int k = ebits < 2 ? 1 : srg_public_window(ebits);
    int digits = ebits == 0 ? 0 : (ebits + k - 1) / k;
    int table = k == 1 || ebits == 0 ? 0 : (1 << k) - 2;
    check(count.squarings + count.multiplications <= table + digits * (k + 1) &&
              count.squarings == (k >= 2 && ebits > 0 ? 1 : 0) + (digits > 0 ? digits - 1 : 0) * k,
          "public counts ebits=%d k=%d sqr=%d mul=%d", ebits, k, count.squarings,
          count.multiplications);

    if (bits <= 1024) {
      int forced = rand_range(1, 6);
      srg_modexp_public(r, base, exp, ebits, p, m, forced, NULL);
      check_equal_bn("modexp public forced window", r, m, expected);
    }

    srg_modexp_fixed4(r, base, exp, ebits, p, m, &count);
    check_equal_bn("modexp fixed4", r, m, expected);
    int windows = (ebits + 3) / 4;
    check(count.squarings == 4 * windows + 1 && count.multiplications == windows + 13,
          "fixed4 counts ebits=%d sqr=%d mul=%d", ebits, count.squarings, count.multiplications);

    /* the fixed window sees leading zero bits too */
    srg_modexp_fixed4(r, base, exp, ebits + 9, p, m, NULL);
    check_equal_bn("modexp fixed4 leading zeros", r, m, expected);

    BN_free(bp);
    BN_free(bb);
    BN_free(be);
  }
  BN_free(expected);
}

/* MILLER-RABIN */
/* independent round on BIGNUMs: returns 1 for probable prime, sets the chain index at n - 1 */
static int bn_mr_round(const BIGNUM *n, const BIGNUM *a, int *hit) {
  BIGNUM *n1 = BN_dup(n);
  BIGNUM *d = BN_new();
  BIGNUM *x = BN_new();
  BN_sub_word(n1, 1);
  int s = 0;
  while (!BN_is_bit_set(n1, s)) s++;
  BN_rshift(d, n1, s);
  BN_mod_exp(x, a, d, n, bn_ctx);
  int result = 0;
  *hit = -1;
  if (BN_is_one(x) || BN_cmp(x, n1) == 0) {
    result = 1;
    *hit = 0;
  }
  for (int i = 1; i < s && !result; i++) {
    BN_mod_sqr(x, x, n, bn_ctx);
    if (BN_cmp(x, n1) == 0) {
      result = 1;
      *hit = i;
    }
  }
  BN_free(n1);
  BN_free(d);
  BN_free(x);
  return result;
}

static int trailing_zeros_of_n_minus_1(const BIGNUM *n) {
  int s = 1;
  while (!BN_is_bit_set(n, s)) s++;
  return s;
}

static void mr_case(const BIGNUM *n, const BIGNUM *a, int m, const char *what) {
  uint32_t nl[MAXW];
  uint32_t al[MAXW];
  from_bn(nl, m, n);
  from_bn(al, m, a);
  int hit;
  int expected = bn_mr_round(n, a, &hit);
  int s = trailing_zeros_of_n_minus_1(n);
  int public_squarings;
  int private_squarings;
  int public_result = srg_mr_round(nl, m, al, 1, &public_squarings);
  int private_result = srg_mr_round(nl, m, al, 0, &private_squarings);
  check(public_result == expected && private_result == expected, "%s: result %d %d, expected %d",
        what, public_result, private_result, expected);
  check(private_squarings == s - 1, "%s: private squarings %d, s=%d", what, private_squarings, s);
  check(public_squarings <= s - 1 && (hit < 0 || public_squarings == hit), "%s: public squarings %d, hit %d",
        what, public_squarings, hit);
}

static void test_mr(void) {
  BIGNUM *n = BN_new();
  BIGNUM *q = BN_new();
  BIGNUM *a = BN_new();
  BIGNUM *n1 = BN_new();

  /* primes pass with every base */
  for (int i = 0; i < 40; i++) {
    int bits = rand_range(64, i < 30 ? 512 : 1024);
    BN_generate_prime_ex(n, bits, 0, NULL, NULL, NULL);
    int m = (bits + 31) / 32;
    for (int j = 0; j < 4; j++) {
      BN_rand_range(a, n);
      mr_case(n, a, m, "prime");
    }
  }

  /* odd composites and products of two primes */
  for (int i = 0; i < 200; i++) {
    int bits = rand_range(16, 256);
    int m = (2 * bits + 31) / 32;
    if (i % 2) {
      BN_generate_prime_ex(n, bits, 0, NULL, NULL, NULL);
      BN_generate_prime_ex(q, bits, 0, NULL, NULL, NULL);
      BN_mul(n, n, q, bn_ctx);
    } else {
      BN_rand(n, 2 * bits, BN_RAND_TOP_ONE, BN_RAND_BOTTOM_ODD);
    }
    BN_rand_range(a, n);
    mr_case(n, a, m, "composite");
  }

  /* a chain that reaches n - 1 on its last squaring */
  int found = 0;
  for (int tries = 0; tries < 400 && found < 5; tries++) {
    BN_generate_prime_ex(n, 256, 0, NULL, NULL, NULL);
    int s = trailing_zeros_of_n_minus_1(n);
    if (s < 3) continue;
    for (int j = 0; j < 16 && found < 5; j++) {
      int hit;
      BN_rand_range(a, n);
      if (bn_mr_round(n, a, &hit) && hit == s - 1) {
        uint32_t nl[MAXW];
        uint32_t al[MAXW];
        int squarings;
        from_bn(nl, 8, n);
        from_bn(al, 8, a);
        int result = srg_mr_round(nl, 8, al, 1, &squarings);
        check(result == 1 && squarings == s - 1, "last-squaring chain: result %d squarings %d s %d",
              result, squarings, s);
        result = srg_mr_round(nl, 8, al, 0, &squarings);
        check(result == 1 && squarings == s - 1, "last-squaring chain private: result %d", result);
        found++;
      }
    }
  }
  check(found == 5, "last-squaring chains found: %d", found);

  /* bases 1 and n - 1 */
  BN_set_word(n, 1000003);
  BN_one(a);
  mr_case(n, a, 1, "base 1");
  BN_copy(n1, n);
  BN_sub_word(n1, 1);
  mr_case(n, n1, 1, "base n - 1");

  BN_free(n);
  BN_free(q);
  BN_free(a);
  BN_free(n1);
}

/* RSA CRT */
static void crt_case(const uint32_t *p, const uint32_t *q, const uint32_t *dp, const uint32_t *dq,
                     const uint32_t *qinv, int h, const uint32_t *msg, const BIGNUM *expected,
                     const char *what) {
  uint32_t s[MAXW];
  srg_rsa_crt_sign(s, msg, p, q, dp, dq, qinv, h, 0, 0);
  check_equal_bn(what, s, 2 * h, expected);
  srg_rsa_crt_sign(s, msg, p, q, dp, dq, qinv, h, rand64(), rand64() | 1);
  check_equal_bn(what, s, 2 * h, expected);
}

static void test_crt_random(void) {
  BIGNUM *p = BN_new();
  BIGNUM *q = BN_new();
  BIGNUM *n = BN_new();
  BIGNUM *phi = BN_new();
  BIGNUM *e = BN_new();
  BIGNUM *d = BN_new();
  BIGNUM *dp = BN_new();
  BIGNUM *dq = BN_new();
  BIGNUM *qinv = BN_new();
  BIGNUM *t = BN_new();
  BIGNUM *msg = BN_new();
  BIGNUM *expected = BN_new();

  const int sizes[] = {512, 512, 512, 512, 512, 512, 512, 512, 768, 1024, 1024, 2048};
  for (size_t k = 0; k < sizeof(sizes) / sizeof(sizes[0]); k++) {
    int bits = sizes[k];
    int h = bits / 64;
    BN_set_word(e, 65537);
    do {
      BN_generate_prime_ex(p, bits / 2, 0, NULL, NULL, NULL);
      BN_generate_prime_ex(q, bits / 2, 0, NULL, NULL, NULL);
      BN_mul(n, p, q, bn_ctx);
    } while (BN_num_bits(n) != bits || BN_cmp(p, q) == 0);

    /* q above p exposes s_q >= p in Garner */
    if (k % 2 == 0 && BN_cmp(q, p) < 0) BN_swap(p, q);

    BIGNUM *pm1 = BN_dup(p);
    BIGNUM *qm1 = BN_dup(q);
    BN_sub_word(pm1, 1);
    BN_sub_word(qm1, 1);
    BN_mul(phi, pm1, qm1, bn_ctx);
    if (!BN_mod_inverse(d, e, phi, bn_ctx)) {
      BN_free(pm1);
      BN_free(qm1);
      continue;
    }
    BN_mod(dp, d, pm1, bn_ctx);
    BN_mod(dq, d, qm1, bn_ctx);
    BN_mod_inverse(qinv, q, p, bn_ctx);

    uint32_t lp[MAXW], lq[MAXW], ldp[MAXW], ldq[MAXW], lqinv[MAXW], lmsg[MAXW];
    from_bn(lp, h, p);
    from_bn(lq, h, q);
    from_bn(ldp, h, dp);
    from_bn(ldq, h, dq);
    from_bn(lqinv, h, qinv);

    for (int j = 0; j < 8; j++) {
      const char *what = "crt random";
      switch (j) {
        case 0: BN_zero(msg); what = "crt message 0"; break;
        case 1: BN_copy(msg, n); BN_sub_word(msg, 1); what = "crt message N - 1"; break;
        case 2: BN_rand_range(t, q); BN_mul(msg, p, t, bn_ctx); what = "crt message divisible by p"; break;
        case 3: BN_rand_range(t, p); BN_mul(msg, q, t, bn_ctx); what = "crt message divisible by q"; break;
        default: BN_rand_range(msg, n); break;
      }
      from_bn(lmsg, 2 * h, msg);
      BN_mod_exp(expected, msg, d, n, bn_ctx);
      crt_case(lp, lq, ldp, ldq, lqinv, h, lmsg, expected, what);
    }
    BN_free(pm1);
    BN_free(qm1);
  }

  /* small directed Garner case with s_q above p */
  {
    uint32_t lp[1] = {11}, lq[1] = {13}, ldp[1], ldq[1], lqinv[1] = {6}, lmsg[2];
    /* e = 7, d = 103 for phi = 120 */
    ldp[0] = 103 % 10;
    ldq[0] = 103 % 12;
    for (uint32_t value = 0; value < 143; value++) {
      lmsg[0] = value;
      lmsg[1] = 0;
      BN_set_word(msg, value);
      BN_set_word(d, 103);
      BN_set_word(n, 143);
      BN_mod_exp(expected, msg, d, n, bn_ctx);
      crt_case(lp, lq, ldp, ldq, lqinv, 1, lmsg, expected, "crt p=11 q=13");
    }
  }

  BN_free(p);
  BN_free(q);
  BN_free(n);
  BN_free(phi);
  BN_free(e);
  BN_free(d);
  BN_free(dp);
  BN_free(dq);
  BN_free(qinv);
  BN_free(t);
  BN_free(msg);
  BN_free(expected);
}

/* keys and signatures written by the Python generator, one case per line */
static void test_crt_file(const char *path) {
  FILE *file = fopen(path, "r");
  check(file != NULL, "cannot open %s", path);
  if (!file) return;

  static char line[16384];
  int cases = 0;
  while (fgets(line, sizeof(line), file)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    char *fields[8];
    int count = 0;
    for (char *token = strtok(line, " \n"); token && count < 8; token = strtok(NULL, " \n")) {
      fields[count++] = token;
    }
    check(count == 8, "key file line with %d fields", count);
    if (count != 8) continue;

    int bits = atoi(fields[0]);
    int h = bits / 64;
    BIGNUM *values[7] = {NULL};
    for (int i = 0; i < 7; i++) BN_hex2bn(&values[i], fields[i + 1]);
    uint32_t lp[MAXW], lq[MAXW], ldp[MAXW], ldq[MAXW], lqinv[MAXW], lmsg[MAXW];
    from_bn(lp, h, values[0]);
    from_bn(lq, h, values[1]);
    from_bn(ldp, h, values[2]);
    from_bn(ldq, h, values[3]);
    from_bn(lqinv, h, values[4]);
    from_bn(lmsg, 2 * h, values[5]);
    crt_case(lp, lq, ldp, ldq, lqinv, h, lmsg, values[6], "crt python key");
    for (int i = 0; i < 7; i++) BN_free(values[i]);
    cases++;
  }
  fclose(file);
  check(cases >= 4, "python key cases read: %d", cases);
}

/* HOST WORDS */
static void test_words64(void) {
  uint64_t words[MAXW / 2];
  uint64_t back[MAXW / 2];
  uint32_t limbs[MAXW];
  for (int i = 0; i < 200; i++) {
    int n64 = rand_range(1, MAXW / 2);
    unsigned char bytes[8 * MAXW / 2];
    for (int w = 0; w < n64; w++) {
      words[w] = rand64();
      for (int b = 0; b < 8; b++) bytes[8 * w + b] = (unsigned char)(words[w] >> (8 * b));
    }
    srg_words64_to_limbs(limbs, words, n64);
    srg_limbs_to_words64(back, limbs, n64);
    BIGNUM *expected = BN_lebin2bn(bytes, 8 * n64, NULL);
    check_equal_bn("words64 to limbs", limbs, 2 * n64, expected);
    check(memcmp(words, back, sizeof(uint64_t) * (size_t)n64) == 0, "limbs to words64");
    BN_free(expected);
  }
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: %s KEY_FILE\n", argv[0]);
    return 2;
  }
  bn_ctx = BN_CTX_new();

  test_qinv();
  test_plain();
  test_mont();
  test_window();
  test_modexp();
  test_mr();
  test_crt_random();
  test_crt_file(argv[1]);
  test_words64();

  BN_CTX_free(bn_ctx);
  printf("model: %ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
