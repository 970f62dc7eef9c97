#ifndef SRG_TLM_COST_H
#define SRG_TLM_COST_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Every cost is the cycles a job holds a core, dispatch cycle to end report, scrub included. */

void cost_init(int num_pe, int max_bits);

/* The RSA programs in which the import computes N from p and q and checks the key with a
   consistency test, and the Miller-Rabin round takes the last 64 bits one step at a time. */
void cost_set_import_computes_n(int on);
int cost_product_cycles(int m);
int cost_scrub_cycles(void);
int cost_key_out_cycles(int w);

/* RSA_MODEXP of n bits with an exponent of exp_bits bits (limbs, least significant first) and
   a modulus of modulus_bits significant bits. */
uint64_t cost_modexp_used(int n, const uint32_t *exponent, int exp_bits, int modulus_bits);
uint64_t cost_modexp_charged(int n, int exp_bits);

/* RSA_MR_ROUND: the full round, a public round that passes at chain position pos (s for the
   multiplication that gives a^d, below s for a squaring), and a short candidate. */
uint64_t cost_mr_round(int n);
uint64_t cost_mr_round_exit(int n, int s, int pos);
uint64_t cost_mr_short_candidate(int n);

/* RSA_CRT_SIGN halves, a second half whose verify fails, and one half that finds the message
   at or above N */
uint64_t cost_crt_first(int n);
uint64_t cost_crt_second(int n);
uint64_t cost_crt_verify_fail(int n);
uint64_t cost_crt_out_of_range(int n);

/* RSA_IMPORT: the whole job, a consistency check that fails (0 N = p q, 1 to 3 the top bits
   of p, q and N, 4 the public exponent), or a prime that fails its round (0 p, 1 q). */
enum {
  IMPORT_CHECK_PRODUCT = 0,
  IMPORT_CHECK_P_BITS = 1,
  IMPORT_CHECK_Q_BITS = 2,
  IMPORT_CHECK_N_BITS = 3,
  IMPORT_CHECK_EXPONENT = 4
};
uint64_t cost_import(int n);
uint64_t cost_import_check_fail(int n, int check);
uint64_t cost_import_prime_fail(int n, int prime);

#ifdef __cplusplus
}
#endif

#endif
