#ifndef SRG_TLM_KEYGEN_H
#define SRG_TLM_KEYGEN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* HOOKS FROM THE TRANSACTION-LEVEL MODEL */
void tlm_kg_init(void);
void tlm_kg_owner_change(int slot);
/* length of the record a generation writes or wrote with its header at slot, 0 when none */
int tlm_kg_record_length(int slot);

/* 1 when the job is a key generation, or names a record that a key generation wrote, and key
   generation is enabled */
int tlm_kg_claims(int opcode, int slot);

/* predicts the job's status; the result words are checked by the testbench */
int tlm_kg_submit(int part, uint64_t desc_addr);

/* checks the charged field of a claimed job's record and takes its status; 0 when it matches */
int tlm_kg_complete(int part, uint32_t tag, int status, uint64_t charged, char *message,
                    int size);

/* TESTBENCH */
/* Until enabled, RSA_KEYGEN and ECC_KEYGEN are predicted as UNSUPPORTED. */
void tlm_kg_enable(int on);

/* Operands are staged word by word, least significant first, then checked with libcrypto. */
void tlm_kg_stage(int buffer, int index, uint64_t word);
void tlm_kg_clear(void);
/* 0 when N has exactly bits bits and s^e mod N equals x (buffers N, x, s) */
int tlm_kg_rsa_check(int bits, uint64_t e);
/* 0 when base^exponent mod modulus (buffers 0 to 2) equals the result in buffer 3 */
int tlm_kg_modexp_check(void);
/* 0 when Q (buffers x, y) lies on the curve */
int tlm_kg_point_check(int curve);
/* 0 when (r, s) (buffers 3, 4) verifies under Q (buffers 0, 1) for the hash in buffer 2 */
int tlm_kg_ecdsa_check(int curve);
/* 0 when the peer's X25519 of its scalar (buffer 1) and the public u (buffer 0) equals the
   shared u (buffer 2) */
int tlm_kg_x25519_check(void);
const char *tlm_kg_message(void);

/* CHOSEN ENTROPY */
/* The words the key-generation FIFO receives, in order. The prediction walks them with the
   rules of the specification and keeps p and q, or d, for the key checks below. */
enum {
  KG_KIND_DIVISION = 0,
  KG_KIND_GCD = 1,
  KG_KIND_COMPOSITE = 2,
  KG_KIND_DEEP = 3,  /* p - 1 has more than 64 factors of two */
  KG_KIND_PRIME = 4,
  KG_KIND_DISTANCE = 5,  /* a q too close to p */
  KG_KIND_RANGE = 6,  /* an ECC draw outside [1, n - 1] */
  KG_KIND_SCALAR = 7
};
void tlm_kg_stream_clear(void);
void tlm_kg_stream_push(uint64_t word);
/* 0 when the stream holds p and q (or d); candidates and Miller-Rabin candidates are listed */
int tlm_kg_rsa_predict(int bits, uint64_t e);
int tlm_kg_ecc_predict(int curve);
int tlm_kg_candidates(void);
int tlm_kg_candidate_kind(int index);
int tlm_kg_candidate_end(int index);  /* stream words drawn up to the end of the candidate */
int tlm_kg_candidate_rounds(int index);  /* Miller-Rabin sub-jobs the candidate takes */
/* The predicted p is the larger prime. 1 when q was drawn above p, so the two were exchanged. */
int tlm_kg_exchanged(void);
/* word index of the predicted p (which 0) or q (which 1), least significant first */
uint64_t tlm_kg_prime_word(int which, int index);
/* 0 when p and q are prime, N (buffer 0) equals p q, and the signature (buffer 2) of the
   message (buffer 1) equals x^d mod N with d = e^-1 mod lcm(p - 1, q - 1) */
int tlm_kg_rsa_key_check(int bits, uint64_t e);
/* 0 when Q (buffers 0, 1) equals d G */
int tlm_kg_ecc_key_check(int curve);
/* 0 when u (buffer 0) is X25519 of the predicted scalar and 9 */
int tlm_kg_x25519_key_check(void);
/* 0 when the shared x (buffer 3) equals x of k Q, with k the host scalar (buffer 2) */
int tlm_kg_ecdh_check(int curve);
/* core-cycles of one KG_MR_ROUND of a key of bits bits */
uint64_t tlm_kg_round_cost(int bits);

#ifdef __cplusplus
}
#endif

#endif
