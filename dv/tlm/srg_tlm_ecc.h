#ifndef SRG_TLM_ECC_H
#define SRG_TLM_ECC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* STATUS CODES OF THE ECC OPERATIONS */
enum { TLM_POINT_INVALID = 0x0D, TLM_FAULT = 0x0E, TLM_RETRY = 0x0F, TLM_SIG_INVALID = 0x11 };

/* how a job on a core ends, for its cost */
typedef enum {
  END_FULL,
  END_R_ZERO,
  END_R_HIGH,
  END_S_ZERO,
  END_S_HIGH,
  END_KEY_POINT,
  END_PEER_POINT,
  END_D_ZERO,
  END_D_HIGH,
  END_ALL_ZERO,
  END_KEY_X_HIGH,
  END_KEY_Y_HIGH,
  END_PEER_X_HIGH,
  END_PEER_Y_HIGH,
  END_INFINITY,
  END_FAULT
} ecc_end_t;

/* HOOKS FROM THE TRANSACTION-LEVEL MODEL */
void tlm_ecc_init(void);
void tlm_ecc_owner_change(int slot);
void tlm_ecc_overwrite(int first, int length);
/* length of the valid ECC record with its header at slot, 0 when there is none */
int tlm_ecc_record_length(int slot);

/* 1 when the job is an ECC operation, or a zeroization of an ECC record, and ECC is enabled */
int tlm_ecc_claims(int opcode, int slot);

/* predicts the job, returns its status and sets its result code */
int tlm_ecc_submit(int part, uint64_t desc_addr, int *result);

/* checks the charged field of a claimed job's record; 0 when it matches */
int tlm_ecc_complete(int part, uint32_t tag, uint64_t charged, char *message, int size);

/* PROVIDED BY THE TRANSACTION-LEVEL MODEL */
int tlm_window_allows(int part, uint64_t addr, int host_words, int is_write);
int tlm_range_fails(uint64_t addr, int host_words, int is_write);
int tlm_slots_owned(int part, int first, int length);
int tlm_entropy_failed(void);
void tlm_drop_rsa_records(int first, int length);
/* the claim of an import or a generation of length slots at first: OK, KEY_SLOT or KEY_STATE */
int tlm_writer_check(int first, int length);
/* slots of the record that an import or a generation holds at first, 0 when none does */
int tlm_writer_hold_length(int first);

/* TESTBENCH */
/* Until enabled, ECC opcodes are predicted as UNSUPPORTED, as the release without them does. */
void tlm_ecc_enable(int on);

/* A fault provoked in the core of a submitted ECDH or ECDSA_SIGN: FAULT, nothing released, and
   the cost of the FAULT end. Returns 0, or 1 for a job it cannot take. */
int tlm_ecc_fault(int part, uint32_t tag);

/* the entropy words the next submitted job will take, when the testbench controls them */
void tlm_ecc_next_entropy(int index, uint64_t word);

/* the entropy words the design took, in order, and the first of them a signature's nonce used
   (-1 when no run of them, adjacent or stride apart, gives its r) */
void tlm_ecc_taken(uint64_t word);
int tlm_ecc_taken_count(void);
int tlm_ecc_locate_nonce(int part, int tag, int stride);

/* result buffers: expected length, and the words the design wrote, then the check */
int tlm_ecc_buffer_words(int part, int tag, int buffer);
uint64_t tlm_ecc_buffer_addr(int part, int tag, int buffer);
void tlm_ecc_observe(int part, int tag, int buffer, int index, uint64_t word);
int tlm_ecc_check_result(int part, int tag, uint64_t fill);
const char *tlm_ecc_message(void);

/* core-cycles of a job run to its end or to an early end, with digits the nonzero digits of a
   verify */
int64_t tlm_ecc_full_cost(int opcode, int curve, int digits);
int64_t tlm_ecc_end_cost(int opcode, int curve, int digits, ecc_end_t end);

#ifdef __cplusplus
}
#endif

#endif
