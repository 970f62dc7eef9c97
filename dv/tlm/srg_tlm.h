#ifndef SRG_TLM_H
#define SRG_TLM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* STATUS CODES */
enum {
  TLM_OK = 0x00,
  TLM_UNSUPPORTED = 0x01,
  TLM_BAD_OPCODE = 0x02,
  TLM_BAD_FIELD = 0x03,
  TLM_BAD_SIZE = 0x04,
  TLM_KEY_SLOT = 0x05,
  TLM_WINDOW = 0x06,
  TLM_READ_ERROR = 0x07,
  TLM_WRITE_ERROR = 0x08,
  TLM_OUT_OF_RANGE = 0x09,
  TLM_ENTROPY = 0x0A,
  TLM_KEY_INVALID = 0x0B,
  TLM_VERIFY_FAIL = 0x0C,
  TLM_KEY_STATE = 0x10
};

/* SETUP */
void tlm_init(int num_partitions, int num_cores, int num_pe, int max_bits);
void tlm_mem_write(uint64_t addr, uint64_t data);
uint64_t tlm_mem_read(uint64_t addr);
void tlm_set_window(int part, int window, uint64_t base, uint64_t limit, int read, int write);
void tlm_add_error(uint64_t first, uint64_t last, int is_write);
void tlm_clear_errors(void);
void tlm_set_owner(int slot, int owner, int assigned);
void tlm_set_entropy_fail(int fail);

/* RSA_IMPORT takes p, q, dp, dq, qinv and e, computes N and tests the key, and Miller-Rabin
   rounds take the last 64 bits of w - 1 one step at a time. */
void tlm_set_import_computes_n(int on);

/* JOBS */
/* Predicts the job of the descriptor at desc_addr and returns its status. */
int tlm_submit(int part, uint64_t desc_addr);

/* Checks an observed record. 0 when it matches, and tlm_message() tells otherwise. core_runs
   is the number of times the job was seen on a core, or -1 when it is not known. */
int tlm_complete(int part, uint64_t word0, uint64_t word1, int core_runs);
uint64_t tlm_expected_charge(int part, int tag);
const char *tlm_message(void);

/* Expected result buffer of a completed or pending job, by partition and tag. */
int tlm_result_words(int part, int tag);
uint64_t tlm_result_addr(int part, int tag);
uint64_t tlm_result_word(int part, int tag, int index);
int tlm_expected_status(int part, int tag);

/* the status a job must end with after a mid-run event the model does not see */
void tlm_set_expected_status(int part, int tag, int status);

/* A corrupted hand-over of a submitted RSA_CRT_SIGN: VERIFY_FAIL, nothing released, and the
   cost of the failing verify. Returns 0, or 1 for a job it cannot take. */
int tlm_crt_verify_fault(int part, int tag);

/* ALARM
   Causes recorded by the completions seen so far, globally (bit per cause) and per partition
   (bits 4p+3:4p), as ALARM_CAUSE and ALARM_PART read. A partition with a recorded cause is
   halted while CTRL.HALT_ON_ALARM is set. */
uint32_t tlm_alarm_cause(void);
uint32_t tlm_alarm_part(void);
void tlm_alarm_clear(uint32_t causes);
void tlm_set_halt_on_alarm(int on);
int tlm_halted(int part);

/* RING STATE */
void tlm_completion_write_failed(int part);
void tlm_resume(int part);
int tlm_paused(int part);
int tlm_pause_code(int part);
void tlm_part_reset(int part);

/* Zeroizations kept through a partition reset: the slots their records cover, their number,
   and the end of their marks once the engine has run them. */
int tlm_kept_zeroize_slots(void);
int tlm_kept_zeroize_count(void);
void tlm_kept_zeroize_done(void);
int tlm_pending(int part);
int tlm_completed(int part);

/* KEY STORE */
int tlm_record_valid(int slot);

/* COSTS */
int tlm_product_cycles(int m);
int tlm_scrub_cycles(void);
int tlm_key_out_cycles(int w);

#ifdef __cplusplus
}
#endif

#endif
