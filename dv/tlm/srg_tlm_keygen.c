#include "srg_tlm_keygen.h"

/* The EC_KEY calls stay because the ECDSA check is shortest with them, so their warnings are off. */
#define OPENSSL_SUPPRESS_DEPRECATED

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>
#include <stdio.h>
#include <string.h>

#include "srg_tlm.h"
#include "srg_tlm_cost.h"
#include "srg_tlm_ecc.h"

#define NUM_SLOTS 512
#define MAX_KG_JOBS 256
#define STAGE_BUFFERS 6
#define STAGE_WORDS 64
#define ADDR_MASK 0xFFFFFFFFFFull

enum {
  OP_RSA_CRT_SIGN = 0x03,
  OP_RSA_KEYGEN = 0x05,
  OP_ECDSA_SIGN = 0x10,
  OP_ECDH = 0x12,
  OP_X25519 = 0x13,
  OP_ECC_KEYGEN = 0x14,
  OP_KEY_ZEROIZE = 0x20
};

enum { CURVE_P256 = 1, CURVE_P384 = 2, CURVE_P521 = 3, CURVE_X25519 = 4 };

typedef struct {
  int used;
  int valid;
  int part;
  int length;
  int type;  /* header type: 1 RSA, curve + 1 for ECC */
  int bits;  /* modulus bits of an RSA record */
} kg_record_t;

typedef struct {
  int used;
  int part;
  uint32_t tag;
  int opcode;
  int first;
  int status;
  uint64_t charge;  /* exact cost, or 0 when only a nonzero charge is required */
  int on_core;
  int created;  /* a generation that made its record entry */
} kg_job_t;

static int enabled;
static kg_record_t kg_records[NUM_SLOTS];
static kg_job_t kg_jobs[MAX_KG_JOBS];
static uint64_t stage[STAGE_BUFFERS][STAGE_WORDS];
static char kg_message[512];

/* SETUP */
void tlm_kg_init(void) {
  memset(kg_records, 0, sizeof(kg_records));
  memset(kg_jobs, 0, sizeof(kg_jobs));
  kg_message[0] = 0;
}

void tlm_kg_enable(int on) { enabled = on; }

void tlm_kg_owner_change(int slot) {
  for (int s = 0; s < NUM_SLOTS; s++) {
    kg_record_t *record = &kg_records[s];
    if (record->used && slot >= s && slot < s + record->length) record->valid = 0;
  }
}

int tlm_kg_record_length(int slot) {
  return kg_records[slot].used ? kg_records[slot].length : 0;
}

static void drop_overlapping(int first, int length) {
  for (int s = 0; s < NUM_SLOTS; s++) {
    kg_record_t *record = &kg_records[s];
    if (record->used && s < first + length && first < s + record->length) record->used = 0;
  }
}

/* DESCRIPTOR */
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
} kg_desc_t;

static void parse(kg_desc_t *desc, uint64_t addr) {
  uint64_t word[8];
  for (int i = 0; i < 8; i++) word[i] = tlm_mem_read(addr + 8 * (uint64_t)i);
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

static int rsa_record_slots(int bits) {
  int half = (bits + 1023) / 1024;
  int full = (bits + 511) / 512;
  return 1 + 11 * half + 2 * full;
}

static int ecc_record_slots(int curve) {
  return curve == CURVE_P384 ? 4 : curve == CURVE_P521 ? 6 : 3;
}

static int curve_words(int curve) {
  return curve == CURVE_P384 ? 6 : curve == CURVE_P521 ? 9 : 4;
}

static int generation(int opcode) { return opcode == OP_RSA_KEYGEN || opcode == OP_ECC_KEYGEN; }

int tlm_kg_claims(int opcode, int slot) {
  if (!enabled) return 0;
  if (generation(opcode)) return 1;
  if (slot < 0 || slot >= NUM_SLOTS || !kg_records[slot].used) return 0;
  return opcode == OP_RSA_CRT_SIGN || opcode == OP_ECDSA_SIGN || opcode == OP_ECDH ||
         opcode == OP_X25519 || opcode == OP_KEY_ZEROIZE;
}

/* VALIDATION */
static int buffers_fail(int part, const kg_desc_t *desc, const int src_words[3],
                        const int dst_words[2]) {
  for (int i = 0; i < 3; i++)
    if (!tlm_window_allows(part, desc->src[i], src_words[i], 0)) return TLM_WINDOW;
  for (int i = 0; i < 2; i++)
    if (!tlm_window_allows(part, desc->dst[i], dst_words[i], 1)) return TLM_WINDOW;
  for (int i = 0; i < 3; i++)
    if (tlm_range_fails(desc->src[i], src_words[i], 0)) return TLM_READ_ERROR;
  return TLM_OK;
}

static int fields_fail(const kg_desc_t *desc) {
  int bad = desc->reserved;
  for (int i = 0; i < 3; i++) bad |= (desc->src[i] & 7) != 0;
  for (int i = 0; i < 2; i++) bad |= (desc->dst[i] & 7) != 0;
  return bad;
}

static int rsa_size_ok(int bits) { return bits % 64 == 0 && bits >= 512 && bits <= 4096; }

static int validate_generation(int part, const kg_desc_t *desc, int *length, int *type) {
  int src_words[3] = {0, 0, 0};
  int dst_words[2] = {0, 0};
  int rsa = desc->opcode == OP_RSA_KEYGEN;

  if (fields_fail(desc)) return TLM_BAD_FIELD;
  if (rsa && desc->curve != 0) return TLM_BAD_FIELD;
  if (!rsa && (desc->curve < CURVE_P256 || desc->curve > CURVE_X25519)) return TLM_BAD_FIELD;
  if (rsa && !rsa_size_ok(desc->bits)) return TLM_BAD_SIZE;
  if (desc->exp_bits != 0) return TLM_BAD_SIZE;

  *length = rsa ? rsa_record_slots(desc->bits) : ecc_record_slots(desc->curve);
  *type = rsa ? 1 : desc->curve + 1;
  if (!tlm_slots_owned(part, desc->slot, *length)) return TLM_KEY_SLOT;
  int claim = tlm_writer_check(desc->slot, *length);
  if (claim != TLM_OK) return claim;

  if (rsa) {
    src_words[0] = 1;
    dst_words[0] = desc->bits / 64;
  } else {
    dst_words[0] = desc->curve == CURVE_X25519 ? 4 : 2 * curve_words(desc->curve);
  }
  int status = buffers_fail(part, desc, src_words, dst_words);
  if (status != TLM_OK) return status;

  if (rsa) {
    uint64_t e = tlm_mem_read(desc->src[0]);
    if (e < 3 || (e & 1) == 0 || (e >> 32) != 0) return TLM_KEY_INVALID;
  }
  if (tlm_entropy_failed()) return TLM_ENTROPY;
  if (tlm_range_fails(desc->dst[0], dst_words[0], 1)) return TLM_WRITE_ERROR;
  return TLM_OK;
}

static int validate_use(int part, const kg_desc_t *desc, kg_job_t *job) {
  int src_words[3] = {0, 0, 0};
  int dst_words[2] = {0, 0};
  kg_record_t *record = &kg_records[desc->slot];
  int usable = record->valid && tlm_slots_owned(part, desc->slot, record->length);
  int held = tlm_writer_hold_length(desc->slot);
  int held_status = tlm_slots_owned(part, desc->slot, held) ? TLM_KEY_STATE : TLM_KEY_SLOT;

  if (fields_fail(desc)) return TLM_BAD_FIELD;
  switch (desc->opcode) {
    case OP_RSA_CRT_SIGN:
      if (desc->curve != 0) return TLM_BAD_FIELD;
      if (!rsa_size_ok(desc->bits) || desc->exp_bits != 0) return TLM_BAD_SIZE;
      if (held) return held_status;
      if (usable && record->type == 1 && record->bits != desc->bits) return TLM_BAD_SIZE;
      if (!usable || record->type != 1) return TLM_KEY_SLOT;
      src_words[0] = desc->bits / 64;
      dst_words[0] = desc->bits / 64;
      job->charge = cost_crt_first(desc->bits) + cost_crt_second(desc->bits);
      break;
    case OP_ECDSA_SIGN:
    case OP_ECDH:
    case OP_X25519: {
      int x25519 = desc->opcode == OP_X25519;
      int ecdh = desc->opcode == OP_ECDH;
      if (x25519 ? desc->curve != CURVE_X25519
                 : (desc->curve < CURVE_P256 || desc->curve > CURVE_P521))
        return TLM_BAD_FIELD;
      if (desc->exp_bits != 0) return TLM_BAD_SIZE;
      if (held) return held_status;
      if (!usable || record->type != desc->curve + 1) return TLM_KEY_SLOT;
      /* the peer points of these tests lie on their curves */
      src_words[0] = (ecdh ? 2 : 1) * curve_words(desc->curve);
      dst_words[0] = curve_words(desc->curve);
      dst_words[1] = x25519 || ecdh ? 0 : curve_words(desc->curve);
      job->charge = (uint64_t)tlm_ecc_full_cost(desc->opcode, desc->curve, 0);
      break;
    }
    default:
      if (held) return held_status;
      if (!usable) return TLM_KEY_SLOT;
      job->on_core = 0;
      return TLM_OK;
  }
  int status = buffers_fail(part, desc, src_words, dst_words);
  if (status != TLM_OK) return status;
  if (tlm_entropy_failed()) return TLM_ENTROPY;
  for (int i = 0; i < 2; i++)
    if (tlm_range_fails(desc->dst[i], dst_words[i], 1)) return TLM_WRITE_ERROR;
  return TLM_OK;
}

/* JOBS */
static kg_job_t *find(int part, uint32_t tag) {
  for (int i = 0; i < MAX_KG_JOBS; i++)
    if (kg_jobs[i].used && kg_jobs[i].part == part && kg_jobs[i].tag == tag) return &kg_jobs[i];
  return NULL;
}

static kg_job_t *fresh(void) {
  static int next;
  kg_job_t *job = &kg_jobs[next];
  next = (next + 1) % MAX_KG_JOBS;
  memset(job, 0, sizeof(*job));
  return job;
}

int tlm_kg_submit(int part, uint64_t desc_addr) {
  kg_desc_t desc;
  kg_job_t *job = fresh();
  parse(&desc, desc_addr);
  job->used = 1;
  job->part = part;
  job->tag = desc.tag;
  job->opcode = desc.opcode;
  job->first = desc.slot;
  job->on_core = 1;

  if (generation(desc.opcode)) {
    int length = 0;
    int type = 0;
    job->status = validate_generation(part, &desc, &length, &type);
    if (job->status == TLM_OK) {
      /* the clear of step 1 ends every record the new one overlaps */
      drop_overlapping(desc.slot, length);
      tlm_drop_rsa_records(desc.slot, length);
      tlm_ecc_overwrite(desc.slot, length);
      kg_record_t *record = &kg_records[desc.slot];
      record->used = 1;
      record->valid = 0;
      record->part = part;
      record->length = length;
      record->type = type;
      record->bits = desc.bits;
      job->created = 1;
    }
    return job->status;
  }

  job->status = validate_use(part, &desc, job);
  if (job->status == TLM_OK && desc.opcode == OP_KEY_ZEROIZE) {
    kg_records[desc.slot].valid = 0;
    kg_records[desc.slot].used = 0;
  }
  return job->status;
}

int tlm_kg_complete(int part, uint32_t tag, int status, uint64_t charged, char *message,
                    int size) {
  kg_job_t *job = find(part, tag);
  if (!job) {
    snprintf(message, (size_t)size, "partition %d tag 0x%08x: no key-generation prediction",
             part, tag);
    return 1;
  }
  if (generation(job->opcode)) {
    if (status == TLM_OK) kg_records[job->first].valid = 1;
    else if (job->created) kg_records[job->first].used = 0;

    /* a generation turned down by the validator runs no sub-job */
    if (!job->created && charged != 0) {
      snprintf(message, (size_t)size,
               "partition %d tag 0x%08x: key generation refused with status 0x%02x charged %llu",
               part, tag, status, (unsigned long long)charged);
      return 1;
    }

    /* sub-job cycles depend on the candidates drawn, so only their presence is checked */
    if (status == TLM_OK && charged == 0) {
      snprintf(message, (size_t)size, "partition %d tag 0x%08x: key generation charged 0", part,
               tag);
      return 1;
    }
    return 0;
  }
  uint64_t expected = status == TLM_OK && job->on_core ? job->charge : charged;
  if (status == TLM_ENTROPY || status == TLM_KEY_SLOT) expected = 0;
  if (charged != expected) {
    snprintf(message, (size_t)size,
             "partition %d tag 0x%08x: opcode 0x%02x on a generated record charged %llu, "
             "expected %llu",
             part, tag, job->opcode, (unsigned long long)charged, (unsigned long long)expected);
    return 1;
  }
  return 0;
}

/* LIBCRYPTO CHECKS */
const char *tlm_kg_message(void) { return kg_message; }

void tlm_kg_clear(void) { memset(stage, 0, sizeof(stage)); }

void tlm_kg_stage(int buffer, int index, uint64_t word) {
  if (buffer >= 0 && buffer < STAGE_BUFFERS && index >= 0 && index < STAGE_WORDS)
    stage[buffer][index] = word;
}

static BIGNUM *staged(int buffer) {
  unsigned char bytes[8 * STAGE_WORDS];
  for (int i = 0; i < STAGE_WORDS; i++)
    for (int b = 0; b < 8; b++) bytes[8 * i + b] = (unsigned char)(stage[buffer][i] >> (8 * b));
  return BN_lebin2bn(bytes, (int)sizeof(bytes), NULL);
}

int tlm_kg_rsa_check(int bits, uint64_t e) {
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *modulus = staged(0);
  BIGNUM *message = staged(1);
  BIGNUM *signature = staged(2);
  BIGNUM *exponent = BN_new();
  BIGNUM *recovered = BN_new();
  int failed = 1;
  BN_set_word(exponent, (BN_ULONG)e);
  if (BN_num_bits(modulus) != bits) {
    snprintf(kg_message, sizeof(kg_message), "N has %d bits, not %d", BN_num_bits(modulus), bits);
  } else if (!BN_is_odd(modulus)) {
    snprintf(kg_message, sizeof(kg_message), "N is even");
  } else if (BN_cmp(signature, modulus) >= 0) {
    snprintf(kg_message, sizeof(kg_message), "the signature is not below N");
  } else if (!BN_mod_exp(recovered, signature, exponent, modulus, ctx)) {
    snprintf(kg_message, sizeof(kg_message), "libcrypto could not raise the signature to e");
  } else if (BN_cmp(recovered, message) != 0) {
    snprintf(kg_message, sizeof(kg_message), "s^e mod N differs from the message (e = %llu)",
             (unsigned long long)e);
  } else {
    failed = 0;
  }
  BN_free(modulus);
  BN_free(message);
  BN_free(signature);
  BN_free(exponent);
  BN_free(recovered);
  BN_CTX_free(ctx);
  return failed;
}

/* base^exponent mod modulus from buffers 0 to 2 against the result in buffer 3 */
int tlm_kg_modexp_check(void) {
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *base = staged(0);
  BIGNUM *exponent = staged(1);
  BIGNUM *modulus = staged(2);
  BIGNUM *result = staged(3);
  BIGNUM *expected = BN_new();
  int failed = 1;
  if (!BN_is_odd(modulus)) {
    snprintf(kg_message, sizeof(kg_message), "the modulus is even");
  } else if (!BN_mod_exp(expected, base, exponent, modulus, ctx)) {
    snprintf(kg_message, sizeof(kg_message), "libcrypto could not raise the base");
  } else if (BN_cmp(expected, result) != 0) {
    char *hex = BN_bn2hex(expected);
    snprintf(kg_message, sizeof(kg_message), "the result differs from libcrypto's %.64s...", hex);
    OPENSSL_free(hex);
  } else {
    failed = 0;
  }
  BN_free(base);
  BN_free(exponent);
  BN_free(modulus);
  BN_free(result);
  BN_free(expected);
  BN_CTX_free(ctx);
  return failed;
}

static int curve_nid(int curve) {
  return curve == CURVE_P384 ? NID_secp384r1 : curve == CURVE_P521 ? NID_secp521r1
                                                                    : NID_X9_62_prime256v1;
}

static EC_POINT *staged_point(const EC_GROUP *group, BN_CTX *ctx) {
  BIGNUM *x = staged(0);
  BIGNUM *y = staged(1);
  EC_POINT *point = EC_POINT_new(group);
  if (!EC_POINT_set_affine_coordinates(group, point, x, y, ctx)) {
    EC_POINT_free(point);
    point = NULL;
  }
  BN_free(x);
  BN_free(y);
  return point;
}

int tlm_kg_point_check(int curve) {
  BN_CTX *ctx = BN_CTX_new();
  EC_GROUP *group = EC_GROUP_new_by_curve_name(curve_nid(curve));
  EC_POINT *point = staged_point(group, ctx);
  int failed = point == NULL || EC_POINT_is_on_curve(group, point, ctx) != 1;
  if (failed) snprintf(kg_message, sizeof(kg_message), "Q is not on curve %d", curve);
  EC_POINT_free(point);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return failed;
}

int tlm_kg_ecdsa_check(int curve) {
  BN_CTX *ctx = BN_CTX_new();
  EC_GROUP *group = EC_GROUP_new_by_curve_name(curve_nid(curve));
  EC_POINT *point = staged_point(group, ctx);
  EC_KEY *key = EC_KEY_new_by_curve_name(curve_nid(curve));
  ECDSA_SIG *sig = ECDSA_SIG_new();
  BIGNUM *hash = staged(2);
  int order_bits = EC_GROUP_order_bits(group);
  int digest_bytes = (order_bits + 7) / 8;
  unsigned char digest[66];
  int failed = 1;

  /* libcrypto keeps the leftmost order bits of the digest, so the value is aligned left */
  BN_mask_bits(hash, order_bits);
  BN_lshift(hash, hash, 8 * digest_bytes - order_bits);
  BN_bn2binpad(hash, digest, digest_bytes);
  ECDSA_SIG_set0(sig, staged(3), staged(4));
  if (point == NULL || !EC_KEY_set_public_key(key, point)) {
    snprintf(kg_message, sizeof(kg_message), "Q is not a point of curve %d", curve);
  } else if (ECDSA_do_verify(digest, digest_bytes, sig, key) != 1) {
    snprintf(kg_message, sizeof(kg_message), "the signature does not verify under Q");
  } else {
    failed = 0;
  }
  BN_free(hash);
  ECDSA_SIG_free(sig);
  EC_KEY_free(key);
  EC_POINT_free(point);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return failed;
}

static void staged_bytes(int buffer, unsigned char bytes[32]) {
  for (int i = 0; i < 32; i++) bytes[i] = (unsigned char)(stage[buffer][i / 8] >> (8 * (i % 8)));
}

int tlm_kg_x25519_check(void) {
  unsigned char public_u[32];
  unsigned char scalar[32];
  unsigned char shared[32];
  unsigned char expected[32];
  size_t length = sizeof(expected);
  int failed = 1;
  staged_bytes(0, public_u);
  staged_bytes(1, scalar);
  staged_bytes(2, shared);

  EVP_PKEY *own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, NULL, scalar, 32);
  EVP_PKEY *peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, NULL, public_u, 32);
  EVP_PKEY_CTX *ctx = own ? EVP_PKEY_CTX_new(own, NULL) : NULL;
  if (!ctx || !peer || EVP_PKEY_derive_init(ctx) != 1 || EVP_PKEY_derive_set_peer(ctx, peer) != 1 ||
      EVP_PKEY_derive(ctx, expected, &length) != 1) {
    snprintf(kg_message, sizeof(kg_message), "libcrypto refused the X25519 exchange");
  } else if (memcmp(expected, shared, 32) != 0) {
    snprintf(kg_message, sizeof(kg_message), "the shared u differs from the peer's view");
  } else {
    failed = 0;
  }
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return failed;
}

/* CHOSEN ENTROPY */
#define STREAM_WORDS 2048
#define MAX_CANDIDATES 64

static uint64_t stream[STREAM_WORDS];
static int stream_length;
static int candidate_count;
static int candidate_kind[MAX_CANDIDATES];
static int candidate_end[MAX_CANDIDATES];
static int candidate_rounds[MAX_CANDIDATES];
static BIGNUM *predicted_p;
static BIGNUM *predicted_q;
static BIGNUM *predicted_d;
static int exchanged;  /* q was drawn above p */

void tlm_kg_stream_clear(void) {
  stream_length = 0;
  candidate_count = 0;
}

void tlm_kg_stream_push(uint64_t word) {
  if (stream_length < STREAM_WORDS) stream[stream_length++] = word;
}

int tlm_kg_candidates(void) { return candidate_count; }

static int candidate_field(const int *field, int index) {
  return index >= 0 && index < candidate_count ? field[index] : -1;
}

int tlm_kg_candidate_kind(int index) { return candidate_field(candidate_kind, index); }
int tlm_kg_candidate_end(int index) { return candidate_field(candidate_end, index); }
int tlm_kg_candidate_rounds(int index) { return candidate_field(candidate_rounds, index); }

static void keep(BIGNUM **slot, const BIGNUM *value) {
  BN_free(*slot);
  *slot = value ? BN_dup(value) : NULL;
}

static void note(int kind, int end, int rounds) {
  if (candidate_count >= MAX_CANDIDATES) return;
  candidate_kind[candidate_count] = kind;
  candidate_end[candidate_count] = end;
  candidate_rounds[candidate_count] = rounds;
  candidate_count++;
}

/* words most significant first, as the draw takes them */
static BIGNUM *drawn(int at, int words) {
  BIGNUM *value = BN_new();
  BN_zero(value);
  for (int i = 0; i < words; i++) {
    BN_lshift(value, value, 64);
    BN_add_word(value, (BN_ULONG)stream[at + i]);
  }
  return value;
}

static int prime_rounds(int prime_bits) {
  return prime_bits < 1024 ? 7 : prime_bits < 1536 ? 5 : 4;
}

static int divisible_by_small_prime(const BIGNUM *value) {
  for (BN_ULONG f = 3; f <= 251; f += 2) {
    int prime = 1;
    for (BN_ULONG g = 3; g * g <= f; g += 2) prime &= (f % g) != 0;
    if (prime && BN_mod_word(value, f) == 0) return 1;
  }
  return 0;
}

static BN_ULONG gcd_word(BN_ULONG a, BN_ULONG b) {
  while (b) {
    BN_ULONG t = a % b;
    a = b;
    b = t;
  }
  return a;
}

/* With a 64-bit top word the top 128 bits must differ by more than 2^28, with a 32-bit top word
   the top 96 bits by more than 1. */
static int clear_of(const BIGNUM *q, const BIGNUM *p, int prime_bits) {
  int top_bits = prime_bits % 64 == 0 ? 128 : 96;
  BIGNUM *top_p = BN_new();
  BIGNUM *top_q = BN_new();
  BIGNUM *gap = BN_new();
  BIGNUM *limit = BN_new();
  BN_rshift(top_p, p, prime_bits - top_bits);
  BN_rshift(top_q, q, prime_bits - top_bits);
  BN_sub(gap, top_p, top_q);
  BN_set_negative(gap, 0);
  BN_set_word(limit, top_bits == 128 ? 1ul << 28 : 1);
  int clear = BN_cmp(gap, limit) > 0;
  BN_free(top_p);
  BN_free(top_q);
  BN_free(gap);
  BN_free(limit);
  return clear;
}

int tlm_kg_exchanged(void) { return exchanged; }

uint64_t tlm_kg_prime_word(int which, int index) {
  const BIGNUM *prime = which == 0 ? predicted_p : predicted_q;
  unsigned char bytes[8];
  uint64_t word = 0;
  if (!prime || index < 0) return 0;
  BIGNUM *shifted = BN_new();
  BN_rshift(shifted, prime, 64 * index);
  BN_mask_bits(shifted, 64);
  BN_bn2binpad(shifted, bytes, 8);
  for (int b = 0; b < 8; b++) word = word << 8 | bytes[b];
  BN_free(shifted);
  return word;
}

int tlm_kg_rsa_predict(int bits, uint64_t e) {
  BN_CTX *ctx = BN_CTX_new();
  int prime_bits = bits / 2;
  int words = (bits + 127) / 128;
  int at = 0;
  BIGNUM *found[2] = {NULL, NULL};
  candidate_count = 0;
  exchanged = 0;

  for (int which = 0; which < 2 && at + words <= stream_length;) {
    BIGNUM *value = drawn(at, words);
    at += words;
    BN_mask_bits(value, prime_bits);
    BN_set_bit(value, prime_bits - 1);
    BN_set_bit(value, prime_bits - 2);
    BN_set_bit(value, 0);

    int s = 1;
    while (s < prime_bits && !BN_is_bit_set(value, s)) s++;
    BN_ULONG y = BN_mod_word(value, (BN_ULONG)e);
    y = (y + (BN_ULONG)e - 1) % (BN_ULONG)e;

    int kind;
    if (divisible_by_small_prime(value))
      kind = KG_KIND_DIVISION;
    else if (which == 1 && !clear_of(value, found[0], prime_bits))
      kind = KG_KIND_DISTANCE;
    else if (gcd_word(y, (BN_ULONG)e) != 1)
      kind = KG_KIND_GCD;
    else if (s > 64)
      kind = KG_KIND_DEEP;
    else if (BN_check_prime(value, ctx, NULL) != 1)
      kind = KG_KIND_COMPOSITE;
    else
      kind = KG_KIND_PRIME;

    int rounds = kind == KG_KIND_PRIME ? prime_rounds(prime_bits)
                 : kind == KG_KIND_DEEP || kind == KG_KIND_COMPOSITE ? 1
                                                                     : 0;
    note(kind, at, rounds);
    if (kind == KG_KIND_PRIME)
      found[which++] = value;
    else
      BN_free(value);
  }

  int failed = !found[0] || !found[1];
  if (failed)
    snprintf(kg_message, sizeof(kg_message), "the stream of %d words holds no %s", stream_length,
             found[0] ? "q" : "p");

  /* larger prime into the p field */
  if (!failed && BN_cmp(found[1], found[0]) > 0) {
    BIGNUM *larger = found[1];
    found[1] = found[0];
    found[0] = larger;
    exchanged = 1;
  }
  keep(&predicted_p, found[0]);
  keep(&predicted_q, found[1]);
  BN_free(found[0]);
  BN_free(found[1]);
  BN_CTX_free(ctx);
  return failed;
}

static int curve_order(int curve, BIGNUM *order) {
  EC_GROUP *group = EC_GROUP_new_by_curve_name(curve_nid(curve));
  int ok = group && BN_copy(order, EC_GROUP_get0_order(group)) != NULL;
  EC_GROUP_free(group);
  return ok;
}

int tlm_kg_ecc_predict(int curve) {
  int words = curve_words(curve);
  int at = 0;
  BIGNUM *order = BN_new();
  candidate_count = 0;
  keep(&predicted_d, NULL);
  curve_order(curve, order);
  while (!predicted_d && at + words <= stream_length) {
    BIGNUM *value = drawn(at, words);
    at += words;
    if (curve == CURVE_P521) BN_mask_bits(value, 521);
    /* an X25519 scalar is drawn once and clamped by the function itself */
    int valid = curve == CURVE_X25519 || (!BN_is_zero(value) && BN_cmp(value, order) < 0);
    note(valid ? KG_KIND_SCALAR : KG_KIND_RANGE, at, 0);
    if (valid) keep(&predicted_d, value);
    BN_free(value);
  }
  BN_free(order);
  if (!predicted_d) {
    snprintf(kg_message, sizeof(kg_message), "the stream of %d words holds no scalar",
             stream_length);
    return 1;
  }
  return 0;
}

int tlm_kg_rsa_key_check(int bits, uint64_t e) {
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *modulus = staged(0);
  BIGNUM *message = staged(1);
  BIGNUM *signature = staged(2);
  BIGNUM *product = BN_new();
  BIGNUM *p1 = BN_new();
  BIGNUM *q1 = BN_new();
  BIGNUM *lcm = BN_new();
  BIGNUM *g = BN_new();
  BIGNUM *exponent = BN_new();
  BIGNUM *d = BN_new();
  BIGNUM *expected = BN_new();
  int failed = 1;

  if (!predicted_p || !predicted_q) {
    snprintf(kg_message, sizeof(kg_message), "no prediction of p and q");
    goto done;
  }
  BN_mul(product, predicted_p, predicted_q, ctx);
  BN_sub(p1, predicted_p, BN_value_one());
  BN_sub(q1, predicted_q, BN_value_one());
  BN_gcd(g, p1, q1, ctx);
  BN_mul(lcm, p1, q1, ctx);
  BN_div(lcm, NULL, lcm, g, ctx);
  BN_set_word(exponent, (BN_ULONG)e);
  if (BN_check_prime(predicted_p, ctx, NULL) != 1 || BN_check_prime(predicted_q, ctx, NULL) != 1) {
    snprintf(kg_message, sizeof(kg_message), "the predicted p or q is not prime");
  } else if (BN_cmp(product, modulus) != 0) {
    snprintf(kg_message, sizeof(kg_message),
             "N differs from the product of the predicted primes (%d and %d bits)",
             BN_num_bits(modulus), BN_num_bits(product));
  } else if (BN_num_bits(modulus) != bits) {
    snprintf(kg_message, sizeof(kg_message), "N has %d bits, not %d", BN_num_bits(modulus), bits);
  } else if (!BN_mod_inverse(d, exponent, lcm, ctx)) {
    snprintf(kg_message, sizeof(kg_message), "e has no inverse modulo lcm(p - 1, q - 1)");
  } else if (!BN_mod_exp(expected, message, d, modulus, ctx) || BN_cmp(expected, signature)) {
    snprintf(kg_message, sizeof(kg_message), "the signature differs from x^d mod N");
  } else {
    failed = 0;
  }
done:
  BN_free(modulus);
  BN_free(message);
  BN_free(signature);
  BN_free(product);
  BN_free(p1);
  BN_free(q1);
  BN_free(lcm);
  BN_free(g);
  BN_free(exponent);
  BN_free(d);
  BN_free(expected);
  BN_CTX_free(ctx);
  return failed;
}

/* x of scalar times point, or of scalar times G without a point */
static BIGNUM *multiple_x(int curve, const BIGNUM *scalar, const EC_POINT *point,
                          BIGNUM *y_out) {
  BN_CTX *ctx = BN_CTX_new();
  EC_GROUP *group = EC_GROUP_new_by_curve_name(curve_nid(curve));
  EC_POINT *result = EC_POINT_new(group);
  BIGNUM *x = BN_new();
  int ok = point ? EC_POINT_mul(group, result, NULL, point, scalar, ctx)
                 : EC_POINT_mul(group, result, scalar, NULL, NULL, ctx);
  if (!ok || !EC_POINT_get_affine_coordinates(group, result, x, y_out, ctx)) {
    BN_free(x);
    x = NULL;
  }
  EC_POINT_free(result);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return x;
}

int tlm_kg_ecc_key_check(int curve) {
  BIGNUM *x = staged(0);
  BIGNUM *y = staged(1);
  BIGNUM *expected_y = BN_new();
  BIGNUM *expected_x = predicted_d ? multiple_x(curve, predicted_d, NULL, expected_y) : NULL;
  int failed = !expected_x || BN_cmp(x, expected_x) || BN_cmp(y, expected_y);
  if (failed)
    snprintf(kg_message, sizeof(kg_message), "Q differs from d G for the predicted d");
  BN_free(x);
  BN_free(y);
  BN_free(expected_x);
  BN_free(expected_y);
  return failed;
}

int tlm_kg_x25519_key_check(void) {
  unsigned char scalar[32];
  unsigned char base[32] = {9};
  unsigned char expected[32];
  unsigned char seen[32];
  size_t length = sizeof(expected);
  int failed = 1;
  if (!predicted_d || BN_bn2lebinpad(predicted_d, scalar, 32) != 32) {
    snprintf(kg_message, sizeof(kg_message), "no predicted X25519 scalar");
    return 1;
  }
  staged_bytes(0, seen);
  EVP_PKEY *own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, NULL, scalar, 32);
  EVP_PKEY *peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, NULL, base, 32);
  EVP_PKEY_CTX *ctx = own ? EVP_PKEY_CTX_new(own, NULL) : NULL;
  if (!ctx || !peer || EVP_PKEY_derive_init(ctx) != 1 || EVP_PKEY_derive_set_peer(ctx, peer) != 1 ||
      EVP_PKEY_derive(ctx, expected, &length) != 1)
    snprintf(kg_message, sizeof(kg_message), "libcrypto refused the X25519 base multiplication");
  else if (memcmp(expected, seen, 32) != 0)
    snprintf(kg_message, sizeof(kg_message), "u differs from X25519 of the predicted scalar");
  else
    failed = 0;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return failed;
}

int tlm_kg_ecdh_check(int curve) {
  BN_CTX *ctx = BN_CTX_new();
  EC_GROUP *group = EC_GROUP_new_by_curve_name(curve_nid(curve));
  EC_POINT *point = staged_point(group, ctx);
  BIGNUM *scalar = staged(2);
  BIGNUM *shared = staged(3);
  BIGNUM *expected = point ? multiple_x(curve, scalar, point, NULL) : NULL;
  int failed = !expected || BN_cmp(expected, shared);
  if (failed)
    snprintf(kg_message, sizeof(kg_message), "the shared x differs from x of k Q");
  BN_free(scalar);
  BN_free(shared);
  BN_free(expected);
  EC_POINT_free(point);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return failed;
}

/* The round runs the body M(h) of RSA_MR_ROUND on the prime's h words, which is taken from the
   cost of that job less its operand loads and scrub. */
uint64_t tlm_kg_round_cost(int bits) {
  int h = bits / 64;
  int even = h + h % 2;
  int witness = even < 32 ? even : 32;
  uint64_t scrub = (uint64_t)cost_scrub_cycles() + 1;
  uint64_t key_in_h = 5ull * (uint64_t)(h / 2) + 10;
  uint64_t key_in_even = 5ull * (uint64_t)(even / 2) + 10;
  uint64_t body = cost_mr_round(32 * h) - scrub - (3 + 3 * key_in_h + 13);
  uint64_t steps = 5 + 2 * key_in_even + 13 + (uint64_t)(even + 5) + (uint64_t)(witness + 4) +
                   4ull * (uint64_t)(h + 5) + 1 + body;
  return steps + scrub;
}
