#!/usr/bin/env python3

import argparse
import random
import sys

from cryptography.hazmat.primitives.asymmetric import ec, rsa, x25519
from cryptography.hazmat.primitives import serialization

SMALL_PRIMES = [value for value in range(3, 256, 2)
                if all(value % factor for factor in range(3, int(value ** 0.5) + 1, 2))]
CURVES = {1: ec.SECP256R1(), 2: ec.SECP384R1(), 3: ec.SECP521R1()}
CURVE_WORDS = {1: 4, 2: 6, 3: 9, 4: 4}


def probable_prime(value, rounds=40, rng=random.Random(7)):
    if value < 2:
        return False
    for small in [2] + SMALL_PRIMES:
        if value % small == 0:
            return value == small
    odd, shift = value - 1, 0
    while odd % 2 == 0:
        odd //= 2
        shift += 1
    for _ in range(rounds):
        witness = rng.randrange(2, value - 1)
        x = pow(witness, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(shift - 1):
            x = pow(x, 2, value)
            if x == value - 1:
                break
        else:
            return False
    return True


def gcd(a, b):
    while b:
        a, b = b, a % b
    return a


def shaped(rng, bits):
    """A random odd value of exactly bits bits with its top two bits set."""
    return rng.getrandbits(bits) | (3 << (bits - 2)) | 1


def shaped_ok(value, bits):
    return value >> (bits - 2) == 3 and value & 1 and value < (1 << bits)


def prime_where(rng, bits, accept):
    while True:
        value = shaped(rng, bits)
        if probable_prime(value) and accept(value):
            return value


def prime_one_mod(rng, bits, modulus):
    """A prime of the candidate shape with prime = 1 mod modulus, so gcd(prime - 1, e) > 1."""
    low = ((3 << (bits - 2)) - 1 + modulus - 1) // modulus
    high = ((1 << bits) - 2) // modulus
    while True:
        multiple = rng.randrange(low, high) & ~1
        value = 1 + multiple * modulus
        if shaped_ok(value, bits) and probable_prime(value):
            return value


def words_of(value, count):
    return [(value >> (64 * index)) & (2 ** 64 - 1) for index in range(count)]


def drawn(value, bits):
    """Words of a candidate in draw order, most significant first."""
    return list(reversed(words_of(value, (bits + 63) // 64)))


def rsa_stream(rng, bits, exponent, q_above):
    """Candidates for one RSA generation and the p and q fields it must end with."""
    half = bits // 2
    stream = []

    # p: trial-division reject, composite, gcd reject, then the prime
    small = shaped(rng, half)
    while small % 3:
        small = shaped(rng, half)
    stream.append(small)

    while True:
        left = prime_where(rng, half // 2, lambda value: True)
        low = ((3 << (half - 2)) + left - 1) // left
        right = rng.randrange(low, (1 << half) // left)
        if probable_prime(right) and min(left, right) > 255:
            composite = left * right
            if shaped_ok(composite, half) and gcd(composite - 1, exponent) == 1:
                break
    stream.append(composite)
    stream.append(prime_one_mod(rng, half, exponent))
    p = prime_where(rng, half, lambda value: gcd(value - 1, exponent) == 1)
    stream.append(p)

    # q: a multiple of the largest small prime, a prime too close below p, then the prime, on the
    # side of p asked for. The record keeps the larger prime in its p field.
    small = shaped(rng, half)
    while small % 251:
        small = shaped(rng, half)
    stream.append(small)
    close = p - 2
    while not (probable_prime(close) and gcd(close - 1, exponent) == 1):
        close -= 2
    stream.append(close)
    q = prime_where(rng, half, lambda value: gcd(value - 1, exponent) == 1
                    and abs(value - p) > 2 ** (half - 100) and (value > p) == q_above)
    stream.append(q)

    words = []
    for value in stream:
        words += drawn(value, half)
    return words, max(p, q), min(p, q)


def low_p_stream(bits, exponent):
    """The smallest prime of the candidate shape with gcd(p - 1, e) = 1, as the first candidate.

    Nearly every q drawn after it lies above it."""
    half = bits // 2
    p = (3 << (half - 2)) | 1
    while not (probable_prime(p) and gcd(p - 1, exponent) == 1):
        p += 2
    return drawn(p, half), p


def write_cases(directory, seed):
    rng = random.Random(seed)
    for name, bits, exponent, q_above in (("rsa_e65537", 512, 65537, True),
                                          ("rsa_e3", 512, 3, False)):
        words, p, q = rsa_stream(rng, bits, exponent, q_above)
        with open(f"{directory}/{name}.hex", "w") as stream:
            stream.writelines(f"{word:016x}\n" for word in words)
        with open(f"{directory}/{name}.expect", "w") as stream:
            stream.write(f"{p:x}\n{q:x}\n")

    words, low = low_p_stream(512, 65537)
    with open(f"{directory}/rsa_low_p.hex", "w") as stream:
        stream.writelines(f"{word:016x}\n" for word in words)
    with open(f"{directory}/rsa_low_p.expect", "w") as stream:
        stream.write(f"{low:x}\n")

    # P-256: a scalar at or above n, a zero scalar, then a good one
    order = 0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551
    good = rng.randrange(1, order)
    words = drawn(order, 256) + [0] * 4 + drawn(good, 256)
    with open(f"{directory}/p256.hex", "w") as stream:
        stream.writelines(f"{word:016x}\n" for word in words)
    with open(f"{directory}/p256.expect", "w") as stream:
        stream.write(f"{good:x}\n")


def rsa_check(fields, errors):
    part, bits, exponent = int(fields[1]), int(fields[2]), int(fields[3], 16)
    p, q, dp, dq, qinv, d, modulus, result = (int(value, 16) for value in fields[4:12])
    half = bits // 2
    name = f"RSA-{bits} of partition {part}"

    def need(condition, message):
        if not condition:
            errors.append(f"{name}: {message}")

    for label, prime in (("p", p), ("q", q)):
        need(prime.bit_length() == half, f"{label} has {prime.bit_length()} bits")
        need(prime >> (half - 2) == 3, f"{label} lacks its top two bits")
        need(probable_prime(prime), f"{label} is composite")
        need(gcd(exponent, prime - 1) == 1, f"gcd(e, {label} - 1) is not 1")
    need(p - q > 2 ** (half - 100), "p - q is not above 2^(n/2 - 100)")
    need(modulus == p * q, "N is not p q")
    need(modulus.bit_length() == bits, "N is not exactly n bits")
    need(result == modulus, "the completion's result is not N")
    need(exponent * dp % (p - 1) == 1, "e dp is not 1 mod p - 1")
    need(exponent * dq % (q - 1) == 1, "e dq is not 1 mod q - 1")
    need(qinv * q % p == 1, "qinv q is not 1 mod p")
    need(d == 0, "the d field is not zero")
    lcm = (p - 1) * (q - 1) // gcd(p - 1, q - 1)
    public = rsa.RSAPublicNumbers(exponent, modulus)
    try:
        private = pow(exponent, -1, lcm)
        rsa.RSAPrivateNumbers(p, q, private, dp, dq, qinv, public).private_key()
    except ValueError as error:
        errors.append(f"{name}: cryptography refuses the key: {error}")


def ecc_check(fields, errors):
    part, curve = int(fields[1]), int(fields[2])
    scalar, x, y, result_x, result_y = (int(value, 16) for value in fields[3:8])
    name = f"curve {curve} key of partition {part}"
    if curve == 4:
        raw = scalar.to_bytes(32, "little")
        if scalar & 7 or scalar >> 255 or not scalar >> 254 & 1:
            errors.append(f"{name}: scalar is not clamped")
        public = x25519.X25519PrivateKey.from_private_bytes(raw).public_key().public_bytes(
            serialization.Encoding.Raw, serialization.PublicFormat.Raw)
        expect = int.from_bytes(public, "little")
        if x != expect or result_x != expect:
            errors.append(f"{name}: u is {x:x} (result {result_x:x}), expected {expect:x}")
        return name
    try:
        numbers = ec.derive_private_key(scalar, CURVES[curve]).public_key().public_numbers()
    except ValueError as error:
        errors.append(f"{name}: scalar out of range: {error}")
        return name
    if (x, y) != (numbers.x, numbers.y) or (result_x, result_y) != (numbers.x, numbers.y):
        errors.append(f"{name}: public key differs from d G")
    return name


def check(keys, expect_dir):
    errors = []
    checked = 0
    with open(keys) as stream:
        lines = [line.split() for line in stream if line.strip()]
    for fields in lines:
        if fields[0] == "rsa":
            rsa_check(fields, errors)
        elif fields[0] == "ecc":
            ecc_check(fields, errors)
        elif fields[0] == "expect":
            # expect NAME FIELD VALUE: a value the directed stream must have led to
            with open(f"{expect_dir}/{fields[1]}.expect") as stream:
                values = [int(value, 16) for value in stream.read().split()]
            index, value = int(fields[2]), int(fields[3], 16)
            if values[index] != value:
                errors.append(f"{fields[1]}: kept {value:x} where the stream leads to "
                              f"{values[index]:x}")
            continue
        else:
            errors.append(f"unparsed line: {' '.join(fields)}")
            continue
        checked += 1
    for error in errors:
        print(f"keygen check: ERROR {error}")
    if checked == 0:
        errors.append("no key to check")
        print("keygen check: ERROR no key to check")
    print(f"keygen check: {checked} keys checked, {len(errors)} errors")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    cases = sub.add_parser("cases")
    cases.add_argument("directory")
    cases.add_argument("--seed", type=int, default=1)
    checker = sub.add_parser("check")
    checker.add_argument("keys")
    checker.add_argument("--expect-dir", required=True)
    arguments = parser.parse_args()
    if arguments.command == "cases":
        write_cases(arguments.directory, arguments.seed)
        return 0
    return check(arguments.keys, arguments.expect_dir)


if __name__ == "__main__":
    sys.exit(main())
