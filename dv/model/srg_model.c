#include "srg_model.h"

#include <string.h>

#define LIMB_BITS 32
#define BUF_WORDS (2 * SRG_MODEL_WIDE_WORDS + 4)

/* PLAIN ARITHMETIC */
int srg_bn_cmp(const uint32_t *a, const uint32_t *b, int n) {
  for (int i = n - 1; i >= 0; i--) {
    if (a[i] != b[i]) return a[i] < b[i] ? -1 : 1;
  }
  return 0;
}

int srg_bn_is_zero(const uint32_t *a, int n) {
  for (int i = 0; i < n; i++) {
    if (a[i] != 0) return 0;
  }
  return 1;
}

static int used_words(const uint32_t *a, int n) {
  while (n > 0 && a[n - 1] == 0) n--;
  return n;
}

int srg_bn_bits(const uint32_t *a, int n) {
  n = used_words(a, n);
  if (n == 0) return 0;
  int bits = (n - 1) * LIMB_BITS;
  for (uint32_t top = a[n - 1]; top != 0; top >>= 1) bits++;
  return bits;
}

uint32_t srg_bn_add(uint32_t *r, const uint32_t *a, const uint32_t *b, int n) {
  uint64_t carry = 0;
  for (int i = 0; i < n; i++) {
    uint64_t sum = (uint64_t)a[i] + b[i] + carry;
    r[i] = (uint32_t)sum;
    carry = sum >> LIMB_BITS;
  }
  return (uint32_t)carry;
}

uint32_t srg_bn_sub(uint32_t *r, const uint32_t *a, const uint32_t *b, int n) {
  uint64_t borrow = 0;
  for (int i = 0; i < n; i++) {
    uint64_t diff = (uint64_t)a[i] - b[i] - borrow;
    r[i] = (uint32_t)diff;
    borrow = (diff >> LIMB_BITS) & 1;
  }
  return (uint32_t)borrow;
}

void srg_bn_mul(uint32_t *r, const uint32_t *a, int na, const uint32_t *b, int nb) {
  uint32_t product[BUF_WORDS];
  memset(product, 0, sizeof(uint32_t) * (size_t)(na + nb));
  for (int i = 0; i < na; i++) {
    uint64_t carry = 0;
    for (int j = 0; j < nb; j++) {
      uint64_t t = (uint64_t)a[i] * b[j] + product[i + j] + carry;
      product[i + j] = (uint32_t)t;
      carry = t >> LIMB_BITS;
    }
    product[i + nb] = (uint32_t)carry;
  }
  memcpy(r, product, sizeof(uint32_t) * (size_t)(na + nb));
}

/* LONG DIVISION */
/*
 * Knuth's algorithm D on a normalized divisor. quotient gets na limbs and remainder nd
 * limbs; either may be NULL.
 */
int srg_bn_divmod(uint32_t *quotient, uint32_t *remainder, const uint32_t *a, int na,
                  const uint32_t *d, int nd) {
  if (na < 1 || nd < 1 || na > BUF_WORDS - 2 || nd > BUF_WORDS - 2) return -1;
  int n = used_words(d, nd);
  if (n == 0) return -1;
  int used = used_words(a, na);

  uint32_t q[BUF_WORDS];
  uint32_t rem[BUF_WORDS];
  memset(q, 0, sizeof(q));
  memset(rem, 0, sizeof(rem));

  if (used < n) {
    memcpy(rem, a, sizeof(uint32_t) * (size_t)used);
  } else if (n == 1) {
    uint64_t r = 0;
    for (int i = used - 1; i >= 0; i--) {
      uint64_t cur = (r << LIMB_BITS) | a[i];
      q[i] = (uint32_t)(cur / d[0]);
      r = cur % d[0];
    }
    rem[0] = (uint32_t)r;
  } else {
    /* normalize */
    int shift = 0;
    while (((d[n - 1] << shift) & 0x80000000u) == 0) shift++;
    uint32_t dn[BUF_WORDS];
    uint32_t un[BUF_WORDS];
    for (int i = n - 1; i > 0; i--) {
      dn[i] = shift ? (d[i] << shift) | (d[i - 1] >> (LIMB_BITS - shift)) : d[i];
    }
    dn[0] = d[0] << shift;
    un[used] = shift ? a[used - 1] >> (LIMB_BITS - shift) : 0;
    for (int i = used - 1; i > 0; i--) {
      un[i] = shift ? (a[i] << shift) | (a[i - 1] >> (LIMB_BITS - shift)) : a[i];
    }
    un[0] = a[0] << shift;

    /* quotient digits */
    const uint64_t base = 1ull << LIMB_BITS;
    for (int j = used - n; j >= 0; j--) {
      uint64_t top = ((uint64_t)un[j + n] << LIMB_BITS) | un[j + n - 1];
      uint64_t qhat = top / dn[n - 1];
      uint64_t rhat = top % dn[n - 1];
      while (qhat >= base || qhat * dn[n - 2] > ((rhat << LIMB_BITS) | un[j + n - 2])) {
        qhat--;
        rhat += dn[n - 1];
        if (rhat >= base) break;
      }

      int64_t borrow = 0;
      uint64_t carry = 0;
      for (int i = 0; i < n; i++) {
        uint64_t p = qhat * dn[i] + carry;
        carry = p >> LIMB_BITS;
        int64_t t = (int64_t)un[i + j] - (int64_t)(uint32_t)p - borrow;
        un[i + j] = (uint32_t)t;
        borrow = t < 0 ? 1 : 0;
      }
      int64_t t = (int64_t)un[j + n] - (int64_t)carry - borrow;
      un[j + n] = (uint32_t)t;

      if (t < 0) {
        qhat--;
        uint64_t c = 0;
        for (int i = 0; i < n; i++) {
          uint64_t s = (uint64_t)un[i + j] + dn[i] + c;
          un[i + j] = (uint32_t)s;
          c = s >> LIMB_BITS;
        }
        un[j + n] += (uint32_t)c;
      }
      q[j] = (uint32_t)qhat;
    }

    /* denormalize */
    for (int i = 0; i < n; i++) {
      rem[i] = shift ? (un[i] >> shift) | (un[i + 1] << (LIMB_BITS - shift)) : un[i];
    }
  }

  if (quotient) memcpy(quotient, q, sizeof(uint32_t) * (size_t)na);
  if (remainder) memcpy(remainder, rem, sizeof(uint32_t) * (size_t)nd);
  return 0;
}

/* MODULAR ARITHMETIC */
static int modulus_ok(const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_WIDE_WORDS) return 0;
  if ((p[0] & 1) == 0) return 0;
  return srg_bn_bits(p, m) > 1;
}

int srg_mod_reduce(uint32_t *r, const uint32_t *a, int na, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_WIDE_WORDS || na < 1 || na > SRG_MODEL_WIDE_WORDS + 1) return -1;
  if (srg_bn_is_zero(p, m)) return -1;
  return srg_bn_divmod(NULL, r, a, na, p, m);
}

int srg_mod_add(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_WIDE_WORDS || srg_bn_is_zero(p, m)) return -1;
  uint32_t sum[SRG_MODEL_WIDE_WORDS + 1];
  sum[m] = srg_bn_add(sum, a, b, m);
  return srg_bn_divmod(NULL, r, sum, m + 1, p, m);
}

int srg_mod_sub(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_WIDE_WORDS || srg_bn_is_zero(p, m)) return -1;
  uint32_t ar[SRG_MODEL_WIDE_WORDS];
  uint32_t br[SRG_MODEL_WIDE_WORDS];
  srg_bn_divmod(NULL, ar, a, m, p, m);
  srg_bn_divmod(NULL, br, b, m, p, m);
  if (srg_bn_sub(r, ar, br, m)) srg_bn_add(r, r, p, m);
  return 0;
}

int srg_mod_mul(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || srg_bn_is_zero(p, m)) return -1;
  uint32_t product[2 * SRG_MODEL_MAX_WORDS];
  srg_bn_mul(product, a, m, b, m);
  return srg_bn_divmod(NULL, r, product, 2 * m, p, m);
}

/* MONTGOMERY ARITHMETIC */
uint32_t srg_mont_qinv(uint32_t p0) {
  if ((p0 & 1) == 0) return 0;

  /* p0 is its own inverse mod 8, and each step doubles the correct bits */
  uint32_t x = p0;
  for (int i = 0; i < 4; i++) x *= 2u - p0 * x;
  return 0u - x;
}

int srg_mont_mul_raw(uint32_t *t, const uint32_t *a, const uint32_t *b, const uint32_t *p,
                     int m) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || !modulus_ok(p, m)) return -1;
  uint32_t q = srg_mont_qinv(p[0]);
  uint32_t acc[SRG_MODEL_MAX_WORDS + 2];
  memset(acc, 0, sizeof(uint32_t) * (size_t)(m + 2));

  for (int i = 0; i < m; i++) {
    uint64_t carry = 0;
    for (int j = 0; j < m; j++) {
      uint64_t s = (uint64_t)a[i] * b[j] + acc[j] + carry;
      acc[j] = (uint32_t)s;
      carry = s >> LIMB_BITS;
    }
    uint64_t s = (uint64_t)acc[m] + carry;
    acc[m] = (uint32_t)s;
    acc[m + 1] = (uint32_t)(s >> LIMB_BITS);

    uint32_t u = acc[0] * q;
    s = (uint64_t)u * p[0] + acc[0];
    carry = s >> LIMB_BITS;
    for (int j = 1; j < m; j++) {
      s = (uint64_t)u * p[j] + acc[j] + carry;
      acc[j - 1] = (uint32_t)s;
      carry = s >> LIMB_BITS;
    }
    s = (uint64_t)acc[m] + carry;
    acc[m - 1] = (uint32_t)s;
    acc[m] = acc[m + 1] + (uint32_t)(s >> LIMB_BITS);
  }

  memcpy(t, acc, sizeof(uint32_t) * (size_t)(m + 1));
  return 0;
}

int srg_mont_mul(uint32_t *c, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m) {
  uint32_t t[SRG_MODEL_MAX_WORDS + 1];
  if (srg_mont_mul_raw(t, a, b, p, m)) return -1;
  return srg_bn_divmod(NULL, c, t, m + 1, p, m);
}

static int power_of_two_mod(uint32_t *r, int limbs, const uint32_t *p, int m) {
  uint32_t value[2 * SRG_MODEL_MAX_WORDS + 1];
  memset(value, 0, sizeof(uint32_t) * (size_t)(limbs + 1));
  value[limbs] = 1;
  return srg_bn_divmod(NULL, r, value, limbs + 1, p, m);
}

int srg_mont_one(uint32_t *r, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || !modulus_ok(p, m)) return -1;
  return power_of_two_mod(r, m, p, m);
}

int srg_mont_r2(uint32_t *r, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || !modulus_ok(p, m)) return -1;
  return power_of_two_mod(r, 2 * m, p, m);
}

/* EXPONENTIATION */
int srg_public_window(int exp_bits) {
  if (exp_bits <= 6) return 1;
  if (exp_bits <= 34) return 2;
  if (exp_bits <= 121) return 3;
  if (exp_bits <= 368) return 4;
  if (exp_bits <= 1043) return 5;
  return 6;
}

int srg_public_window_capped(int exp_bits, int m, int table_words) {
  int k = srg_public_window(exp_bits);
  while (k > 1 && (1 << k) * m > table_words) k--;
  return k;
}

static int exp_bit(const uint32_t *exp, int bit) {
  return (exp[bit / LIMB_BITS] >> (bit % LIMB_BITS)) & 1;
}

static int exp_digit(const uint32_t *exp, int ebits, int low, int width) {
  int digit = 0;
  for (int i = width - 1; i >= 0; i--) {
    int bit = low + i;
    digit = (digit << 1) | (bit < ebits ? exp_bit(exp, bit) : 0);
  }
  return digit;
}

/* Montgomery context of one exponentiation */
typedef struct {
  const uint32_t *p;
  int m;
  srg_exp_count_t count;
} mont_ctx_t;

static void ctx_sqr(mont_ctx_t *ctx, uint32_t *r, const uint32_t *a) {
  srg_mont_mul(r, a, a, ctx->p, ctx->m);
  ctx->count.squarings++;
}

static void ctx_mul(mont_ctx_t *ctx, uint32_t *r, const uint32_t *a, const uint32_t *b) {
  srg_mont_mul(r, a, b, ctx->p, ctx->m);
  ctx->count.multiplications++;
}

static int to_mont(uint32_t *r, const uint32_t *a, const uint32_t *p, int m) {
  uint32_t r2[SRG_MODEL_MAX_WORDS];
  uint32_t reduced[SRG_MODEL_MAX_WORDS];
  if (srg_mont_r2(r2, p, m)) return -1;
  srg_bn_divmod(NULL, reduced, a, m, p, m);
  return srg_mont_mul(r, reduced, r2, p, m);
}

static void from_mont(uint32_t *r, const uint32_t *a, const uint32_t *p, int m) {
  uint32_t one[SRG_MODEL_MAX_WORDS];
  memset(one, 0, sizeof(uint32_t) * (size_t)m);
  one[0] = 1;
  srg_mont_mul(r, a, one, p, m);
}

static int exp_args_ok(int ebits, const uint32_t *p, int m) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || !modulus_ok(p, m)) return 0;
  return ebits >= 0 && ebits <= SRG_MODEL_EXP_WORDS * LIMB_BITS;
}

int srg_modexp_public(uint32_t *r, const uint32_t *base, const uint32_t *exp, int ebits,
                      const uint32_t *p, int m, int k, srg_exp_count_t *count) {
  if (!exp_args_ok(ebits, p, m) || k < 0 || k > 6) return -1;
  mont_ctx_t ctx = {p, m, {0, 0}};
  int length = ebits;
  while (length > 0 && !exp_bit(exp, length - 1)) length--;
  if (k == 0) k = srg_public_window(length);

  uint32_t table[64][SRG_MODEL_MAX_WORDS];
  uint32_t acc[SRG_MODEL_MAX_WORDS];
  srg_mont_one(acc, p, m);
  memcpy(table[0], acc, sizeof(uint32_t) * (size_t)m);

  if (length > 0) {
    /* table of base^1 .. base^(2^k - 1) */
    to_mont(table[1], base, p, m);
    int entries = 1 << k;
    if (entries > 2) ctx_sqr(&ctx, table[2], table[1]);
    for (int i = 3; i < entries; i++) ctx_mul(&ctx, table[i], table[i - 1], table[1]);

    /* digits from the top */
    int digits = (length + k - 1) / k;
    int top = exp_digit(exp, length, (digits - 1) * k, k);
    memcpy(acc, table[top], sizeof(uint32_t) * (size_t)m);
    for (int d = digits - 2; d >= 0; d--) {
      for (int i = 0; i < k; i++) ctx_sqr(&ctx, acc, acc);
      int digit = exp_digit(exp, length, d * k, k);
      if (digit != 0) ctx_mul(&ctx, acc, acc, table[digit]);
    }
  }

  from_mont(r, acc, p, m);
  if (count) *count = ctx.count;
  return 0;
}

int srg_modexp_fixed4(uint32_t *r, const uint32_t *base, const uint32_t *exp, int ebits,
                      const uint32_t *p, int m, srg_exp_count_t *count) {
  if (!exp_args_ok(ebits, p, m)) return -1;
  mont_ctx_t ctx = {p, m, {0, 0}};

  /* table of base^0 .. base^15 */
  uint32_t table[16][SRG_MODEL_MAX_WORDS];
  srg_mont_one(table[0], p, m);
  to_mont(table[1], base, p, m);
  ctx_sqr(&ctx, table[2], table[1]);
  for (int i = 3; i < 16; i++) ctx_mul(&ctx, table[i], table[i - 1], table[1]);

  /* one squaring run and one product every window */
  uint32_t acc[SRG_MODEL_MAX_WORDS];
  memcpy(acc, table[0], sizeof(uint32_t) * (size_t)m);
  int windows = (ebits + 3) / 4;
  for (int w = windows - 1; w >= 0; w--) {
    for (int i = 0; i < 4; i++) ctx_sqr(&ctx, acc, acc);
    ctx_mul(&ctx, acc, acc, table[exp_digit(exp, ebits, 4 * w, 4)]);
  }

  from_mont(r, acc, p, m);
  if (count) *count = ctx.count;
  return 0;
}

/* MILLER-RABIN */
int srg_mr_round(const uint32_t *n, int m, const uint32_t *a, int is_public, int *squarings) {
  if (m < 1 || m > SRG_MODEL_MAX_WORDS || !modulus_ok(n, m) || srg_bn_bits(n, m) < 3) return -1;
  uint32_t one[SRG_MODEL_MAX_WORDS];
  uint32_t n_minus_1[SRG_MODEL_MAX_WORDS];
  uint32_t d[SRG_MODEL_MAX_WORDS];
  memset(one, 0, sizeof(uint32_t) * (size_t)m);
  one[0] = 1;
  srg_bn_sub(n_minus_1, n, one, m);

  /* n - 1 = 2^s d */
  int s = 0;
  while (!exp_bit(n_minus_1, s)) s++;
  memset(d, 0, sizeof(uint32_t) * (size_t)m);
  for (int bit = s; bit < m * LIMB_BITS; bit++) {
    if (exp_bit(n_minus_1, bit)) d[(bit - s) / LIMB_BITS] |= 1u << ((bit - s) % LIMB_BITS);
  }

  uint32_t x[SRG_MODEL_MAX_WORDS];
  int dbits = srg_bn_bits(d, m);
  if (is_public) {
    srg_modexp_public(x, a, d, dbits, n, m, 0, NULL);
  } else {
    srg_modexp_fixed4(x, a, d, dbits, n, m, NULL);
  }

  /* squaring chain */
  int probable = srg_bn_cmp(x, one, m) == 0 || srg_bn_cmp(x, n_minus_1, m) == 0;
  int run = 0;
  for (int i = 1; i < s; i++) {
    if (is_public && (probable || srg_bn_cmp(x, one, m) == 0)) break;
    srg_mod_mul(x, x, x, n, m);
    run++;
    if (srg_bn_cmp(x, n_minus_1, m) == 0) probable = 1;
  }

  if (squarings) *squarings = run;
  return probable;
}

/* RSA */
/* e' = e + blind (p - 1), h + 3 limbs */
static void blind_exponent(uint32_t *out, const uint32_t *e, const uint32_t *p, int h,
                           uint64_t blind) {
  uint32_t pm1[SRG_MODEL_MAX_WORDS];
  uint32_t one[SRG_MODEL_MAX_WORDS];
  uint32_t factor[2] = {(uint32_t)blind, (uint32_t)(blind >> LIMB_BITS)};
  uint32_t product[SRG_MODEL_MAX_WORDS + 2];
  uint32_t wide_e[SRG_MODEL_MAX_WORDS + 3];
  memset(one, 0, sizeof(uint32_t) * (size_t)h);
  one[0] = 1;
  srg_bn_sub(pm1, p, one, h);
  srg_bn_mul(product, pm1, h, factor, 2);
  memset(wide_e, 0, sizeof(wide_e));
  memcpy(wide_e, e, sizeof(uint32_t) * (size_t)h);
  product[h + 2] = 0;
  srg_bn_add(out, wide_e, product, h + 3);
}

int srg_rsa_crt_sign(uint32_t *s, const uint32_t *msg, const uint32_t *p, const uint32_t *q,
                     const uint32_t *dp, const uint32_t *dq, const uint32_t *qinv, int h,
                     uint64_t blind_p, uint64_t blind_q) {
  if (h < 1 || 2 * h > SRG_MODEL_MAX_WORDS || !modulus_ok(p, h) || !modulus_ok(q, h)) return -1;
  uint32_t mp[SRG_MODEL_MAX_WORDS];
  uint32_t mq[SRG_MODEL_MAX_WORDS];
  uint32_t sp[SRG_MODEL_MAX_WORDS];
  uint32_t sq[SRG_MODEL_MAX_WORDS];
  uint32_t sq_p[SRG_MODEL_MAX_WORDS];
  uint32_t diff[SRG_MODEL_MAX_WORDS];
  uint32_t t[SRG_MODEL_MAX_WORDS];
  uint32_t wide[SRG_MODEL_MAX_WORDS + 2];
  uint32_t qh[SRG_MODEL_MAX_WORDS];

  /* halves */
  srg_mod_reduce(mp, msg, 2 * h, p, h);
  srg_mod_reduce(mq, msg, 2 * h, q, h);
  if (blind_p == 0 && blind_q == 0) {
    srg_modexp_fixed4(sp, mp, dp, h * LIMB_BITS, p, h, NULL);
    srg_modexp_fixed4(sq, mq, dq, h * LIMB_BITS, q, h, NULL);
  } else {
    uint32_t ep[SRG_MODEL_MAX_WORDS + 3];
    uint32_t eq[SRG_MODEL_MAX_WORDS + 3];
    blind_exponent(ep, dp, p, h, blind_p);
    blind_exponent(eq, dq, q, h, blind_q);
    srg_modexp_fixed4(sp, mp, ep, h * LIMB_BITS + 64, p, h, NULL);
    srg_modexp_fixed4(sq, mq, eq, h * LIMB_BITS + 64, q, h, NULL);
  }

  /* Garner: s_q can exceed p, so it is reduced first */
  srg_mod_reduce(sq_p, sq, h, p, h);
  srg_mod_sub(diff, sp, sq_p, p, h);
  srg_mod_mul(t, diff, qinv, p, h);
  srg_bn_mul(qh, q, h, t, h);
  memset(wide, 0, sizeof(wide));
  memcpy(wide, sq, sizeof(uint32_t) * (size_t)h);
  srg_bn_add(s, qh, wide, 2 * h);
  return 0;
}

/* HOST WORD CONVERSION */
void srg_words64_to_limbs(uint32_t *limbs, const uint64_t *words, int n64) {
  for (int i = 0; i < n64; i++) {
    limbs[2 * i] = (uint32_t)words[i];
    limbs[2 * i + 1] = (uint32_t)(words[i] >> LIMB_BITS);
  }
}

void srg_limbs_to_words64(uint64_t *words, const uint32_t *limbs, int n64) {
  for (int i = 0; i < n64; i++) {
    words[i] = ((uint64_t)limbs[2 * i + 1] << LIMB_BITS) | limbs[2 * i];
  }
}
