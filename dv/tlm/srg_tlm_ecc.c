#include "srg_tlm_ecc.h"

#include <stdio.h>
#include <string.h>

#include "../model/srg_ecc_model.h"
#include "../model/srg_model.h"
#include "srg_tlm.h"

#define L SRG_ECC_LIMBS
#define NUM_SLOTS 512
#define MAX_ECC_JOBS 1024
#define ENTROPY_WORDS 16

enum {
  OP_ECDSA_SIGN = 0x10,
  OP_ECDSA_VERIFY = 0x11,
  OP_ECDH = 0x12,
  OP_X25519 = 0x13,
  OP_ECC_KEYGEN = 0x14,
  OP_ECC_IMPORT = 0x15,
  OP_KEY_ZEROIZE = 0x20
};

enum { CHECK_NONE, CHECK_EXACT, CHECK_SIGNATURE };

typedef struct {
  int valid;
  int part;
  int curve;
  int length;
  uint32_t d[L];
  uint32_t qx[L];
  uint32_t qy[L];
} ecc_record_t;

typedef struct {
  int used;
  int part;
  uint32_t tag;
  int opcode;
  int curve;
  int status;
  int on_core;
  ecc_end_t end;
  int digits;  /* nonzero digits of (u1, u2) in a verify */
  int check;
  uint64_t dst[2];
  int dst_words[2];
  uint64_t expected[2][L / 2];
  uint64_t observed[2][L / 2];
  uint32_t hash[L];
  uint32_t qx[L];
  uint32_t qy[L];
} ecc_job_t;

/* STATE */
static int enabled;
static ecc_record_t records[NUM_SLOTS];
static ecc_job_t jobs[MAX_ECC_JOBS];
static int next_job;
static uint64_t next_entropy[ENTROPY_WORDS];
static int next_entropy_count;
static char message[512];
#define MAX_TAKEN 4096
static uint64_t taken[MAX_TAKEN];  /* every entropy word the design took */
static int taken_count;

void tlm_ecc_init(void) {
  memset(records, 0, sizeof(records));
  memset(jobs, 0, sizeof(jobs));
  next_job = 0;
  next_entropy_count = 0;
  taken_count = 0;
  message[0] = 0;
}

void tlm_ecc_enable(int on) { enabled = on; }

const char *tlm_ecc_message(void) { return message; }

/* RECORDS */
static int record_length(int curve) {
  switch (curve) {
    case SRG_CURVE_P384: return 4;
    case SRG_CURVE_P521: return 6;
    default: return 3;
  }
}

void tlm_ecc_overwrite(int first, int length) {
  for (int s = 0; s < NUM_SLOTS; s++) {
    ecc_record_t *record = &records[s];
    if (record->valid && s < first + length && first < s + record->length) record->valid = 0;
  }
}

void tlm_ecc_owner_change(int slot) { tlm_ecc_overwrite(slot, 1); }

int tlm_ecc_record_length(int slot) { return records[slot].valid ? records[slot].length : 0; }

static int is_ecc_opcode(int opcode) {
  return opcode >= OP_ECDSA_SIGN && opcode <= OP_ECC_IMPORT && opcode != OP_ECC_KEYGEN;
}

int tlm_ecc_claims(int opcode, int slot) {
  if (!enabled) return 0;
  if (is_ecc_opcode(opcode)) return 1;
  return opcode == OP_KEY_ZEROIZE && slot < NUM_SLOTS && records[slot].valid;
}

/* DESCRIPTORS */
typedef struct {
  int opcode;
  int curve;
  int bits;
  int slot;
  uint32_t tag;
  int exp_bits;
  uint64_t src[3];
  uint64_t dst[2];
  int reserved;
} ecc_desc_t;

static void parse(ecc_desc_t *desc, uint64_t addr) {
  uint64_t word[8];
  for (int i = 0; i < 8; i++) word[i] = tlm_mem_read(addr + 8ull * (uint64_t)i);
  desc->opcode = (int)(word[0] & 0xFF);
  desc->curve = (int)((word[0] >> 16) & 0xFF);
  desc->bits = (int)((word[0] >> 32) & 0xFFFF);
  desc->slot = (int)((word[0] >> 48) & 0x1FF);
  desc->tag = (uint32_t)word[1];
  desc->exp_bits = (int)((word[1] >> 32) & 0xFFFF);
  for (int i = 0; i < 3; i++) desc->src[i] = word[2 + i] & 0xFFFFFFFFFFull;
  for (int i = 0; i < 2; i++) desc->dst[i] = word[5 + i] & 0xFFFFFFFFFFull;
  desc->reserved = (word[0] & 0xFE000000FF00FE00ull) != 0 || (word[1] >> 48) != 0 ||
                   word[7] != 0;
  for (int i = 2; i < 7; i++) desc->reserved |= (word[i] >> 40) != 0;
}

static void read_value(uint32_t *value, uint64_t addr, int host_words) {
  uint64_t words[L / 2];
  memset(words, 0, sizeof(words));
  for (int i = 0; i < host_words && i < L / 2; i++) words[i] = tlm_mem_read(addr + 8ull * (uint64_t)i);
  memset(value, 0, sizeof(uint32_t) * L);
  srg_words64_to_limbs(value, words, L / 2);
}

/* host words of each operand and result */
static void operand_words(const ecc_desc_t *desc, int w, int src[3], int dst[2]) {
  memset(src, 0, 3 * sizeof(int));
  memset(dst, 0, 2 * sizeof(int));
  switch (desc->opcode) {
    case OP_ECDSA_SIGN:
      src[0] = w;
      dst[0] = w;
      dst[1] = w;
      break;
    case OP_ECDSA_VERIFY:
      src[0] = w;
      src[1] = 2 * w;
      src[2] = 2 * w;
      break;
    case OP_ECDH:
      src[0] = 2 * w;
      dst[0] = w;
      break;
    case OP_X25519:
      src[0] = 4;
      dst[0] = 4;
      break;
    case OP_ECC_IMPORT:
      src[0] = w;
      break;
    default:
      break;
  }
}

static int curve_allowed(int opcode, int curve) {
  switch (opcode) {
    case OP_ECDSA_SIGN:
    case OP_ECDSA_VERIFY:
    case OP_ECDH:
      return curve >= SRG_CURVE_P256 && curve <= SRG_CURVE_P521;
    case OP_X25519:
      return curve == SRG_CURVE_X25519;
    default:
      return curve >= SRG_CURVE_P256 && curve <= SRG_CURVE_X25519;
  }
}

static int needs_entropy(int opcode) {
  return opcode == OP_ECDSA_SIGN || opcode == OP_ECDH || opcode == OP_X25519 ||
         opcode == OP_ECC_IMPORT;
}

/* Descriptor checks in the order of the status table. */
static int validate(int part, const ecc_desc_t *desc, const int src[3], const int dst[2]) {
  int zeroize = desc->opcode == OP_KEY_ZEROIZE;

  /* fields */
  int bad_field = desc->reserved;
  for (int i = 0; i < 3; i++) bad_field |= src[i] && (desc->src[i] & 7);
  for (int i = 0; i < 2; i++) bad_field |= dst[i] && (desc->dst[i] & 7);
  if (!zeroize) bad_field |= !curve_allowed(desc->opcode, desc->curve);
  if (bad_field) return TLM_BAD_FIELD;

  /* sizes come from the curve, so only exp_bits is checked */
  if (desc->exp_bits != 0) return TLM_BAD_SIZE;

  /* key slots, with a record held by an import or a generation ahead of its type */
  const ecc_record_t *record = &records[desc->slot];
  int owned = record->valid && tlm_slots_owned(part, desc->slot, record->length);
  int held = tlm_writer_hold_length(desc->slot);
  int held_status = tlm_slots_owned(part, desc->slot, held) ? TLM_KEY_STATE : TLM_KEY_SLOT;
  switch (desc->opcode) {
    case OP_ECDSA_SIGN:
    case OP_ECDH:
    case OP_X25519:
      if (held) return held_status;
      if (!owned || record->curve != desc->curve) return TLM_KEY_SLOT;
      break;
    case OP_ECC_IMPORT: {
      if (!tlm_slots_owned(part, desc->slot, record_length(desc->curve))) return TLM_KEY_SLOT;
      int claim = tlm_writer_check(desc->slot, record_length(desc->curve));
      if (claim != TLM_OK) return claim;
      break;
    }
    case OP_KEY_ZEROIZE:
      if (held) return held_status;
      if (!owned) return TLM_KEY_SLOT;
      break;
    default:
      break;
  }

  /* windows, then operand reads */
  for (int i = 0; i < 3; i++) {
    if (!tlm_window_allows(part, desc->src[i], src[i], 0)) return TLM_WINDOW;
  }
  for (int i = 0; i < 2; i++) {
    if (!tlm_window_allows(part, desc->dst[i], dst[i], 1)) return TLM_WINDOW;
  }
  for (int i = 0; i < 3; i++) {
    if (tlm_range_fails(desc->src[i], src[i], 0)) return TLM_READ_ERROR;
  }
  return TLM_OK;
}

/* OPERATIONS */
static void expect_value(ecc_job_t *job, int buffer, const uint32_t *value) {
  uint64_t words[L / 2];
  srg_limbs_to_words64(words, value, L / 2);
  memcpy(job->expected[buffer], words, sizeof(words));
}

static int run_sign(ecc_job_t *job, const ecc_desc_t *desc, const srg_curve_t *curve) {
  const ecc_record_t *record = &records[desc->slot];
  read_value(job->hash, desc->src[0], curve->words);
  memcpy(job->qx, record->qx, sizeof(job->qx));
  memcpy(job->qy, record->qy, sizeof(job->qy));
  if (next_entropy_count == 0) {
    job->check = CHECK_SIGNATURE;
    return TLM_OK;
  }

  /* known entropy: the exact r and s, or a retry */
  uint32_t k[L], r[L], s[L];
  srg_ecdsa_nonce(curve, k, next_entropy);
  if (srg_ecdsa_sign(curve, r, s, record->d, job->hash, k)) return TLM_RETRY;
  expect_value(job, 0, r);
  expect_value(job, 1, s);
  job->check = CHECK_EXACT;
  return TLM_OK;
}

static int run_verify(ecc_job_t *job, const ecc_desc_t *desc, const srg_curve_t *curve,
                      int *result) {
  uint32_t hash[L], qx[L], qy[L], r[L], s[L], u1[L], u2[L];
  int w = curve->words;
  read_value(hash, desc->src[0], w);
  read_value(qx, desc->src[1], w);
  read_value(qy, desc->src[1] + 8ull * (uint64_t)w, w);
  read_value(r, desc->src[2], w);
  read_value(s, desc->src[2] + 8ull * (uint64_t)w, w);

  /* the range checks run before the point check, which compares x and y with p first */
  if (srg_bn_is_zero(r, L)) job->end = END_R_ZERO;
  else if (srg_bn_cmp(r, curve->n, L) >= 0) job->end = END_R_HIGH;
  else if (srg_bn_is_zero(s, L)) job->end = END_S_ZERO;
  else if (srg_bn_cmp(s, curve->n, L) >= 0) job->end = END_S_HIGH;
  else if (srg_bn_cmp(qx, curve->p, L) >= 0) job->end = END_KEY_X_HIGH;
  else if (srg_bn_cmp(qy, curve->p, L) >= 0) job->end = END_KEY_Y_HIGH;
  else if (!srg_ecc_on_curve(curve, qx, qy)) job->end = END_KEY_POINT;
  if (job->end == END_FULL) {
    srg_ecdsa_verify_scalars(curve, u1, u2, hash, r, s);
    for (int i = 0; i < curve->order_bits; i++)
      job->digits += (int)(((u1[i / 32] | u2[i / 32]) >> (i % 32)) & 1);
  }

  switch (srg_ecdsa_verify(curve, hash, qx, qy, r, s)) {
    case SRG_VERIFY_VALID:
      *result = 1;
      return TLM_OK;
    case SRG_VERIFY_POINT:
      return TLM_POINT_INVALID;
    case SRG_VERIFY_INFINITY:
      if (job->end == END_FULL) job->end = END_INFINITY;
      return TLM_SIG_INVALID;
    default:
      return TLM_SIG_INVALID;
  }
}

static int run_ecdh(ecc_job_t *job, const ecc_desc_t *desc, const srg_curve_t *curve) {
  uint32_t px[L], py[L], x[L], y[L];
  read_value(px, desc->src[0], curve->words);
  read_value(py, desc->src[0] + 8ull * (uint64_t)curve->words, curve->words);
  if (srg_bn_cmp(px, curve->p, L) >= 0) job->end = END_PEER_X_HIGH;
  else if (srg_bn_cmp(py, curve->p, L) >= 0) job->end = END_PEER_Y_HIGH;
  else if (!srg_ecc_on_curve(curve, px, py)) job->end = END_PEER_POINT;
  if (job->end != END_FULL) return TLM_POINT_INVALID;
  if (srg_ecc_mul(curve, x, y, records[desc->slot].d, px, py)) return TLM_FAULT;
  expect_value(job, 0, x);
  job->check = CHECK_EXACT;
  return TLM_OK;
}

static int run_x25519(ecc_job_t *job, const ecc_desc_t *desc) {
  uint32_t u[L], out[L];
  read_value(u, desc->src[0], 4);
  if (srg_x25519(out, records[desc->slot].d, u)) {
    job->end = END_ALL_ZERO;
    return TLM_POINT_INVALID;
  }
  expect_value(job, 0, out);
  job->check = CHECK_EXACT;
  return TLM_OK;
}

static int run_import(ecc_job_t *job, int part, const ecc_desc_t *desc,
                      const srg_curve_t *curve) {
  ecc_record_t record;
  int length = record_length(desc->curve);
  memset(&record, 0, sizeof(record));
  read_value(record.d, desc->src[0], curve->words);

  /* the slots are written either way, so an old record there is gone */
  tlm_ecc_overwrite(desc->slot, length);
  tlm_drop_rsa_records(desc->slot, length);

  if (desc->curve == SRG_CURVE_X25519) {
    uint32_t nine[L] = {9};
    srg_x25519_clamp(record.d);
    srg_x25519(record.qx, record.d, nine);
  } else {
    if (srg_bn_is_zero(record.d, L)) job->end = END_D_ZERO;
    else if (srg_bn_cmp(record.d, curve->n, L) >= 0) job->end = END_D_HIGH;
    if (job->end != END_FULL) return TLM_KEY_INVALID;
    srg_ecc_mul(curve, record.qx, record.qy, record.d, curve->gx, curve->gy);
  }
  record.valid = 1;
  record.part = part;
  record.curve = desc->curve;
  record.length = length;
  records[desc->slot] = record;
  return TLM_OK;
}

int tlm_ecc_submit(int part, uint64_t desc_addr, int *result) {
  ecc_desc_t desc;
  int src[3], dst[2];
  parse(&desc, desc_addr);
  ecc_job_t *job = &jobs[next_job];
  next_job = (next_job + 1) % MAX_ECC_JOBS;
  memset(job, 0, sizeof(*job));
  job->used = 1;
  job->part = part;
  job->tag = desc.tag;
  job->opcode = desc.opcode;
  job->curve = desc.curve;
  *result = 0;

  const srg_curve_t *curve = srg_ecc_curve(desc.curve);
  operand_words(&desc, curve ? curve->words : 0, src, dst);
  job->status = validate(part, &desc, src, dst);
  if (job->status == TLM_OK && needs_entropy(desc.opcode) && tlm_entropy_failed())
    job->status = TLM_ENTROPY;
  if (job->status != TLM_OK) {
    next_entropy_count = 0;
    return job->status;
  }

  job->on_core = desc.opcode != OP_KEY_ZEROIZE;
  switch (desc.opcode) {
    case OP_ECDSA_SIGN:
      job->status = run_sign(job, &desc, curve);
      break;
    case OP_ECDSA_VERIFY:
      job->status = run_verify(job, &desc, curve, result);
      break;
    case OP_ECDH:
      job->status = run_ecdh(job, &desc, curve);
      break;
    case OP_X25519:
      job->status = run_x25519(job, &desc);
      break;
    case OP_ECC_IMPORT:
      job->status = run_import(job, part, &desc, curve);
      break;
    case OP_KEY_ZEROIZE:
      tlm_ecc_overwrite(desc.slot, 1);
      break;
    default:
      break;
  }
  next_entropy_count = 0;

  /* result writes */
  for (int i = 0; i < 2; i++) {
    job->dst[i] = desc.dst[i];
    job->dst_words[i] = dst[i];
  }
  if (job->status == TLM_OK) {
    for (int i = 0; i < 2; i++) {
      if (tlm_range_fails(desc.dst[i], dst[i], 1)) job->status = TLM_WRITE_ERROR;
    }
  }
  if (job->status != TLM_OK) job->check = CHECK_NONE;
  return job->status;
}

void tlm_ecc_next_entropy(int index, uint64_t word) {
  if (index < 0 || index >= ENTROPY_WORDS) return;
  next_entropy[index] = word;
  if (index + 1 > next_entropy_count) next_entropy_count = index + 1;
}

/* NONCE SEARCH */
void tlm_ecc_taken(uint64_t word) {
  if (taken_count < MAX_TAKEN) taken[taken_count++] = word;
}

int tlm_ecc_taken_count(void) { return taken_count; }

static ecc_job_t *find(int part, uint32_t tag);

/* The index of the first taken word of the nonce that gives the observed r, or -1. The words
   are looked for one after another and stride apart, latest first, because k and n - k give the
   same r. A run taken in reverse order is reported as MAX_TAKEN plus its first index. */
int tlm_ecc_locate_nonce(int part, int tag, int stride) {
  ecc_job_t *job = find(part, (uint32_t)tag);
  if (!job || job->opcode != OP_ECDSA_SIGN) return -1;
  const srg_curve_t *curve = srg_ecc_curve(job->curve);
  int words = (curve->order_bits + 64 + 63) / 64;
  int strides[2] = {1, stride > 1 ? stride : 1};
  uint32_t r[L], k[L], x[L], y[L], xr[L];
  uint64_t observed[L / 2];
  memset(observed, 0, sizeof(observed));
  memcpy(observed, job->observed[0], sizeof(uint64_t) * (size_t)curve->words);
  srg_words64_to_limbs(r, observed, L / 2);
  for (int reverse = 0; reverse < 2; reverse++) {
    for (int step = 0; step < 2; step++) {
      int span = strides[step] * (words - 1) + 1;
      for (int first = taken_count - span; first >= 0; first--) {
        uint64_t window[L / 2];
        memset(window, 0, sizeof(window));
        for (int i = 0; i < words; i++)
          window[i] = taken[first + strides[step] * (reverse ? words - 1 - i : i)];
        srg_ecdsa_nonce(curve, k, window);
        if (srg_bn_is_zero(k, L)) continue;
        srg_ecc_mul(curve, x, y, k, curve->gx, curve->gy);
        srg_ecc_mod_order(curve, xr, x);
        if (srg_bn_cmp(xr, r, L) == 0) return reverse * MAX_TAKEN + first;
      }
    }
  }
  return -1;
}

/* COMPLETIONS */
static ecc_job_t *find(int part, uint32_t tag) {
  for (int i = 0; i < MAX_ECC_JOBS; i++) {
    int at = (next_job - 1 - i + 2 * MAX_ECC_JOBS) % MAX_ECC_JOBS;
    if (jobs[at].used && jobs[at].part == part && jobs[at].tag == tag) return &jobs[at];
  }
  return NULL;
}

/* COSTS */
/* Unit steps of the core, each with the cycle that issues it */
static int64_t product(int m) { return (int64_t)tlm_product_cycles(m) + 1; }
static int64_t modular(int m) { return 2 * m + 5; }
static int64_t lin(int words) { return words + 5; }
static int64_t lmul(int words) { return (int64_t)words * words + 8; }
static int64_t key_in(int words) { return 5 * (words / 2) + 10; }
static int64_t key_out(int words) { return 5 * (words / 2) + 11; }
static int64_t out(int words) { return words + 4; }
static int64_t constant(int m) { return 6 * m; }

/* zeros written after a record field of words 32-bit words, up to the end of its last slot */
static int field_pad(int words) { return (words + 15) / 16 * 16 - words; }

#define QINIT_CYCLES 12

static int ones_below_top(const uint32_t *value) {
  int count = 0;
  for (int i = srg_bn_bits(value, L) - 2; i >= 0; i--) count += (int)((value[i / 32] >> (i % 32)) & 1);
  return count;
}

/* exponent bits below the top bit set in p - 2 or n - 2 */
static int inverse_ones(const uint32_t *modulus) {
  uint32_t two[L] = {2};
  uint32_t exponent[L];
  srg_bn_sub(exponent, modulus, two, L);
  return ones_below_top(exponent);
}

static int64_t invert(int m, int bits, int ones) {
  return lin(m) + 2 + (int64_t)(bits - 1) * (product(m) + 6) + (int64_t)ones * product(m) +
         (int64_t)(bits - 1 - ones) * lin(m);
}

/* program cycles of a P-curve job that runs to its end */
static int64_t p_curve_program(const ecc_job_t *job, const srg_curve_t *curve) {
  int m = curve->limbs;
  int c = 2 * curve->words;
  int order_bits = curve->order_bits;
  int nonce_words = (order_bits + 64 + 63) / 64;
  int ones_p = inverse_ones(curve->p);
  int ones_n = inverse_ones(curve->n);
  int64_t mask = curve->id == SRG_CURVE_P521 ? 4 * lin(1) + 2 * lmul(1) : 0;
  int64_t scalar_mult = 3 + 3 * lin(m) + (int64_t)(order_bits + 64) *
                                              (27 * product(m) + 50 * modular(m) + 35 * lin(m) + 6);
  int64_t common = 2 * (QINIT_CYCLES + 1) + out(2) + lmul(m) + 2 * lin(m + 2) + lin(2) +
                   6 * lin(c) + scalar_mult + invert(m, curve->field_bits, ones_p);
  switch (job->opcode) {
    case OP_ECDSA_SIGN:
      return 31 * product(m) + out(2 * nonce_words) + 2 * key_in(c) + 2 * out(c) + 25 +
             4 * lin(c) + lin(2 * nonce_words - m) + 39 * lin(m) + 13 * constant(m) +
             6 * modular(m) + 2 * mask + invert(m, order_bits, ones_n) + common;
    case OP_ECDH:
      return 18 * product(m) + 3 * key_in(c) + out(c) + 19 + 5 * lin(c) + 25 * lin(m) +
             7 * constant(m) + 4 * modular(m) + common;
    case OP_ECC_IMPORT:
      return 18 * product(m) + key_in(c) + key_out(16) + 3 * key_out(c) + 24 + 9 * lin(c) +
             26 * lin(m) + 2 * lin(1) + lin(16) + 10 * constant(m) + 4 * modular(m) +
             key_out(field_pad(c)) + (field_pad(2 * c) ? key_out(field_pad(2 * c)) : 0) + common;
    default:
      return 47 * product(m) + 2 * (QINIT_CYCLES + 1) + 5 * key_in(c) + 31 + 17 * lin(c) +
             75 * lin(m) + 13 * constant(m) + 35 * modular(m) + mask +
             invert(m, curve->field_bits, ones_p) + invert(m, order_bits, ones_n) +
             (int64_t)order_bits * (13 * product(m) + 21 * modular(m) + 10 * lin(m) + 7) +
             (int64_t)job->digits * (14 * product(m) + 29 * modular(m) + 22 * lin(m) + 1);
  }
}

/* program cycles of the early ends, from the curve setup */
static int64_t p_curve_early_program(const ecc_job_t *job, const srg_curve_t *curve) {
  int m = curve->limbs;
  int c = 2 * curve->words;
  int order_bits = curve->order_bits;
  int64_t mask = curve->id == SRG_CURVE_P521 ? 4 * lin(1) + 2 * lmul(1) : 0;
  int64_t setup = 2 * (QINIT_CYCLES + 1) + 2 * product(m) + 5 * constant(m) + 6 * lin(c) +
                  4 * lin(m) + 2;
  int64_t curve_check = 7 * lin(m) + 6 * product(m) + 2 * modular(m);
  switch (job->end) {
    case END_R_ZERO:
    case END_R_HIGH:
    case END_S_ZERO:
    case END_S_HIGH: {
      int k = job->end - END_R_ZERO + 1;
      return setup + 2 * key_in(c) + (k + 1) * lin(c) + constant(m) + k + 2;
    }
    case END_KEY_POINT:
      return setup + 4 * key_in(c) + 7 * lin(c) + curve_check + constant(m) + 11;
    case END_PEER_POINT: return setup + 2 * key_in(c) + 2 * lin(c) + curve_check + 7;
    case END_D_ZERO: return setup + key_in(c) + lin(c) + 4;
    case END_D_HIGH: return setup + key_in(c) + 3 * lin(c) + constant(m) + 5;
    case END_PEER_X_HIGH: return setup + 2 * key_in(c) + lin(c) + lin(m) + 6;
    case END_PEER_Y_HIGH: return setup + 2 * key_in(c) + 2 * lin(c) + lin(m) + 7;
    case END_KEY_X_HIGH: return setup + 4 * key_in(c) + 6 * lin(c) + lin(m) + constant(m) + 10;
    case END_KEY_Y_HIGH: return setup + 4 * key_in(c) + 7 * lin(c) + lin(m) + constant(m) + 11;
    default:
      return 35 * product(m) + 2 * (QINIT_CYCLES + 1) + 5 * key_in(c) + 23 + 15 * lin(c) +
             60 * lin(m) + 11 * constant(m) + 33 * modular(m) + mask +
             invert(m, order_bits, inverse_ones(curve->n)) +
             (int64_t)order_bits * (13 * product(m) + 21 * modular(m) + 10 * lin(m) + 7) +
             (int64_t)job->digits * (14 * product(m) + 29 * modular(m) + 22 * lin(m) + 1);
  }
}

static int64_t x25519_program(const ecc_job_t *job) {
  const srg_curve_t *curve = srg_ecc_curve(SRG_CURVE_X25519);
  int m = 8;
  int64_t ladder = 255 * (10 * product(m) + 8 * modular(m) + 11 * lin(m) + 6) +
                   invert(m, 255, inverse_ones(curve->p));
  int64_t base = 7 * product(m) + QINIT_CYCLES + 1 + out(8) + key_in(8) + 17 * lin(8) +
                 3 * constant(m) + ladder;
  if (job->opcode == OP_ECC_IMPORT)
    return base + 14 + lin(8) + 25 * lin(1) + 5 * lmul(1) + lin(16) + key_out(16) +
           4 * key_out(8);
  return base + key_in(8) + out(8) + 11 + 11 * lin(1) + 3 * lmul(1) -
         (job->end == END_ALL_ZERO ? out(8) : 0);
}

/* Core-cycles of a job from the cost table of the core: the program, its start and end
   steps, and the scrub. */
static int64_t ecc_cost(const ecc_job_t *job) {
  const srg_curve_t *curve = srg_ecc_curve(job->curve);
  if (!curve) return -1;
  if (curve->id == SRG_CURVE_X25519) return x25519_program(job) + 2 + tlm_scrub_cycles();
  if (job->end == END_FAULT) {
    int64_t full = p_curve_program(job, curve) + 2 + tlm_scrub_cycles();
    if (job->opcode == OP_ECDSA_SIGN) return full;
    return full - out(2 * curve->words) - lin(2 * curve->words) - lin(curve->limbs);
  }
  if (job->end != END_FULL && job->end != END_ALL_ZERO)
    return p_curve_early_program(job, curve) + 2 + tlm_scrub_cycles();
  return p_curve_program(job, curve) + 2 + tlm_scrub_cycles();
}

int tlm_ecc_fault(int part, uint32_t tag) {
  ecc_job_t *job = find(part, tag);
  if (!job || !job->on_core || job->status != TLM_OK || srg_ecc_curve(job->curve) == NULL ||
      job->curve == SRG_CURVE_X25519 || (job->opcode != OP_ECDH && job->opcode != OP_ECDSA_SIGN))
    return 1;
  job->status = TLM_FAULT;
  job->check = CHECK_NONE;
  job->end = END_FAULT;
  return 0;
}

/* the cost table's figure of a job run to its end, for the self-test */
int64_t tlm_ecc_full_cost(int opcode, int curve, int digits) {
  return tlm_ecc_end_cost(opcode, curve, digits, 0);
}

int64_t tlm_ecc_end_cost(int opcode, int curve, int digits, ecc_end_t end) {
  ecc_job_t job;
  memset(&job, 0, sizeof(job));
  job.opcode = opcode;
  job.curve = curve;
  job.digits = digits;
  job.end = end;
  return ecc_cost(&job);
}

int tlm_ecc_complete(int part, uint32_t tag, uint64_t charged, char *text, int size) {
  ecc_job_t *job = find(part, tag);
  if (!job) {
    snprintf(text, (size_t)size, "partition %d tag 0x%08x: no ECC prediction", part, tag);
    return 1;
  }
  if (!job->on_core) {
    if (charged == 0) return 0;
    snprintf(text, (size_t)size,
             "partition %d tag 0x%08x: charged %llu for an ECC job that uses no core", part, tag,
             (unsigned long long)charged);
    return 1;
  }
  int64_t cost = ecc_cost(job);
  if (cost < 0) {
    snprintf(text, (size_t)size,
             "partition %d tag 0x%08x: charged %llu, and the cost table gives no cost for "
             "opcode 0x%02x on curve %d",
             part, tag, (unsigned long long)charged, job->opcode, job->curve);
    return 1;
  }
  if ((uint64_t)cost != charged) {
    snprintf(text, (size_t)size,
             "partition %d tag 0x%08x: opcode 0x%02x curve %d charged %llu, expected %lld", part,
             tag, job->opcode, job->curve, (unsigned long long)charged, (long long)cost);
    return 1;
  }
  return 0;
}

/* RESULT BUFFERS */
int tlm_ecc_buffer_words(int part, int tag, int buffer) {
  ecc_job_t *job = find(part, (uint32_t)tag);
  return job && buffer >= 0 && buffer < 2 ? job->dst_words[buffer] : 0;
}

uint64_t tlm_ecc_buffer_addr(int part, int tag, int buffer) {
  ecc_job_t *job = find(part, (uint32_t)tag);
  return job && buffer >= 0 && buffer < 2 ? job->dst[buffer] : 0;
}

void tlm_ecc_observe(int part, int tag, int buffer, int index, uint64_t word) {
  ecc_job_t *job = find(part, (uint32_t)tag);
  if (job && buffer >= 0 && buffer < 2 && index >= 0 && index < L / 2)
    job->observed[buffer][index] = word;
}

static int signature_valid(const ecc_job_t *job) {
  const srg_curve_t *curve = srg_ecc_curve(job->curve);
  uint32_t r[L], s[L];
  uint64_t words[L / 2];
  memset(words, 0, sizeof(words));
  memcpy(words, job->observed[0], sizeof(uint64_t) * (size_t)curve->words);
  srg_words64_to_limbs(r, words, L / 2);
  memset(words, 0, sizeof(words));
  memcpy(words, job->observed[1], sizeof(uint64_t) * (size_t)curve->words);
  srg_words64_to_limbs(s, words, L / 2);
  return srg_ecdsa_verify(curve, job->hash, job->qx, job->qy, r, s) == SRG_VERIFY_VALID;
}

/* Untouched buffers hold fill | index. A signature made from unknown entropy is checked by
   verifying it under the record's public key. */
int tlm_ecc_check_result(int part, int tag, uint64_t fill) {
  ecc_job_t *job = find(part, (uint32_t)tag);
  message[0] = 0;
  if (!job) {
    snprintf(message, sizeof(message), "partition %d tag 0x%08x: no ECC prediction", part, tag);
    return 1;
  }
  for (int b = 0; b < 2; b++) {
    for (int i = 0; i < job->dst_words[b]; i++) {
      uint64_t seen = job->observed[b][i];
      uint64_t expected = job->check == CHECK_EXACT ? job->expected[b][i] : fill | (uint64_t)i;
      if (job->check == CHECK_SIGNATURE || seen == expected) continue;
      const char *note = "";
      if (job->opcode == OP_ECDSA_SIGN)
        note = signature_valid(job) ? ", the signature verifies" : ", the signature does not verify";
      snprintf(message, sizeof(message),
               "partition %d tag 0x%08x opcode 0x%02x: result %d word %d is %016llx, expected "
               "%016llx%s",
               part, tag, job->opcode, b, i, (unsigned long long)seen,
               (unsigned long long)expected, note);
      return 1;
    }
  }
  if (job->check != CHECK_SIGNATURE || signature_valid(job)) return 0;
  snprintf(message, sizeof(message),
           "partition %d tag 0x%08x: signature (r word 0 %016llx, s word 0 %016llx) does not "
           "verify under the record's key",
           part, tag, (unsigned long long)job->observed[0][0],
           (unsigned long long)job->observed[1][0]);
  return 1;
}
