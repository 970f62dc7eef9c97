#!/usr/bin/env python3
"""Checks the model's libcrypto checks of generated keys on keys made by Python's cryptography."""

import argparse
import ctypes
import math
import random
import sys

from cryptography.hazmat.primitives import hashes, serialization
from cryptography.hazmat.primitives.asymmetric import ec, rsa, utils, x25519

CURVES = {1: ec.SECP256R1(), 2: ec.SECP384R1(), 3: ec.SECP521R1()}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("library")
    parser.add_argument("fixtures")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lib = ctypes.CDLL(args.library)
    lib.tlm_kg_stage.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint64]
    lib.tlm_kg_rsa_check.argtypes = [ctypes.c_int, ctypes.c_uint64]
    lib.tlm_kg_message.restype = ctypes.c_char_p
    passed = 0
    failed = 0

    def stage(buffer, value, words):
        for i in range(words):
            lib.tlm_kg_stage(buffer, i, (value >> (64 * i)) & (2**64 - 1))

    def expect(result, wanted, what):
        nonlocal passed, failed
        if (result == 0) == wanted:
            passed += 1
        else:
            failed += 1
            print(f"tlm keygen: {what}: returned {result}, {lib.tlm_kg_message().decode()}")

    # RSA from the 512-bit fixture keys, and one drawn here for e = 3
    pairs = []
    for line in open(args.fixtures):
        fields = line.split()
        if fields[0] == "1" and fields[1] == "512":
            pairs.append((int(fields[2], 16), int(fields[3], 16), 65537))
    pairs.append((_prime(rng, 256, 3), _prime(rng, 256, 3), 3))
    for p, q, e in pairs:
        d = pow(e, -1, (p - 1) * (q - 1))
        public = rsa.RSAPublicNumbers(e, p * q)
        numbers = rsa.RSAPrivateNumbers(p, q, d, d % (p - 1), d % (q - 1), rsa.rsa_crt_iqmp(p, q),
                                        public)
        key = numbers.private_key()
        modulus = key.public_key().public_numbers().n
        message = rng.randrange(2, modulus)
        signature = pow(message, key.private_numbers().d, modulus)
        for tamper, wanted in ((0, True), (1, False)):
            lib.tlm_kg_clear()
            stage(0, modulus, 8)
            stage(1, message, 8)
            stage(2, signature ^ tamper, 8)
            expect(lib.tlm_kg_rsa_check(512, e), wanted, f"RSA e = {e} tamper {tamper}")
        lib.tlm_kg_clear()
        stage(0, modulus, 8)
        expect(lib.tlm_kg_rsa_check(511, e), False, "RSA with a wrong size")

    # ECDSA on the P curves
    for curve, group in CURVES.items():
        words = (group.key_size + 63) // 64
        key = ec.derive_private_key(rng.getrandbits(group.key_size - 1) + 1, group)
        point = key.public_key().public_numbers()
        algorithm = {1: hashes.SHA256(), 2: hashes.SHA384(), 3: hashes.SHA512()}[curve]
        digest = rng.randbytes(algorithm.digest_size)
        hash_value = int.from_bytes(digest, "big")
        r, s = utils.decode_dss_signature(key.sign(digest, ec.ECDSA(utils.Prehashed(algorithm))))
        for tamper, wanted in ((0, True), (1, False)):
            lib.tlm_kg_clear()
            stage(0, point.x, words)
            stage(1, point.y, words)
            expect(lib.tlm_kg_point_check(curve), True, f"curve {curve} point")
            stage(2, hash_value, words)
            stage(3, r, words)
            stage(4, s ^ tamper, words)
            expect(lib.tlm_kg_ecdsa_check(curve), wanted, f"curve {curve} tamper {tamper}")
        lib.tlm_kg_clear()
        stage(0, point.x, words)
        stage(1, point.y ^ 2, words)
        expect(lib.tlm_kg_point_check(curve), False, f"curve {curve} point off the curve")

    # X25519
    own = x25519.X25519PrivateKey.from_private_bytes(rng.randbytes(32))
    peer = x25519.X25519PrivateKey.from_private_bytes(rng.randbytes(32))
    raw = serialization.Encoding.Raw
    own_u = int.from_bytes(own.public_key().public_bytes(raw, serialization.PublicFormat.Raw),
                           "little")
    peer_scalar = int.from_bytes(peer.private_bytes(raw, serialization.PrivateFormat.Raw,
                                                    serialization.NoEncryption()), "little")
    shared = int.from_bytes(peer.exchange(own.public_key()), "little")
    for tamper, wanted in ((0, True), (1, False)):
        lib.tlm_kg_clear()
        stage(0, own_u, 4)
        stage(1, peer_scalar, 4)
        stage(2, shared ^ tamper, 4)
        expect(lib.tlm_kg_x25519_check(), wanted, f"X25519 tamper {tamper}")

    # prediction from a chosen stream: a candidate that 3 divides, then the two fixture primes in
    # either order, most significant word first. The larger must come back as p.
    lib.tlm_kg_rsa_predict.argtypes = [ctypes.c_int, ctypes.c_uint64]
    lib.tlm_kg_rsa_key_check.argtypes = [ctypes.c_int, ctypes.c_uint64]
    lib.tlm_kg_stream_push.argtypes = [ctypes.c_uint64]
    lib.tlm_kg_round_cost.restype = ctypes.c_uint64
    lib.tlm_kg_prime_word.restype = ctypes.c_uint64

    def push(value, words):
        for i in reversed(range(words)):
            lib.tlm_kg_stream_push((value >> (64 * i)) & (2**64 - 1))

    def predict(bits, e, values):
        lib.tlm_kg_stream_clear()
        for value in values:
            push(value, (bits + 127) // 128)
        result = lib.tlm_kg_rsa_predict(bits, e)
        return result, [lib.tlm_kg_candidate_kind(i) for i in range(lib.tlm_kg_candidates())]

    def predicted(which, bits):
        return sum(lib.tlm_kg_prime_word(which, i) << (64 * i) for i in range((bits + 63) // 64))

    def divisible_candidate(bits):
        value = 1
        while value % 3:
            value = rng.getrandbits(bits) | (3 << (bits - 2)) | 1
        return value

    streamed = 0
    for p, q, e in pairs:
        if not _clear(p, q, 256) or (p - 1) % e == 0 or (q - 1) % e == 0:
            continue
        streamed += 1
        for first, second in ((p, q), (q, p)):
            result, kinds = predict(512, e, (divisible_candidate(256), first, second))
            expect(result, True, f"prediction e = {e}")
            expect(0 if kinds == [0, 4, 4] else 1, True, f"candidate kinds {kinds}")
            expect(0 if predicted(0, 256) == max(p, q) and predicted(1, 256) == min(p, q) else 1,
                   True, f"e = {e}: p is not the larger prime")
            expect(0 if lib.tlm_kg_exchanged() == (second > first) else 1, True,
                   f"e = {e}: exchange flag {lib.tlm_kg_exchanged()}")
        d = pow(e, -1, (p - 1) * (q - 1) // math.gcd(p - 1, q - 1))
        message = rng.randrange(2, p * q)
        for tamper, wanted in ((0, True), (2, False)):
            lib.tlm_kg_clear()
            stage(0, p * q + tamper, 8)
            stage(1, message, 8)
            stage(2, pow(message, d, p * q), 8)
            expect(lib.tlm_kg_rsa_key_check(512, e), wanted, f"predicted key tamper {tamper}")

    expect(0 if streamed == len(pairs) else 1, True,
           f"{len(pairs) - streamed} fixture pairs too close or with gcd(e, p - 1) > 1")

    # distance check at its limit on both sides of p: a top-word difference of exactly the limit
    # is drawn again, one more is accepted. 576 bits give a 32-bit top word, 512 bits a 64-bit one.
    for bits in (512, 576):
        half = bits // 2
        top_bits, limit = (128, 1 << 28) if half % 64 == 0 else (96, 1)
        shift = half - top_bits
        e = 65537
        p = _prime(rng, half, e)
        for sign in (1, -1):
            edge = _beside(rng, p, sign * limit, shift, e, prime=False)
            accepted = _beside(rng, p, sign * (limit + 1), shift, e, prime=True)
            result, kinds = predict(bits, e, (p, edge, accepted))
            side = "above" if sign > 0 else "below"
            expect(result, True, f"{bits} bits, q {side} p at the limit")
            expect(0 if kinds == [4, 5, 4] else 1, True,
                   f"{bits} bits, q {side} p: candidate kinds {kinds}")
            expect(0 if predicted(0, half) == max(p, accepted) else 1, True,
                   f"{bits} bits, q {side} p: p is not the larger prime")
            expect(0 if lib.tlm_kg_exchanged() == (sign > 0) else 1, True,
                   f"{bits} bits, q {side} p: exchange flag {lib.tlm_kg_exchanged()}")

    # ECC prediction after a zero draw, and ECDH against a host key
    for curve, group in CURVES.items():
        words = (group.key_size + 63) // 64
        d = rng.randrange(1, 1 << (group.key_size - 1))
        point = ec.derive_private_key(d, group).public_key().public_numbers()
        lib.tlm_kg_stream_clear()
        push(0, words)
        push(d, words)
        expect(lib.tlm_kg_ecc_predict(curve), True, f"curve {curve} prediction")
        host = ec.derive_private_key(rng.randrange(1, 1 << (group.key_size - 1)), group)
        shared = int.from_bytes(host.exchange(ec.ECDH(), ec.derive_private_key(d, group)
                                              .public_key()), "big")
        for tamper, wanted in ((0, True), (1, False)):
            lib.tlm_kg_clear()
            stage(0, point.x, words)
            stage(1, point.y ^ tamper, words)
            expect(lib.tlm_kg_ecc_key_check(curve), wanted, f"curve {curve} Q tamper {tamper}")
            stage(1, point.y, words)
            stage(2, host.private_numbers().private_value, words)
            stage(3, shared ^ tamper, words)
            expect(lib.tlm_kg_ecdh_check(curve), wanted, f"curve {curve} ECDH tamper {tamper}")

    # X25519: the single draw, most significant word first, is the scalar before clamping
    scalar = rng.getrandbits(256)
    own = x25519.X25519PrivateKey.from_private_bytes(scalar.to_bytes(32, "little"))
    public_u = int.from_bytes(
        own.public_key().public_bytes(raw, serialization.PublicFormat.Raw), "little")
    lib.tlm_kg_stream_clear()
    push(scalar, 4)
    expect(lib.tlm_kg_ecc_predict(4), True, "X25519 prediction")
    for tamper, wanted in ((0, True), (1, False)):
        lib.tlm_kg_clear()
        stage(0, public_u ^ tamper, 4)
        expect(lib.tlm_kg_x25519_key_check(), wanted, f"X25519 u tamper {tamper}")

    # the key-generation round against the cost table (default build)
    lib.tlm_init(8, 4, 8, 4096)
    lib.tlm_set_import_computes_n(1)
    for bits, cost in ((512, 20492), (1024, 61046), (2048, 234278), (4096, 1477566)):
        seen = lib.tlm_kg_round_cost(bits)
        expect(0 if seen == cost else 1, True, f"round cost {bits}: {seen}, table {cost}")

    print(f"tlm keygen: {passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


def _prime(rng, bits, e):
    while True:
        candidate = rng.getrandbits(bits) | (3 << (bits - 2)) | 1
        if _usable(candidate, e):
            return candidate


def _usable(candidate, e):
    return candidate % e != 1 and all(candidate % f for f in range(3, 252, 2)) and all(
        _round(candidate, a) for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41))


# A candidate whose top bits lie gap above those of p, with random low bits. A prime one also
# passes every rule of the draw, any other candidate only the trial division.
def _beside(rng, p, gap, shift, e, prime):
    top = (p >> shift) + gap
    while True:
        candidate = top << shift | rng.getrandbits(shift) | 1
        if prime and _usable(candidate, e):
            return candidate
        if not prime and all(candidate % f for f in range(3, 252, 2)):
            return candidate


def _clear(p, q, half):
    return abs((p >> (half - 128)) - (q >> (half - 128))) > 1 << 28


def _round(w, a):
    m, s = w - 1, 0
    while m % 2 == 0:
        m, s = m // 2, s + 1
    z = pow(a, m, w)
    if z in (1, w - 1):
        return True
    for _ in range(s - 1):
        z = z * z % w
        if z == w - 1:
            return True
    return False


if __name__ == "__main__":
    sys.exit(main())
