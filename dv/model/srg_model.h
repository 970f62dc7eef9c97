#ifndef SRG_MODEL_H
#define SRG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Big numbers are arrays of 32-bit limbs, least significant limb first. A modulus of m
 * limbs may have leading zero limbs. Every function takes its sizes as arguments and reads
 * or writes no limb beyond them, so a caller can pass fixed SystemVerilog arrays of
 * SRG_MODEL_MAX_WORDS words (or SRG_MODEL_WIDE_WORDS for double-length values) through
 * DPI-C, declared as "int unsigned x[N]".
 *
 * Moduli of the modular functions must be odd and above 1. Functions that can refuse their
 * arguments return 0 on success and -1 on a size or argument error.
 */

#define SRG_MODEL_MAX_WORDS 128  /* operand and modulus limbs */
#define SRG_MODEL_WIDE_WORDS 256 /* double-length products */
#define SRG_MODEL_EXP_WORDS 136  /* exponent limbs, with room for a 64-bit blinding term */

/* PLAIN ARITHMETIC */
int srg_bn_cmp(const uint32_t *a, const uint32_t *b, int n);
int srg_bn_is_zero(const uint32_t *a, int n);
int srg_bn_bits(const uint32_t *a, int n);
uint32_t srg_bn_add(uint32_t *r, const uint32_t *a, const uint32_t *b, int n);
uint32_t srg_bn_sub(uint32_t *r, const uint32_t *a, const uint32_t *b, int n);
void srg_bn_mul(uint32_t *r, const uint32_t *a, int na, const uint32_t *b, int nb);
int srg_bn_divmod(uint32_t *quotient, uint32_t *remainder, const uint32_t *a, int na,
                  const uint32_t *d, int nd);

/* MODULAR ARITHMETIC */
/* r (m limbs) = a mod p, a of na limbs (na up to SRG_MODEL_WIDE_WORDS + 1) */
int srg_mod_reduce(uint32_t *r, const uint32_t *a, int na, const uint32_t *p, int m);
int srg_mod_add(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m);
int srg_mod_sub(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m);
int srg_mod_mul(uint32_t *r, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m);

/* MONTGOMERY ARITHMETIC */
/* q = -p0^-1 mod 2^32 for odd p0, 0 for even p0 */
uint32_t srg_mont_qinv(uint32_t p0);

/*
 * c = a b 2^-32m mod p, below p. Any a and b below 2^32m are accepted, so the result is
 * the fully reduced value even where a single final subtraction would not be enough.
 */
int srg_mont_mul(uint32_t *c, const uint32_t *a, const uint32_t *b, const uint32_t *p, int m);

/*
 * The raw word-serial Montgomery result t = (a b + u p) / 2^32m before any subtraction,
 * m + 1 limbs. Below 2p whenever a b < 2^32m p.
 */
int srg_mont_mul_raw(uint32_t *t, const uint32_t *a, const uint32_t *b, const uint32_t *p,
                     int m);

/* 2^32m mod p and 2^64m mod p */
int srg_mont_one(uint32_t *r, const uint32_t *p, int m);
int srg_mont_r2(uint32_t *r, const uint32_t *p, int m);

/* EXPONENTIATION */
/* Product counts of one exponentiation, conversions into and out of Montgomery form excluded */
typedef struct {
  int squarings;
  int multiplications;
} srg_exp_count_t;

/* window width k for a public exponent of l bits */
int srg_public_window(int exp_bits);

/* the same, capped at the largest k whose 2^k entries of m limbs fit in table_words */
int srg_public_window_capped(int exp_bits, int m, int table_words);

/*
 * r = base^exp mod p, base of m limbs (at or above p is allowed), exp of ebits bits.
 * The public schedule builds base^1 .. base^(2^k - 1) (one squaring and 2^k - 3
 * multiplications for k >= 2), takes the top digit from the table, and then runs k
 * squarings and one multiplication per digit, skipping the multiplication of a zero digit.
 * Digits are aligned to bit 0, so the top digit holds the remaining bits. k = 0 selects
 * srg_public_window(bit length of exp).
 */
int srg_modexp_public(uint32_t *r, const uint32_t *base, const uint32_t *exp, int ebits,
                      const uint32_t *p, int m, int k, srg_exp_count_t *count);

/*
 * r = base^exp mod p with the constant-time fixed 4-bit window. The table holds base^0 ..
 * base^15 (one squaring and 13 multiplications), and every one of the ceil(ebits / 4)
 * windows runs four squarings and one multiplication, digit 0 included, starting from one.
 */
int srg_modexp_fixed4(uint32_t *r, const uint32_t *base, const uint32_t *exp, int ebits,
                      const uint32_t *p, int m, srg_exp_count_t *count);

/* MILLER-RABIN */
/*
 * One round on odd n > 3 with base a (m limbs, reduced mod n first). Returns 1 for a
 * probable prime, 0 for composite, -1 on an argument error. With n - 1 = 2^s d, x = a^d
 * mod n is followed by up to s - 1 squarings. A public round stops as soon as x is 1 or
 * n - 1; a private round runs all s - 1 squarings. *squarings receives the squarings run
 * after a^d, and x^d uses the public or the fixed window to match.
 */
int srg_mr_round(const uint32_t *n, int m, const uint32_t *a, int is_public, int *squarings);

/* RSA */
/*
 * CRT signature s = msg^d mod N with halves of h limbs: s_p = msg^dp mod p, s_q = msg^dq
 * mod q, s_q is reduced mod p, then s = s_q + q ((s_p - s_q) qinv mod p). msg, s have 2h
 * limbs and msg must be below N = p q. blind_p and blind_q are 64-bit exponent blinding
 * factors (0 for none): the halves then use dp + blind_p (p - 1) and dq + blind_q (q - 1)
 * with the fixed window.
 */
int srg_rsa_crt_sign(uint32_t *s, const uint32_t *msg, const uint32_t *p, const uint32_t *q,
                     const uint32_t *dp, const uint32_t *dq, const uint32_t *qinv, int h,
                     uint64_t blind_p, uint64_t blind_q);

/* HOST WORD CONVERSION */
/* 64-bit little-endian host words to limbs (2 n64 limbs), and back */
void srg_words64_to_limbs(uint32_t *limbs, const uint64_t *words, int n64);
void srg_limbs_to_words64(uint64_t *words, const uint32_t *limbs, int n64);

#ifdef __cplusplus
}
#endif

#endif
