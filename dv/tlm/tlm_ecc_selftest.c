#include <stdio.h>
#include <string.h>

#include "../model/srg_ecc_model.h"
#include "../model/srg_model.h"
#include "srg_tlm.h"
#include "srg_tlm_ecc.h"

#define REGION 0x100000000ull
#define SQ (REGION + 0x0)
#define HEAP (REGION + 0x10000)
#define L SRG_ECC_LIMBS
#define FILL 0xF11FF11F00000000ull

static int failures;
static int passes;
static uint32_t next_tag;
static uint64_t heap = HEAP;

static void expect(int seen, int expected, const char *name) {
  if (seen != expected) {
    printf("tlm ecc: %s: got 0x%02x, expected 0x%02x\n", name, seen, expected);
    failures++;
  } else {
    passes++;
  }
}

static uint64_t place(const uint32_t *value, int words) {
  uint64_t addr = heap;
  for (int i = 0; i < words; i++)
    tlm_mem_write(addr + 8ull * i, (uint64_t)value[2 * i] | (uint64_t)value[2 * i + 1] << 32);
  heap += 8ull * (uint64_t)words + 64;
  return addr;
}

static uint64_t place_point(const uint32_t *x, const uint32_t *y, int words) {
  uint64_t addr = heap;
  for (int i = 0; i < words; i++) {
    tlm_mem_write(addr + 8ull * (uint64_t)i, (uint64_t)x[2 * i] | (uint64_t)x[2 * i + 1] << 32);
    tlm_mem_write(addr + 8ull * (uint64_t)(words + i),
                  (uint64_t)y[2 * i] | (uint64_t)y[2 * i + 1] << 32);
  }
  heap += 16ull * (uint64_t)words + 64;
  return addr;
}

static uint64_t buffer(int words) {
  uint64_t addr = heap;
  for (int i = 0; i < words; i++) tlm_mem_write(addr + 8ull * i, FILL | (uint64_t)i);
  heap += 8ull * (uint64_t)words + 64;
  return addr;
}

static int submit(int opcode, int curve, int bits, int slot, const uint64_t src[3],
                  const uint64_t dst[2], uint32_t *tag) {
  uint64_t desc[8];
  memset(desc, 0, sizeof(desc));
  desc[0] = (uint64_t)opcode | (uint64_t)curve << 16 | (uint64_t)bits << 32 | (uint64_t)slot << 48;
  desc[1] = next_tag;
  for (int i = 0; i < 3; i++) desc[2 + i] = src ? src[i] : 0;
  for (int i = 0; i < 2; i++) desc[5 + i] = dst ? dst[i] : 0;
  uint64_t entry = SQ + 64ull * (next_tag % 64);
  for (int i = 0; i < 8; i++) tlm_mem_write(entry + 8ull * i, desc[i]);
  *tag = next_tag++;
  return tlm_submit(0, entry);
}

/* the design's side: write words into a result buffer and tell the checker */
static void write_result(uint32_t tag, int which, const uint32_t *value, int words) {
  for (int i = 0; i < words; i++) {
    uint64_t word = (uint64_t)value[2 * i] | (uint64_t)value[2 * i + 1] << 32;
    tlm_ecc_observe(0, (int)tag, which, i, word);
  }
}

static void fill_result(uint32_t tag, int which, int words) {
  for (int i = 0; i < words; i++) tlm_ecc_observe(0, (int)tag, which, i, FILL | (uint64_t)i);
}

int main(void) {
  const srg_curve_t *p256 = srg_ecc_curve(SRG_CURVE_P256);
  uint32_t d[L] = {0x1234567u, 0x89ABCDEu, 5};
  uint32_t qx[L], qy[L], hash[L], k[L], r[L], s[L], zero[L] = {0};
  uint64_t src[3] = {0, 0, 0};
  uint64_t dst[2] = {0, 0};
  uint32_t tag;

  tlm_init(4, 2, 8, 2048);
  tlm_set_window(0, 0, REGION, REGION + 0xFFFFF, 1, 1);
  for (int s_index = 0; s_index < 16; s_index++) tlm_set_owner(s_index, 0, 1);
  srg_ecc_mul(p256, qx, qy, d, p256->gx, p256->gy);

  /* UNSUPPORTED until enabled */
  src[0] = place(d, 4);
  expect(submit(0x15, 1, 256, 0, src, NULL, &tag), TLM_UNSUPPORTED, "import before enable");
  tlm_ecc_enable(1);

  /* import, with the scalar checks */
  expect(submit(0x15, 1, 256, 0, src, NULL, &tag), TLM_OK, "import");
  uint64_t import_cost = (uint64_t)tlm_ecc_full_cost(0x15, 1, 0);
  expect(tlm_complete(0, (uint64_t)tag | 0x15ull << 40, import_cost - 1, -1) != 0, 1,
         "wrong charge");
  expect(tlm_complete(0, (uint64_t)tag | 0x15ull << 40, import_cost, -1), 1, "repeated record");
  src[0] = place(zero, 4);
  expect(submit(0x15, 1, 256, 4, src, NULL, &tag), TLM_KEY_INVALID, "import of zero");
  expect(tlm_complete(0, (uint64_t)tag | 0x0Bull << 32 | 0x15ull << 40,
                      (uint64_t)tlm_ecc_end_cost(0x15, 1, 0, END_D_ZERO), -1),
         0, "record of the import of zero");
  src[0] = place(p256->n, 4);
  expect(submit(0x15, 1, 256, 4, src, NULL, &tag), TLM_KEY_INVALID, "import of n");
  expect(tlm_complete(0, (uint64_t)tag | 0x0Bull << 32 | 0x15ull << 40,
                      (uint64_t)tlm_ecc_end_cost(0x15, 1, 0, END_D_HIGH), -1),
         0, "record of the import of n");
  src[0] = place(d, 4);
  expect(submit(0x15, 1, 384, 4, src, NULL, &tag), TLM_OK, "import with another size_bits");

  /* writers that meet a held or valid record */
  expect(submit(0x15, 1, 256, 4, src, NULL, &tag), TLM_KEY_STATE, "import of a held record");
  expect(submit(0x20, 0, 0, 4, NULL, NULL, &tag), TLM_KEY_STATE,
         "zeroization of a record held by an import");
  expect(submit(0x15, 1, 256, 6, src, NULL, &tag), TLM_KEY_SLOT, "import inside a held record");
  expect(submit(0x15, 1, 256, 2, src, NULL, &tag), TLM_KEY_SLOT, "import across two records");
  expect(submit(0x15, 5, 256, 4, src, NULL, &tag), TLM_BAD_FIELD, "import of curve 5");
  expect(submit(0x15, 1, 256, 20, src, NULL, &tag), TLM_KEY_SLOT, "import into unowned slots");
  expect(submit(0x14, 1, 256, 4, src, NULL, &tag), TLM_WINDOW,
         "key generation with its result outside the windows");

  /* signature from unknown entropy, checked by verifying it */
  memset(hash, 0x5A, sizeof(uint32_t) * 8);
  src[0] = place(hash, 4);
  dst[0] = buffer(4);
  dst[1] = buffer(4);
  expect(submit(0x10, 1, 256, 0, src, dst, &tag), TLM_OK, "signature");
  k[0] = 77;
  for (int i = 1; i < L; i++) k[i] = 0;
  srg_ecdsa_sign(p256, r, s, d, hash, k);
  write_result(tag, 0, r, 4);
  write_result(tag, 1, s, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 0, "good signature");
  s[0] ^= 1;
  write_result(tag, 1, s, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 1, "bad signature");

  /* signature from known entropy: exact r and s, and a retry for E = n */
  uint64_t words[L / 2];
  srg_limbs_to_words64(words, p256->n, 5);
  words[0] -= 1;
  for (int i = 0; i < 6; i++) tlm_ecc_next_entropy(i, i < 5 ? words[i] : 99);
  expect(submit(0x10, 1, 256, 0, src, dst, &tag), TLM_OK, "signature with k = n - 1");
  srg_bn_sub(k, p256->n, (uint32_t[L]){1}, L);
  srg_ecdsa_sign(p256, r, s, d, hash, k);
  write_result(tag, 0, r, 4);
  write_result(tag, 1, s, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 0, "exact signature with k = n - 1");
  words[0] += 1;
  for (int i = 0; i < 6; i++) tlm_ecc_next_entropy(i, i < 5 ? words[i] : 99);
  expect(submit(0x10, 1, 256, 0, src, dst, &tag), TLM_RETRY, "signature with E = n");
  fill_result(tag, 0, 4);
  fill_result(tag, 1, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 0, "nothing written on a retry");

  /* verify: valid, corrupted, out of range, infinity, invalid public key */
  src[0] = place(hash, 4);
  src[1] = place_point(qx, qy, 4);
  src[2] = place_point(r, s, 4);
  expect(submit(0x11, 1, 256, 0, src, NULL, &tag), TLM_OK, "verify");
  s[1] ^= 4;
  src[2] = place_point(r, s, 4);
  expect(submit(0x11, 1, 256, 0, src, NULL, &tag), TLM_SIG_INVALID, "verify of a bad s");
  src[2] = place_point(zero, s, 4);
  expect(submit(0x11, 1, 256, 0, src, NULL, &tag), TLM_SIG_INVALID, "verify of r = 0");
  qy[0] ^= 1;
  src[1] = place_point(qx, qy, 4);
  expect(submit(0x11, 1, 256, 0, src, NULL, &tag), TLM_POINT_INVALID, "verify, Q off the curve");
  qy[0] ^= 1;

  /* ECDH, exact, and an invalid peer */
  uint32_t sx[L], sy[L];
  src[0] = place_point(p256->gx, p256->gy, 4);
  dst[0] = buffer(4);
  expect(submit(0x12, 1, 256, 0, src, dst, &tag), TLM_OK, "ECDH");
  srg_ecc_mul(p256, sx, sy, d, p256->gx, p256->gy);
  write_result(tag, 0, sx, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 0, "ECDH result");
  src[0] = place_point(zero, zero, 4);
  expect(submit(0x12, 1, 256, 0, src, dst, &tag), TLM_POINT_INVALID, "ECDH with (0, 0)");

  /* X25519 import and jobs, including a low-order u */
  uint32_t scalar[L] = {0x11111111u, 2, 3, 4, 5, 6, 7, 0x8};
  uint32_t u[L] = {9}, out[L], one[L] = {1};
  src[0] = place(scalar, 4);
  expect(submit(0x15, 4, 255, 8, src, NULL, &tag), TLM_OK, "X25519 import");
  expect(tlm_complete(0, (uint64_t)tag | 0x15ull << 40, (uint64_t)tlm_ecc_full_cost(0x15, 4, 0), -1),
         0, "X25519 import record");
  src[0] = place(u, 4);
  dst[0] = buffer(4);
  expect(submit(0x13, 4, 255, 8, src, dst, &tag), TLM_OK, "X25519");
  srg_x25519(out, scalar, u);
  write_result(tag, 0, out, 4);
  expect(tlm_ecc_check_result(0, (int)tag, FILL), 0, "X25519 result");
  src[0] = place(one, 4);
  expect(submit(0x13, 4, 255, 8, src, dst, &tag), TLM_POINT_INVALID, "X25519 of u = 1");
  expect(submit(0x13, 1, 256, 8, src, dst, &tag), TLM_BAD_FIELD, "X25519 on P-256");
  expect(submit(0x10, 1, 256, 8, src, dst, &tag), TLM_KEY_SLOT, "signature on an X25519 record");

  /* zeroization, then the record is gone; entropy failure */
  expect(submit(0x20, 0, 0, 8, NULL, NULL, &tag), TLM_OK, "zeroization");
  uint32_t zeroization = tag;
  expect(submit(0x13, 4, 255, 8, src, dst, &tag), TLM_KEY_SLOT, "X25519 after zeroization");

  /* the record stays claimed until the zeroization's record */
  expect(submit(0x15, 4, 255, 8, src, NULL, &tag), TLM_KEY_SLOT, "import of a record being zeroized");
  expect(submit(0x15, 4, 255, 10, src, NULL, &tag), TLM_KEY_SLOT,
         "import over a record being zeroized");
  expect(tlm_complete(0, (uint64_t)zeroization | 0x20ull << 40, 0, -1), 0, "zeroization record");
  expect(submit(0x15, 4, 255, 10, src, NULL, &tag), TLM_OK, "import after the zeroization");
  tlm_set_entropy_fail(1);
  src[0] = place(hash, 4);
  dst[0] = buffer(4);
  expect(submit(0x10, 1, 256, 0, src, dst, &tag), TLM_ENTROPY, "signature under the latch");
  tlm_set_entropy_fail(0);
  tlm_set_owner(1, 1, 1);
  expect(submit(0x10, 1, 256, 0, src, dst, &tag), TLM_KEY_SLOT, "signature after an owner change");

  /* a zeroization validated before its partition's reset keeps its record's mark */
  src[0] = place(scalar, 4);
  expect(submit(0x15, 4, 255, 13, src, NULL, &tag), TLM_OK, "import before the reset");
  expect(tlm_complete(0, (uint64_t)tag | 0x15ull << 40, (uint64_t)tlm_ecc_full_cost(0x15, 4, 0), -1),
         0, "import record before the reset");
  expect(submit(0x20, 0, 0, 13, NULL, NULL, &tag), TLM_OK, "zeroization before the reset");
  tlm_part_reset(0);
  expect(tlm_kept_zeroize_count(), 1, "zeroization kept through the reset");
  expect(tlm_kept_zeroize_slots(), 3, "slots of the kept zeroization");
  expect(submit(0x15, 4, 255, 13, src, NULL, &tag), TLM_KEY_SLOT,
         "import of a record still marked after the reset");
  tlm_kept_zeroize_done();
  expect(tlm_kept_zeroize_count(), 0, "no zeroization kept once the engine has run");
  expect(submit(0x15, 4, 255, 13, src, NULL, &tag), TLM_OK, "import once the engine has run");

  /* the cost table's figures at the default build */
  static const struct {
    int opcode, curve, digits;
    int64_t cycles;
  } figures[] = {
      {0x10, 1, 0, 890124},   {0x12, 1, 0, 868628},   {0x15, 1, 0, 868978},
      {0x11, 1, 0, 333202},   {0x11, 1, 256, 713106}, {0x10, 2, 0, 1752968},
      {0x12, 2, 0, 1706638},  {0x15, 2, 0, 1707107},  {0x11, 2, 384, 1499840},
      {0x10, 3, 0, 3314999},  {0x12, 3, 0, 3219027},  {0x15, 3, 0, 3219659},
      {0x11, 3, 521, 2944549}, {0x11, 3, 1, 1405349}, {0x15, 4, 0, 212911},
      {0x13, 4, 0, 212639},
  };
  tlm_init(8, 4, 8, 4096);
  for (int i = 0; i < (int)(sizeof(figures) / sizeof(figures[0])); i++) {
    int64_t cycles = tlm_ecc_full_cost(figures[i].opcode, figures[i].curve, figures[i].digits);
    if (cycles != figures[i].cycles) {
      printf("tlm ecc: opcode 0x%02x curve %d costs %lld, the table %lld\n", figures[i].opcode,
             figures[i].curve, (long long)cycles, (long long)figures[i].cycles);
      failures++;
    } else {
      passes++;
    }
  }

  /* early ends that the formulas give, against the cost table's figures */
  static const struct {
    int opcode, curve, digits;
    ecc_end_t end;
    int64_t cycles;
  } ends[] = {
      {0x12, 1, 0, END_PEER_X_HIGH, 1601},    {0x12, 2, 0, END_PEER_X_HIGH, 1827},
      {0x12, 3, 0, END_PEER_X_HIGH, 2144},    {0x12, 1, 0, END_PEER_Y_HIGH, 1615},
      {0x12, 2, 0, END_PEER_Y_HIGH, 1845},    {0x12, 3, 0, END_PEER_Y_HIGH, 2168},
      {0x11, 1, 0, END_KEY_X_HIGH, 1778},     {0x11, 2, 0, END_KEY_X_HIGH, 2068},
      {0x11, 3, 0, END_KEY_X_HIGH, 2475},     {0x11, 1, 0, END_KEY_Y_HIGH, 1792},
      {0x11, 2, 0, END_KEY_Y_HIGH, 2086},     {0x11, 3, 0, END_KEY_Y_HIGH, 2499},
      {0x11, 1, 0, END_INFINITY, 313078},     {0x11, 2, 0, END_INFINITY, 657590},
      {0x11, 3, 0, END_INFINITY, 1297661},    {0x11, 1, 1, END_INFINITY, 314562},
      {0x11, 2, 1, END_INFINITY, 659660},     {0x11, 3, 1, END_INFINITY, 1300621},
      {0x12, 1, 0, END_FAULT, 868590},        {0x12, 2, 0, END_FAULT, 1706588},
      {0x12, 3, 0, END_FAULT, 3218960},       {0x10, 1, 0, END_FAULT, 890124},
  };
  for (int i = 0; i < (int)(sizeof(ends) / sizeof(ends[0])); i++) {
    int64_t cycles = tlm_ecc_end_cost(ends[i].opcode, ends[i].curve, ends[i].digits, ends[i].end);
    if (cycles != ends[i].cycles) {
      printf("tlm ecc: opcode 0x%02x curve %d end %d costs %lld, the table %lld\n",
             ends[i].opcode, ends[i].curve, (int)ends[i].end, (long long)cycles,
             (long long)ends[i].cycles);
      failures++;
    } else {
      passes++;
    }
  }

  printf("tlm ecc: %d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
