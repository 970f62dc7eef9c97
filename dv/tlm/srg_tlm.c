#include "srg_tlm.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../model/srg_model.h"
#include "srg_tlm_cost.h"
#include "srg_tlm_ecc.h"
#include "srg_tlm_keygen.h"

#define MAX_PARTS 8
#define NUM_WINDOWS 4
#define NUM_SLOTS 512
#define MAX_JOBS 4096
#define MAX_ERRORS 32
#define MAX_HOST_WORDS 64
#define STAGE_WORDS 192
#define LIMBS SRG_MODEL_MAX_WORDS

/* OPCODES */
enum {
  OP_RSA_MODEXP = 0x01,
  OP_RSA_MR_ROUND = 0x02,
  OP_RSA_CRT_SIGN = 0x03,
  OP_RSA_IMPORT = 0x04,
  OP_RSA_KEYGEN = 0x05,
  OP_ECDSA_SIGN = 0x10,
  OP_ECDSA_VERIFY = 0x11,
  OP_ECDH = 0x12,
  OP_X25519 = 0x13,
  OP_ECC_KEYGEN = 0x14,
  OP_ECC_IMPORT = 0x15,
  OP_KEY_ZEROIZE = 0x20
};

#define FLAG_PUBLIC 0x1u
#define ADDR_MASK 0xFFFFFFFFFFull

typedef struct {
  uint64_t base;
  uint64_t limit;
  int read;
  int write;
} window_t;

typedef struct {
  uint64_t first;
  uint64_t last;
  int is_write;
} error_range_t;

typedef struct {
  int valid;
  int part;
  int bits;
  int length;
  uint32_t e;
  uint32_t p[LIMBS], q[LIMBS], dp[LIMBS], dq[LIMBS], qinv[LIMBS];
  uint32_t modulus[LIMBS];
} rsa_record_t;

typedef struct {
  int used;
  int done;
  int part;
  uint32_t tag;
  int opcode;
  int status;
  int result;
  int bits;
  int uses_core;
  uint64_t charge;        /* cycles the job holds cores */
  uint64_t half_charge;   /* RSA-CRT message out of range: each half that ran */
  int charge_unknown;     /* the specification gives no exact cost */
  int ecc;               /* predicted by the ECC model */
  int keygen;            /* predicted by the key-generation model */
  uint64_t dst;
  int dst_words;
  uint64_t words[MAX_HOST_WORDS];
} job_t;

typedef struct {
  int paused;
  int code;
  int cq_failed;
} ring_t;

/* a record claimed by a writer or a zeroization, from validation to the job's record */
typedef struct {
  int used;
  int part;
  uint32_t tag;
  int first;
  int length;
  int zeroize;
  int kept;  /* a zeroization kept through its partition's reset, with no job left */
} hold_t;

/* STATE */
static int num_parts = 8;
static int num_cores = 4;
static int num_pe = 8;
static int max_bits = 4096;
static int computes_n;  /* the import blob has no d and N, see tlm_set_import_computes_n */

static window_t windows[MAX_PARTS][NUM_WINDOWS];
static error_range_t errors[MAX_ERRORS];
static int num_errors;
static int slot_owner[NUM_SLOTS];
static int slot_assigned[NUM_SLOTS];
static rsa_record_t *records[NUM_SLOTS];
static int entropy_fail;
static ring_t rings[MAX_PARTS];
static job_t jobs[MAX_JOBS];
static hold_t holds[MAX_JOBS];
static int completed_count[MAX_PARTS];
static char message[512];

/* ALARM */
enum { ALARM_VERIFY = 0, ALARM_POINT = 1 };
static uint32_t alarm_cause;  /* bit per cause */
static uint32_t alarm_part;   /* bits 4p+3:4p, the causes of partition p */
static int halt_on_alarm;

/* HOST MEMORY MIRROR */
typedef struct {
  uint64_t key;
  uint64_t value;
  int used;
} mem_entry_t;

static mem_entry_t *mem_table;
static size_t mem_capacity;
static size_t mem_count;

static size_t mem_hash(uint64_t key) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdull;
  key ^= key >> 33;
  return (size_t)key;
}

static void mem_put(uint64_t key, uint64_t value);

static void mem_grow(void) {
  mem_entry_t *old = mem_table;
  size_t old_capacity = mem_capacity;
  mem_capacity = old_capacity ? 2 * old_capacity : (1u << 16);
  mem_table = (mem_entry_t *)calloc(mem_capacity, sizeof(mem_entry_t));
  mem_count = 0;
  for (size_t i = 0; i < old_capacity; i++) {
    if (old[i].used) mem_put(old[i].key, old[i].value);
  }
  free(old);
}

static void mem_put(uint64_t key, uint64_t value) {
  if (2 * (mem_count + 1) > mem_capacity) mem_grow();
  size_t i = mem_hash(key) & (mem_capacity - 1);
  while (mem_table[i].used && mem_table[i].key != key) i = (i + 1) & (mem_capacity - 1);
  if (!mem_table[i].used) mem_count++;
  mem_table[i].used = 1;
  mem_table[i].key = key;
  mem_table[i].value = value;
}

static uint64_t mem_get(uint64_t key) {
  if (!mem_capacity) return 0;
  size_t i = mem_hash(key) & (mem_capacity - 1);
  while (mem_table[i].used) {
    if (mem_table[i].key == key) return mem_table[i].value;
    i = (i + 1) & (mem_capacity - 1);
  }
  return 0;
}

void tlm_mem_write(uint64_t addr, uint64_t data) { mem_put(addr >> 3, data); }

uint64_t tlm_mem_read(uint64_t addr) { return mem_get(addr >> 3); }

static void read_limbs(uint32_t *limbs, uint64_t addr, int host_words) {
  memset(limbs, 0, sizeof(uint32_t) * LIMBS);
  for (int i = 0; i < host_words && 2 * i + 1 < LIMBS; i++) {
    uint64_t word = mem_get((addr >> 3) + (uint64_t)i);
    limbs[2 * i] = (uint32_t)word;
    limbs[2 * i + 1] = (uint32_t)(word >> 32);
  }
}

/* SETUP */
void tlm_init(int partitions, int cores, int pe, int bits) {
  num_parts = partitions;
  num_cores = cores;
  num_pe = pe;
  max_bits = bits;
  cost_init(pe, bits);
  memset(windows, 0, sizeof(windows));
  for (int p = 0; p < MAX_PARTS; p++) {
    for (int w = 0; w < NUM_WINDOWS; w++) {
      windows[p][w].base = 1;
      windows[p][w].limit = 0;
    }
  }
  num_errors = 0;
  memset(slot_owner, 0, sizeof(slot_owner));
  memset(slot_assigned, 0, sizeof(slot_assigned));
  for (int s = 0; s < NUM_SLOTS; s++) {
    free(records[s]);
    records[s] = NULL;
  }
  entropy_fail = 0;
  memset(rings, 0, sizeof(rings));
  memset(jobs, 0, sizeof(jobs));
  memset(holds, 0, sizeof(holds));
  memset(completed_count, 0, sizeof(completed_count));
  message[0] = 0;
  alarm_cause = 0;
  alarm_part = 0;
  halt_on_alarm = 0;
  tlm_ecc_init();
  tlm_kg_init();
}

void tlm_set_window(int part, int window, uint64_t base, uint64_t limit, int read, int write) {
  windows[part][window].base = base & ADDR_MASK;
  windows[part][window].limit = limit & ADDR_MASK;
  windows[part][window].read = read;
  windows[part][window].write = write;
}

void tlm_add_error(uint64_t first, uint64_t last, int is_write) {
  if (num_errors == MAX_ERRORS) return;
  errors[num_errors].first = first;
  errors[num_errors].last = last;
  errors[num_errors].is_write = is_write;
  num_errors++;
}

void tlm_clear_errors(void) { num_errors = 0; }

/* An owner change of an assigned slot invalidates every record touching it. */
void tlm_set_owner(int slot, int owner, int assigned) {
  int changed = slot_assigned[slot] && (!assigned || slot_owner[slot] != owner);
  if (changed) {
    for (int s = 0; s < NUM_SLOTS; s++) {
      rsa_record_t *record = records[s];
      if (record && record->valid && slot >= s && slot < s + record->length) record->valid = 0;
    }
    tlm_ecc_owner_change(slot);
    tlm_kg_owner_change(slot);
  }
  slot_owner[slot] = owner;
  slot_assigned[slot] = assigned;
}

void tlm_set_entropy_fail(int fail) { entropy_fail = fail; }

void tlm_set_import_computes_n(int on) {
  computes_n = on;
  cost_set_import_computes_n(on);
}

int tlm_record_valid(int slot) { return records[slot] && records[slot]->valid; }

/* COSTS */
static int ceil_div(int a, int b) { return (a + b - 1) / b; }

int tlm_product_cycles(int m) { return cost_product_cycles(m); }

int tlm_scrub_cycles(void) { return cost_scrub_cycles(); }

int tlm_key_out_cycles(int w) { return cost_key_out_cycles(w); }

/* WINDOWS AND ERRORS */
static int range_allowed(int part, uint64_t addr, int host_words, int is_write) {
  if (host_words == 0) return 1;
  uint64_t last = addr + 8ull * (uint64_t)host_words - 1;
  for (int w = 0; w < NUM_WINDOWS; w++) {
    window_t *win = &windows[part][w];
    if (win->base > win->limit) continue;
    if (is_write ? !win->write : !win->read) continue;
    if (addr >= win->base && last <= win->limit) return 1;
  }
  return 0;
}

static int range_errs(uint64_t addr, int host_words, int is_write) {
  if (host_words == 0) return 0;
  uint64_t last = addr + 8ull * (uint64_t)host_words - 1;
  for (int i = 0; i < num_errors; i++) {
    if (errors[i].is_write != is_write) continue;
    if (addr <= errors[i].last && last >= errors[i].first) return 1;
  }
  return 0;
}

/* JOB TABLE */
static job_t *find_job(int part, uint32_t tag, int pending_only) {
  for (int i = 0; i < MAX_JOBS; i++) {
    job_t *job = &jobs[i];
    if (job->used && job->part == part && job->tag == tag && !(pending_only && job->done))
      return job;
  }
  return NULL;
}

static job_t *new_job(void) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (!jobs[i].used) return &jobs[i];
  }
  for (int i = 0; i < MAX_JOBS; i++) {
    if (jobs[i].done) return &jobs[i];
  }
  return NULL;
}

static int opcode_known(int opcode) {
  switch (opcode) {
    case OP_RSA_MODEXP:
    case OP_RSA_MR_ROUND:
    case OP_RSA_CRT_SIGN:
    case OP_RSA_IMPORT:
    case OP_RSA_KEYGEN:
    case OP_ECDSA_SIGN:
    case OP_ECDSA_VERIFY:
    case OP_ECDH:
    case OP_X25519:
    case OP_ECC_KEYGEN:
    case OP_ECC_IMPORT:
    case OP_KEY_ZEROIZE:
      return 1;
    default:
      return 0;
  }
}

static int opcode_supported(int opcode) {
  return opcode == OP_RSA_MODEXP || opcode == OP_RSA_MR_ROUND || opcode == OP_RSA_CRT_SIGN ||
         opcode == OP_RSA_IMPORT || opcode == OP_KEY_ZEROIZE || opcode == OP_RSA_KEYGEN ||
         opcode == OP_ECC_KEYGEN;
}

/* curve codes 1 to 4: P-256, P-384, P-521, X25519 */
static int curve_valid(int curve) { return curve >= 1 && curve <= 4; }

static int curve_words(int curve) {
  static const int words[5] = {0, 4, 6, 9, 4};
  return curve_valid(curve) ? words[curve] : 0;
}

static int ecc_record_slots(int curve) {
  static const int slots[5] = {0, 3, 4, 6, 3};
  return curve_valid(curve) ? slots[curve] : 0;
}

static int record_slots(int bits) {
  int half = ceil_div(bits, 1024);
  int full = ceil_div(bits, 512);
  return 1 + 11 * half + 2 * full;
}

static int import_blob_words(int bits) {
  if (computes_n) return 5 * ceil_div(bits, 128) + 1;
  return 5 * (bits / 128) + 2 * (bits / 64) + 1;
}

/* slots first .. first + length - 1 all assigned to part */
static int slots_owned(int part, int first, int length) {
  if (first + length > NUM_SLOTS) return 0;
  for (int s = first; s < first + length; s++) {
    if (!slot_assigned[s] || slot_owner[s] != part) return 0;
  }
  return 1;
}

/* RECORD CLAIMS */
static int ranges_meet(int first, int length, int other, int other_length) {
  return first < other + other_length && other < first + length;
}

/* length of the record with its header at slot in any of the models, 0 when there is none */
static int record_length_at(int slot) {
  if (records[slot] && records[slot]->valid) return records[slot]->length;
  int length = tlm_ecc_record_length(slot);
  return length ? length : tlm_kg_record_length(slot);
}

/* The checks of a writer's claim, in the order of the specification's table. A record counts
   as another record wherever its header differs from the writer's. */
int tlm_writer_check(int first, int length) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && holds[i].zeroize && holds[i].first == first) return TLM_KEY_SLOT;
  }
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && !holds[i].zeroize && holds[i].first == first) return TLM_KEY_STATE;
  }
  for (int s = 0; s < NUM_SLOTS; s++) {
    int other = record_length_at(s);
    if (s != first && other && ranges_meet(first, length, s, other)) return TLM_KEY_SLOT;
  }
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && holds[i].first != first &&
        ranges_meet(first, length, holds[i].first, holds[i].length))
      return TLM_KEY_SLOT;
  }
  return TLM_OK;
}

/* slots of the record that a writer holds at its header, 0 when no writer holds one there */
static int writer_hold_length(int first) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && !holds[i].zeroize && holds[i].first == first) return holds[i].length;
  }
  return 0;
}

int tlm_writer_hold_length(int first) { return writer_hold_length(first); }

/* A claim refused at validation holds nothing. Every other status comes after the grant. */
static int claim_granted(int status) {
  return status >= 0 && !(status >= TLM_UNSUPPORTED && status <= TLM_KEY_SLOT) &&
         status != TLM_KEY_STATE;
}

static void add_hold(int part, uint32_t tag, int first, int length, int zeroize) {
  /* a writer reaches over the longer old record at its header until it ends */
  int old_length = record_length_at(first);
  if (!zeroize && old_length > length) length = old_length;
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used) continue;
    holds[i].used = 1;
    holds[i].part = part;
    holds[i].tag = tag;
    holds[i].first = first;
    holds[i].length = length;
    holds[i].zeroize = zeroize;
    holds[i].kept = 0;
    return;
  }
}

static void drop_hold(int part, uint32_t tag) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && !holds[i].kept && holds[i].part == part && holds[i].tag == tag)
      holds[i].used = 0;
  }
}

typedef struct {
  int opcode;
  int flags;
  int curve;
  int bits;
  int slot;
  uint32_t tag;
  int exp_bits;
  uint64_t src[3];
  uint64_t dst[2];
  int reserved;
} desc_t;

static void parse_desc(desc_t *desc, uint64_t addr) {
  uint64_t word[8];
  for (int i = 0; i < 8; i++) word[i] = mem_get((addr >> 3) + (uint64_t)i);
  desc->opcode = (int)(word[0] & 0xFF);
  desc->flags = (int)((word[0] >> 8) & 0xFF);
  desc->curve = (int)((word[0] >> 16) & 0xFF);
  desc->bits = (int)((word[0] >> 32) & 0xFFFF);
  desc->slot = (int)((word[0] >> 48) & 0x1FF);
  desc->tag = (uint32_t)word[1];
  desc->exp_bits = (int)((word[1] >> 32) & 0xFFFF);
  for (int i = 0; i < 3; i++) desc->src[i] = word[2 + i] & ADDR_MASK;
  for (int i = 0; i < 2; i++) desc->dst[i] = word[5 + i] & ADDR_MASK;
  desc->reserved = (word[0] & 0xFE000000FF00FE00ull) != 0 || (word[1] >> 48) != 0 ||
                   word[7] != 0;
  for (int i = 2; i < 7; i++) desc->reserved |= (word[i] >> 40) != 0;
}

/* host words read and written by a job, per operand */
static void operand_words(const desc_t *desc, int src_words[3], int dst_words[2]) {
  int n = desc->bits / 64;
  memset(src_words, 0, 3 * sizeof(int));
  memset(dst_words, 0, 2 * sizeof(int));
  switch (desc->opcode) {
    case OP_RSA_MODEXP:
      src_words[0] = n;
      src_words[1] = ceil_div(desc->exp_bits, 64);
      src_words[2] = n;
      dst_words[0] = n;
      break;
    case OP_RSA_MR_ROUND:
      src_words[0] = n;
      src_words[1] = n;
      break;
    case OP_RSA_CRT_SIGN:
      src_words[0] = n;
      dst_words[0] = n;
      break;
    case OP_RSA_IMPORT:
      src_words[0] = import_blob_words(desc->bits);
      break;
    case OP_RSA_KEYGEN:
      src_words[0] = 1;
      dst_words[0] = n;
      break;
    case OP_ECC_KEYGEN:
      dst_words[0] = desc->curve == 4 ? 4 : 2 * curve_words(desc->curve);
      break;
    default:
      break;
  }
}

static int rsa_size_ok(int bits) { return bits % 64 == 0 && bits >= 512 && bits <= max_bits; }

/* Descriptor checks, in the order of the status table. */
static int validate(int part, const desc_t *desc) {
  if (!opcode_known(desc->opcode)) return TLM_BAD_OPCODE;
  if (!opcode_supported(desc->opcode)) return TLM_UNSUPPORTED;

  int src_words[3];
  int dst_words[2];
  operand_words(desc, src_words, dst_words);

  /* fields */
  int ecc_keygen = desc->opcode == OP_ECC_KEYGEN;
  int bad_field = desc->reserved || (ecc_keygen ? !curve_valid(desc->curve) : desc->curve != 0);
  for (int i = 0; i < 3; i++) bad_field |= (desc->src[i] & 7) != 0;
  for (int i = 0; i < 2; i++) bad_field |= (desc->dst[i] & 7) != 0;
  if (desc->opcode == OP_RSA_MODEXP && !(desc->flags & FLAG_PUBLIC)) bad_field = 1;
  if (bad_field) return TLM_BAD_FIELD;

  /* sizes */
  if (desc->opcode != OP_KEY_ZEROIZE && !ecc_keygen && !rsa_size_ok(desc->bits))
    return TLM_BAD_SIZE;
  if (desc->opcode == OP_RSA_MODEXP && (desc->exp_bits < 2 || desc->exp_bits > desc->bits))
    return TLM_BAD_SIZE;
  if (desc->opcode != OP_RSA_MODEXP && desc->exp_bits != 0) return TLM_BAD_SIZE;
  if (desc->opcode == OP_RSA_IMPORT && import_blob_words(desc->bits) > STAGE_WORDS)
    return TLM_BAD_SIZE;

  /* a record held by an import or a generation, the checks of the record table up to its row */
  if (desc->opcode == OP_RSA_CRT_SIGN || desc->opcode == OP_KEY_ZEROIZE) {
    int held = writer_hold_length(desc->slot);
    if (held) return slots_owned(part, desc->slot, held) ? TLM_KEY_STATE : TLM_KEY_SLOT;
  }
  if (desc->opcode == OP_RSA_CRT_SIGN) {
    rsa_record_t *record = records[desc->slot];
    if (record && record->valid && slots_owned(part, desc->slot, record->length) &&
        record->bits != desc->bits)
      return TLM_BAD_SIZE;
  }

  /* key slots */
  if (desc->opcode == OP_RSA_CRT_SIGN || desc->opcode == OP_KEY_ZEROIZE) {
    rsa_record_t *record = records[desc->slot];
    if (!record || !record->valid || !slots_owned(part, desc->slot, record->length))
      return TLM_KEY_SLOT;
  }
  if ((desc->opcode == OP_RSA_IMPORT || desc->opcode == OP_RSA_KEYGEN) &&
      !slots_owned(part, desc->slot, record_slots(desc->bits)))
    return TLM_KEY_SLOT;
  if (desc->opcode == OP_RSA_IMPORT || desc->opcode == OP_RSA_KEYGEN) {
    int claim = tlm_writer_check(desc->slot, record_slots(desc->bits));
    if (claim != TLM_OK) return claim;
  }
  if (ecc_keygen && !slots_owned(part, desc->slot, ecc_record_slots(desc->curve)))
    return TLM_KEY_SLOT;

  /* windows */
  for (int i = 0; i < 3; i++) {
    if (!range_allowed(part, desc->src[i], src_words[i], 0)) return TLM_WINDOW;
  }
  for (int i = 0; i < 2; i++) {
    if (!range_allowed(part, desc->dst[i], dst_words[i], 1)) return TLM_WINDOW;
  }

  /* operand reads */
  for (int i = 0; i < 3; i++) {
    if (range_errs(desc->src[i], src_words[i], 0)) return TLM_READ_ERROR;
  }
  return TLM_OK;
}

/* OPERATIONS */
static void store_result(job_t *job, const uint32_t *limbs, int host_words) {
  job->dst_words = host_words;
  srg_limbs_to_words64(job->words, limbs, host_words);
}

static void run_modexp(job_t *job, const desc_t *desc) {
  int m = desc->bits / 32;
  uint32_t base[LIMBS], exponent[SRG_MODEL_EXP_WORDS], modulus[LIMBS], result[LIMBS];
  memset(exponent, 0, sizeof(exponent));
  read_limbs(base, desc->src[0], m / 2);
  read_limbs(exponent, desc->src[1], ceil_div(desc->exp_bits, 64));
  read_limbs(modulus, desc->src[2], m / 2);
  srg_exp_count_t count;
  memset(&count, 0, sizeof(count));
  memset(result, 0, sizeof(result));
  if (srg_bn_bits(modulus, m) <= 1) {
    /* modulus 1: every value is zero */
  } else {
    srg_modexp_public(result, base, exponent, desc->exp_bits, modulus, m, 0, &count);
  }
  store_result(job, result, m / 2);
  job->uses_core = 1;
  job->charge = cost_modexp_used(desc->bits, exponent, desc->exp_bits, srg_bn_bits(modulus, m));
}

/* Bit position of the first passing compare of a round, -1 when the round fails. With
   w - 1 = 2^s d it is s when a^d is 1 or w - 1, else the position at which a squaring of the
   chain reaches w - 1. */
static int mr_pass_position(const uint32_t *w, const uint32_t *a, int m, int *s_out) {
  uint32_t w_minus_1[LIMBS], one[LIMBS], d[LIMBS], x[LIMBS];
  memset(one, 0, sizeof(one));
  one[0] = 1;
  srg_bn_sub(w_minus_1, w, one, m);
  int s = 0;
  while (s < 32 * m && !((w_minus_1[s / 32] >> (s % 32)) & 1)) s++;
  *s_out = s;
  if (computes_n && s > 64) return -1;
  memset(d, 0, sizeof(d));
  for (int bit = s; bit < 32 * m; bit++) {
    if ((w_minus_1[bit / 32] >> (bit % 32)) & 1) d[(bit - s) / 32] |= 1u << ((bit - s) % 32);
  }
  srg_exp_count_t count;
  if (srg_modexp_public(x, a, d, srg_bn_bits(d, m), w, m, 0, &count) != 0) return -1;
  if (srg_bn_cmp(x, one, m) == 0 || srg_bn_cmp(x, w_minus_1, m) == 0) return s;
  for (int pos = s - 1; pos >= 1; pos--) {
    srg_mod_mul(x, x, x, w, m);
    if (srg_bn_cmp(x, w_minus_1, m) == 0) return pos;
  }
  return -1;
}

static void run_mr_round(job_t *job, const desc_t *desc) {
  int m = desc->bits / 32;
  uint32_t candidate[LIMBS], witness[LIMBS];
  read_limbs(candidate, desc->src[0], m / 2);
  read_limbs(witness, desc->src[1], m / 2);
  job->dst_words = 0;
  job->uses_core = 1;
  if (srg_bn_bits(candidate, m) < desc->bits) {
    job->status = TLM_OUT_OF_RANGE;
    job->charge = cost_mr_short_candidate(desc->bits);
    return;
  }
  int s = 0;
  int position = mr_pass_position(candidate, witness, m, &s);
  job->result = position >= 0;
  if (position >= 0 && (desc->flags & FLAG_PUBLIC))
    job->charge = cost_mr_round_exit(desc->bits, s, position);
  else
    job->charge = cost_mr_round(desc->bits);
}

static void run_crt_sign(job_t *job, const desc_t *desc) {
  rsa_record_t *record = records[desc->slot];
  int m = desc->bits / 32;
  uint32_t msg[LIMBS], signature[LIMBS];
  read_limbs(msg, desc->src[0], m / 2);
  job->uses_core = 1;
  if (srg_bn_cmp(msg, record->modulus, m) >= 0) {
    job->status = TLM_OUT_OF_RANGE;
    job->half_charge = cost_crt_out_of_range(desc->bits);
    job->charge = 2 * job->half_charge;
    job->dst_words = 0;
    return;
  }
  memset(signature, 0, sizeof(signature));
  srg_rsa_crt_sign(signature, msg, record->p, record->q, record->dp, record->dq, record->qinv,
                   m / 2, 0, 0);
  store_result(job, signature, m / 2);
  job->charge = cost_crt_first(desc->bits) + cost_crt_second(desc->bits);
}

static int exact_bits(const uint32_t *value, int limbs, int bits) {
  return srg_bn_bits(value, limbs) == bits;
}

/* Strong probable prime to the first twelve prime bases, which no fixture prime fails and no
   fixture composite passes. */
static int probable_prime(const uint32_t *value, int m) {
  static const uint32_t bases[12] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
  uint32_t base[LIMBS];
  for (int i = 0; i < 12; i++) {
    int s = 0;
    memset(base, 0, sizeof(base));
    base[0] = bases[i];
    int saved = computes_n;
    computes_n = 0;
    int position = mr_pass_position(value, base, m, &s);
    computes_n = saved;
    if (position < 0) return 0;
  }
  return 1;
}

/* The consistency test of an import that computes N: qinv q = 1 mod p, and the CRT signature of
   a value below 2^65 raised to e gives the value back. */
static int key_consistent(const rsa_record_t *record, int half_limbs) {
  uint32_t product[2 * LIMBS], reduced[LIMBS], one[LIMBS];
  memset(one, 0, sizeof(one));
  one[0] = 1;
  srg_bn_mul(product, record->qinv, half_limbs, record->q, half_limbs);
  srg_mod_reduce(reduced, product, 2 * half_limbs, record->p, half_limbs);
  if (srg_bn_cmp(reduced, one, half_limbs) != 0) return 0;
  uint32_t x[LIMBS], signature[LIMBS], back[LIMBS], e[2];
  memset(x, 0, sizeof(x));
  x[0] = 0x9E3779B9u;
  x[1] = 0x7F4A7C15u;
  x[2] = 1;
  srg_rsa_crt_sign(signature, x, record->p, record->q, record->dp, record->dq, record->qinv,
                   half_limbs, 0, 0);
  e[0] = record->e;
  e[1] = 0;
  srg_exp_count_t count;
  srg_modexp_public(back, signature, e, 32, record->modulus, 2 * half_limbs, 0, &count);
  return srg_bn_cmp(back, x, 2 * half_limbs) == 0;
}

static void run_import_computing_n(job_t *job, const desc_t *desc, int part) {
  int n = desc->bits;
  int field_words = ceil_div(n, 128);
  int half_limbs = n / 64;
  int m = n / 32;
  uint64_t addr = desc->src[0];
  rsa_record_t record;
  memset(&record, 0, sizeof(record));
  uint32_t *fields[5] = {record.p, record.q, record.dp, record.dq, record.qinv};
  for (int f = 0; f < 5; f++) {
    read_limbs(fields[f], addr, field_words);
    addr += 8ull * field_words;
  }
  uint64_t e = mem_get(addr >> 3);
  srg_bn_mul(record.modulus, record.p, half_limbs, record.q, half_limbs);

  job->dst_words = 0;
  job->uses_core = 1;
  int failed_check = -1;
  if (!exact_bits(record.p, LIMBS, n / 2))
    failed_check = IMPORT_CHECK_P_BITS;
  else if (!exact_bits(record.q, LIMBS, n / 2))
    failed_check = IMPORT_CHECK_Q_BITS;
  else if (!exact_bits(record.modulus, m, n))
    failed_check = IMPORT_CHECK_N_BITS;
  else if (!(e & 1) || e < 3 || e >= (1ull << 32))
    failed_check = IMPORT_CHECK_EXPONENT;
  int failed_prime = -1;
  int inconsistent = 0;
  record.e = (uint32_t)e;
  if (failed_check < 0) {
    if (!probable_prime(record.p, half_limbs))
      failed_prime = 0;
    else if (!probable_prime(record.q, half_limbs))
      failed_prime = 1;
    else
      inconsistent = !key_consistent(&record, half_limbs);
  }

  int length = record_slots(n);
  for (int s = 0; s < NUM_SLOTS; s++) {
    rsa_record_t *old = records[s];
    if (old && old->valid && s < desc->slot + length && desc->slot < s + old->length)
      old->valid = 0;
  }
  if (failed_check >= 0) {
    job->status = TLM_KEY_INVALID;
    job->charge = cost_import_check_fail(n, failed_check);
    return;
  }
  if (failed_prime >= 0) {
    job->status = TLM_KEY_INVALID;
    job->charge = cost_import_prime_fail(n, failed_prime);
    return;
  }
  if (inconsistent) {
    /* the cost of a failing consistency test depends on the compare that fails */
    job->status = TLM_KEY_INVALID;
    job->charge_unknown = 1;
    return;
  }
  job->charge = cost_import(n);
  record.valid = 1;
  record.part = part;
  record.bits = n;
  record.length = length;
  if (!records[desc->slot]) records[desc->slot] = (rsa_record_t *)malloc(sizeof(rsa_record_t));
  *records[desc->slot] = record;
}

static void run_import(job_t *job, const desc_t *desc, int part) {
  if (computes_n) {
    run_import_computing_n(job, desc, part);
    return;
  }
  int n = desc->bits;
  int half_words = n / 128;
  int full_words = n / 64;
  int half_limbs = n / 64;
  int m = n / 32;
  uint64_t addr = desc->src[0];
  rsa_record_t record;
  memset(&record, 0, sizeof(record));
  uint32_t d[LIMBS];
  read_limbs(record.p, addr, half_words);
  addr += 8ull * half_words;
  read_limbs(record.q, addr, half_words);
  addr += 8ull * half_words;
  read_limbs(record.dp, addr, half_words);
  addr += 8ull * half_words;
  read_limbs(record.dq, addr, half_words);
  addr += 8ull * half_words;
  read_limbs(record.qinv, addr, half_words);
  addr += 8ull * half_words;
  read_limbs(d, addr, full_words);
  addr += 8ull * full_words;
  read_limbs(record.modulus, addr, full_words);
  addr += 8ull * full_words;
  uint64_t e = mem_get(addr >> 3);

  job->dst_words = 0;
  job->uses_core = 1;

  /* checks in the sequencer's order, then one round on each prime */
  uint32_t product[2 * LIMBS];
  srg_bn_mul(product, record.p, half_limbs, record.q, half_limbs);
  int failed_check = -1;
  if (srg_bn_cmp(product, record.modulus, m) != 0)
    failed_check = IMPORT_CHECK_PRODUCT;
  else if (!exact_bits(record.p, half_limbs, n / 2))
    failed_check = IMPORT_CHECK_P_BITS;
  else if (!exact_bits(record.q, half_limbs, n / 2))
    failed_check = IMPORT_CHECK_Q_BITS;
  else if (!exact_bits(record.modulus, m, n))
    failed_check = IMPORT_CHECK_N_BITS;
  else if (!(e & 1) || e < 3 || e >= (1ull << 32))
    failed_check = IMPORT_CHECK_EXPONENT;
  int failed_prime = -1;
  if (failed_check < 0) {
    if (!probable_prime(record.p, half_limbs))
      failed_prime = 0;
    else if (!probable_prime(record.q, half_limbs))
      failed_prime = 1;
  }

  /* the slots are overwritten either way, so an old record there is gone */
  int length = record_slots(n);
  for (int s = 0; s < NUM_SLOTS; s++) {
    rsa_record_t *old = records[s];
    if (old && old->valid && s < desc->slot + length && desc->slot < s + old->length)
      old->valid = 0;
  }
  tlm_ecc_overwrite(desc->slot, length);
  if (failed_check >= 0) {
    job->status = TLM_KEY_INVALID;
    job->charge = cost_import_check_fail(n, failed_check);
    return;
  }
  if (failed_prime >= 0) {
    job->status = TLM_KEY_INVALID;
    job->charge = cost_import_prime_fail(n, failed_prime);
    return;
  }
  job->charge = cost_import(n);
  record.valid = 1;
  record.part = part;
  record.bits = n;
  record.length = length;
  record.e = (uint32_t)e;
  if (!records[desc->slot]) records[desc->slot] = (rsa_record_t *)malloc(sizeof(rsa_record_t));
  *records[desc->slot] = record;
}

static void run_zeroize(job_t *job, const desc_t *desc) {
  records[desc->slot]->valid = 0;
  job->dst_words = 0;
}

static int needs_entropy(int opcode) {
  return opcode == OP_RSA_CRT_SIGN || opcode == OP_RSA_IMPORT;
}

static int submit_job(int part, uint64_t desc_addr) {
  desc_t desc;
  parse_desc(&desc, desc_addr);
  job_t *job = new_job();
  if (!job) return -1;
  memset(job, 0, sizeof(*job));
  job->used = 1;
  job->part = part;
  job->tag = desc.tag;
  job->opcode = desc.opcode;
  job->bits = desc.bits;
  job->dst = desc.dst[0];
  if (tlm_kg_claims(desc.opcode, desc.slot)) {
    job->keygen = 1;
    job->status = tlm_kg_submit(part, desc_addr);
    return job->status;
  }
  if (tlm_ecc_claims(desc.opcode, desc.slot)) {
    job->ecc = 1;
    job->status = tlm_ecc_submit(part, desc_addr, &job->result);
    return job->status;
  }
  job->status = validate(part, &desc);
  if (job->status != TLM_OK) return job->status;

  if (needs_entropy(desc.opcode) && entropy_fail) {
    job->status = TLM_ENTROPY;
    return job->status;
  }

  switch (desc.opcode) {
    case OP_RSA_MODEXP:
      run_modexp(job, &desc);
      break;
    case OP_RSA_MR_ROUND:
      run_mr_round(job, &desc);
      break;
    case OP_RSA_CRT_SIGN:
      run_crt_sign(job, &desc);
      break;
    case OP_RSA_IMPORT:
      run_import(job, &desc, part);
      break;
    case OP_KEY_ZEROIZE:
      run_zeroize(job, &desc);
      break;
    default:
      break;
  }

  /* result writes */
  if (job->status == TLM_OK && range_errs(job->dst, job->dst_words, 1)) {
    job->status = TLM_WRITE_ERROR;
  }
  return job->status;
}

/* slots a writer or a zeroization claims, taken before the prediction changes the records */
static int claimed_length(const desc_t *desc) {
  switch (desc->opcode) {
    case OP_RSA_IMPORT:
    case OP_RSA_KEYGEN:
      return rsa_size_ok(desc->bits) ? record_slots(desc->bits) : 0;
    case OP_ECC_IMPORT:
    case OP_ECC_KEYGEN:
      return ecc_record_slots(desc->curve);
    case OP_KEY_ZEROIZE:
      return record_length_at(desc->slot);
    default:
      return 0;
  }
}

int tlm_submit(int part, uint64_t desc_addr) {
  desc_t desc;
  parse_desc(&desc, desc_addr);
  int length = claimed_length(&desc);
  int status = submit_job(part, desc_addr);
  if (length > 0 && claim_granted(status))
    add_hold(part, desc.tag, desc.slot, length, desc.opcode == OP_KEY_ZEROIZE);
  return status;
}

/* COMPLETIONS */
static int status_pauses(int status) {
  return status >= TLM_BAD_OPCODE && status <= TLM_WRITE_ERROR;
}

static void pause_ring(int part, int code) {
  if (rings[part].paused) return;
  rings[part].paused = 1;
  rings[part].code = code;
}

const char *tlm_message(void) { return message; }

/* A failed verify-after-sign raises VERIFY, and an ECC job that ends with FAULT raises POINT,
   each for its own partition. A job stopped by a partition reset has no record and raises
   nothing. */
static void raise_alarm(int part, const job_t *job) {
  int cause = -1;
  if (job->status == TLM_VERIFY_FAIL) cause = ALARM_VERIFY;
  if (job->status == TLM_FAULT && job->ecc) cause = ALARM_POINT;
  if (cause < 0) return;
  alarm_cause |= 1u << cause;
  alarm_part |= 1u << (4 * part + cause);
}

uint32_t tlm_alarm_cause(void) { return alarm_cause; }

uint32_t tlm_alarm_part(void) { return alarm_part; }

void tlm_alarm_clear(uint32_t causes) {
  causes &= 0xF;
  alarm_cause &= ~causes;
  for (int p = 0; p < MAX_PARTS; p++) alarm_part &= ~(causes << (4 * p));
}

void tlm_set_halt_on_alarm(int on) { halt_on_alarm = on; }

int tlm_halted(int part) { return halt_on_alarm && ((alarm_part >> (4 * part)) & 0xF) != 0; }

int tlm_complete(int part, uint64_t word0, uint64_t word1, int core_runs) {
  uint32_t tag = (uint32_t)word0;
  int status = (int)((word0 >> 32) & 0xFF);
  int opcode = (int)((word0 >> 40) & 0xFF);
  int result = (int)((word0 >> 48) & 0xFF);
  uint64_t charged = word1 & 0xFFFFFFFFFFFFull;
  message[0] = 0;

  job_t *job = find_job(part, tag, 1);
  if (!job) {
    snprintf(message, sizeof(message),
             "partition %d: record for tag 0x%08x (status 0x%02x) matches no job in flight", part,
             tag, status);
    return 1;
  }
  job->done = 1;
  completed_count[part]++;
  drop_hold(part, tag);
  raise_alarm(part, job);
  if (status_pauses(job->status)) pause_ring(part, job->status);
  if (rings[part].cq_failed) pause_ring(part, TLM_WRITE_ERROR);

  if (status != job->status || opcode != job->opcode || result != job->result) {
    snprintf(message, sizeof(message),
             "partition %d tag 0x%08x: expected status 0x%02x opcode 0x%02x result %d, seen status "
             "0x%02x opcode 0x%02x result %d",
             part, tag, job->status, job->opcode, job->result, status, opcode, result);
    return 1;
  }
  if ((word0 >> 56) != 0 || (word1 >> 48) != 0) {
    snprintf(message, sizeof(message), "partition %d tag 0x%08x: reserved record bits set", part,
             tag);
    return 1;
  }

  if (job->keygen)
    return tlm_kg_complete(part, tag, status, charged, message, (int)sizeof(message));
  if (job->ecc) return tlm_ecc_complete(part, tag, charged, message, (int)sizeof(message));

  if (job->charge_unknown) {
    snprintf(message, sizeof(message),
             "partition %d tag 0x%08x: charged %llu, and the model has no exact cost for the case",
             part, tag, (unsigned long long)charged);
    return 1;
  }

  /* A CRT job whose message is out of range is charged for the halves that started. */
  uint64_t expected = job->uses_core ? job->charge : 0;
  if (job->half_charge && core_runs > 0) expected = (uint64_t)core_runs * job->half_charge;
  if (job->half_charge && core_runs < 0 &&
      (charged == job->half_charge || charged == 2 * job->half_charge))
    expected = charged;
  if (charged != expected) {
    snprintf(message, sizeof(message),
             "partition %d tag 0x%08x: opcode 0x%02x at %d bits charged %llu, expected %llu", part,
             tag, job->opcode, job->bits, (unsigned long long)charged,
             (unsigned long long)expected);
    return 1;
  }
  return 0;
}

uint64_t tlm_expected_charge(int part, int tag) {
  job_t *job = find_job(part, (uint32_t)tag, 0);
  return job && job->uses_core ? job->charge : 0;
}

int tlm_expected_status(int part, int tag) {
  job_t *job = find_job(part, (uint32_t)tag, 0);
  return job ? job->status : -1;
}

void tlm_set_expected_status(int part, int tag, int status) {
  job_t *job = find_job(part, (uint32_t)tag, 1);
  if (!job) return;
  job->status = status;
  if (!claim_granted(status)) drop_hold(part, (uint32_t)tag);
  /* KEY_STATE is given by validation, before any core */
  if (status == TLM_KEY_STATE) job->uses_core = 0;
}

/* The first half's s_p reached the second half corrupted, so the verify fails. The second half
   runs to its compare and skips the output transfer, and nothing is released. */
int tlm_crt_verify_fault(int part, int tag) {
  job_t *job = find_job(part, (uint32_t)tag, 1);
  if (!job || job->opcode != OP_RSA_CRT_SIGN || job->status != TLM_OK) return 1;
  job->status = TLM_VERIFY_FAIL;
  job->result = 0;
  job->dst_words = 0;
  job->charge = cost_crt_first(job->bits) + cost_crt_verify_fail(job->bits);
  return 0;
}

int tlm_result_words(int part, int tag) {
  job_t *job = find_job(part, (uint32_t)tag, 0);
  return job && job->status == TLM_OK ? job->dst_words : 0;
}

uint64_t tlm_result_addr(int part, int tag) {
  job_t *job = find_job(part, (uint32_t)tag, 0);
  return job ? job->dst : 0;
}

uint64_t tlm_result_word(int part, int tag, int index) {
  job_t *job = find_job(part, (uint32_t)tag, 0);
  return job && index < MAX_HOST_WORDS ? job->words[index] : 0;
}

/* RING STATE */
void tlm_completion_write_failed(int part) {
  rings[part].cq_failed = 1;
  pause_ring(part, TLM_WRITE_ERROR);
}

void tlm_resume(int part) {
  rings[part].paused = 0;
  rings[part].code = 0;
  rings[part].cq_failed = 0;
}

int tlm_paused(int part) { return rings[part].paused; }

int tlm_pause_code(int part) { return rings[part].paused ? rings[part].code : 0; }

/* A validated KEY_ZEROIZE keeps its record's mark through the reset, and the engine runs it
   later with no completion. The writers' claims end with the reset. */
void tlm_part_reset(int part) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (jobs[i].used && jobs[i].part == part) jobs[i].used = 0;
    if (holds[i].used && holds[i].part == part) {
      if (holds[i].zeroize) holds[i].kept = 1;
      else holds[i].used = 0;
    }
  }
  memset(&rings[part], 0, sizeof(ring_t));
}

int tlm_kept_zeroize_slots(void) {
  int slots = 0;
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && holds[i].kept) slots += holds[i].length;
  }
  return slots;
}

int tlm_kept_zeroize_count(void) {
  int count = 0;
  for (int i = 0; i < MAX_JOBS; i++) count += holds[i].used && holds[i].kept;
  return count;
}

/* The users of a kept zeroization's record all belonged to the reset partition, so its record
   is free once the reset has completed and the engine has had the time it needs. */
void tlm_kept_zeroize_done(void) {
  for (int i = 0; i < MAX_JOBS; i++) {
    if (holds[i].used && holds[i].kept) holds[i].used = 0;
  }
}

int tlm_pending(int part) {
  int count = 0;
  for (int i = 0; i < MAX_JOBS; i++) {
    if (jobs[i].used && !jobs[i].done && jobs[i].part == part) count++;
  }
  return count;
}

int tlm_completed(int part) { return completed_count[part]; }

/* ECC MODEL ACCESS */
int tlm_window_allows(int part, uint64_t addr, int host_words, int is_write) {
  return range_allowed(part, addr, host_words, is_write);
}

int tlm_range_fails(uint64_t addr, int host_words, int is_write) {
  return range_errs(addr, host_words, is_write);
}

int tlm_slots_owned(int part, int first, int length) { return slots_owned(part, first, length); }

int tlm_entropy_failed(void) { return entropy_fail; }

void tlm_drop_rsa_records(int first, int length) {
  for (int s = 0; s < NUM_SLOTS; s++) {
    rsa_record_t *record = records[s];
    if (record && record->valid && s < first + length && first < s + record->length)
      record->valid = 0;
  }
}
