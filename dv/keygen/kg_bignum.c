#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <openssl/bn.h>

#define KG_BIG_MAX_BITS 16384

static BN_CTX *context;

static void kg_big_fatal(const char *message)
{
    fprintf(stderr, "kg_bignum: %s\n", message);
    exit(1);
}

static int kg_big_words(int width)
{
    if (width <= 0 || width > KG_BIG_MAX_BITS || width % 32 != 0)
        kg_big_fatal("width must be a multiple of 32 bits up to 16384");
    if (context == NULL && (context = BN_CTX_new()) == NULL)
        kg_big_fatal("no BN_CTX");
    return width / 32;
}

/* Packed bit vectors come as 32-bit words, least significant first. */
static BIGNUM *kg_big_read(const uint32_t *words, int width)
{
    unsigned char bytes[KG_BIG_MAX_BITS / 8];
    int count = kg_big_words(width);
    for (int index = 0; index < count; index++)
        for (int byte = 0; byte < 4; byte++)
            bytes[4 * index + byte] = (unsigned char)(words[index] >> (8 * byte));
    BIGNUM *value = BN_lebin2bn(bytes, 4 * count, NULL);
    if (value == NULL)
        kg_big_fatal("BN_lebin2bn failed");
    return value;
}

static void kg_big_write(uint32_t *words, const BIGNUM *value, int width)
{
    unsigned char bytes[KG_BIG_MAX_BITS / 8];
    int count = kg_big_words(width);
    if (BN_bn2lebinpad(value, bytes, 4 * count) < 0)
        kg_big_fatal("result wider than the vector");
    for (int index = 0; index < count; index++) {
        uint32_t word = 0;
        for (int byte = 0; byte < 4; byte++)
            word |= (uint32_t)bytes[4 * index + byte] << (8 * byte);
        words[index] = word;
    }
}

/* The callers pass a nonzero modulus. */
void kg_big_mod(uint32_t *result, const uint32_t *value, const uint32_t *modulus, int width)
{
    BIGNUM *a = kg_big_read(value, width);
    BIGNUM *m = kg_big_read(modulus, width);
    BIGNUM *r = BN_new();
    if (r == NULL || BN_nnmod(r, a, m, context) != 1)
        kg_big_fatal("BN_nnmod failed");
    kg_big_write(result, r, width);
    BN_free(a);
    BN_free(m);
    BN_free(r);
}

void kg_big_mul_mod(uint32_t *result, const uint32_t *left, const uint32_t *right,
                    const uint32_t *modulus, int width)
{
    BIGNUM *a = kg_big_read(left, width);
    BIGNUM *b = kg_big_read(right, width);
    BIGNUM *m = kg_big_read(modulus, width);
    BIGNUM *r = BN_new();
    if (r == NULL || BN_mod_mul(r, a, b, m, context) != 1)
        kg_big_fatal("BN_mod_mul failed");
    kg_big_write(result, r, width);
    BN_free(a);
    BN_free(b);
    BN_free(m);
    BN_free(r);
}

/* Only the low `bits` bits of the exponent count, as in a square-and-multiply loop over them. */
void kg_big_mod_pow(uint32_t *result, const uint32_t *base, const uint32_t *exponent,
                    const uint32_t *modulus, int bits, int width)
{
    BIGNUM *b = kg_big_read(base, width);
    BIGNUM *e = kg_big_read(exponent, width);
    BIGNUM *m = kg_big_read(modulus, width);
    BIGNUM *r = BN_new();
    if (r == NULL)
        kg_big_fatal("BN_new failed");
    if (bits <= 0) {
        BN_one(r);
    } else {
        if (bits < width)
            BN_mask_bits(e, bits);
        if (BN_mod_exp(r, b, e, m, context) != 1)
            kg_big_fatal("BN_mod_exp failed");
        if (BN_is_one(m))
            BN_zero(r);
    }
    kg_big_write(result, r, width);
    BN_free(b);
    BN_free(e);
    BN_free(m);
    BN_free(r);
}
