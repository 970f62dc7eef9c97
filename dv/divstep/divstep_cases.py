#!/usr/bin/env python3
"""Cases of the divstep engine's unit test, with expected results from Python's own integers."""

import argparse
import math
import random

INVERSE, GCD, EXACT = 0, 1, 2
ST_OK, ST_NO_INVERSE, ST_BAD_SIZE, ST_EVEN, ST_NOT_EXACT, ST_C_RANGE = 0, 1, 2, 3, 4, 5
SMALL_PRIMES = [p for p in range(3, 2000) if all(p % f for f in range(2, int(p**0.5) + 1))]


# CYCLE COUNTS
# The closed forms of the design note, written out here from the note and not from the RTL.
def iterations(bits):
    return (49 * bits + 80) // 17 if bits < 46 else (49 * bits + 57) // 17


# delta after the whole schedule of divsteps, from the definition of the paper's divstep
def final_delta(f, g, bits):
    delta = 1
    for _ in range(-(-iterations(bits) // 30) * 30):
        if delta > 0 and g & 1:
            delta, f, g = 1 - delta, g, (g - f) >> 1
        else:
            delta, g = 1 + delta, (g + (g & 1) * f) >> 1
    return delta


def expected_cycles(op, bits, max_bits):
    limit = max_bits if op == EXACT else max_bits // 2
    if bits < 1 or bits > limit:
        return 4
    if op == EXACT:
        operand_words = (bits + 63) // 64
        return 29 + (2 * operand_words + 8) + 8 * (2 * operand_words + 1) + 2
    run_words = (bits + 1) // 64 + 1
    passes = 2 * run_words + 8
    batches = -(-iterations(bits) // 30)
    return 29 + batches * (41 + 2 * passes) + 2 * passes


# NUMBER HELPERS
def is_probable_prime(value, draw, rounds=24):
    if value < 3 or value % 2 == 0:
        return value == 2
    for prime in SMALL_PRIMES:
        if value % prime == 0:
            return value == prime
    d, s = value - 1, 0
    while d % 2 == 0:
        d, s = d // 2, s + 1
    for _ in range(rounds):
        x = pow(draw.randrange(2, value - 1), d, value)
        if x in (1, value - 1):
            continue
        for _ in range(s - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def random_prime(bits, draw):
    while True:
        value = draw.getrandbits(bits) | (1 << (bits - 1)) | 1
        if is_probable_prime(value, draw):
            return value


def odd_of(bits, draw):
    return draw.getrandbits(bits) | (1 << (bits - 1)) | 1 if bits > 1 else 1


def words64(value, count):
    return [(value >> (64 * index)) & ((1 << 64) - 1) for index in range(count)]


# CASES
class Writer:
    def __init__(self, max_bits):
        self.max_bits = max_bits
        self.lines = []
        self.count = 0

    def add(self, name, op, bits, f=0, g=0, c=0, e=0):
        operand_words = max(1, (bits + 63) // 64)
        limit_ok = 1 <= bits <= (self.max_bits if op == EXACT else self.max_bits // 2)
        result_words = operand_words
        status, result = ST_OK, 0
        if not limit_ok:
            status, operand_words, result_words = ST_BAD_SIZE, min(operand_words, 1), 0
        elif op == INVERSE:
            if f % 2 == 0:
                status = ST_EVEN
            elif math.gcd(f, g) != 1:
                status = ST_NO_INVERSE
            else:
                result = pow(g, -1, f) if f > 1 else 0
        elif op == GCD:
            if f % 2 == 0:
                status = ST_EVEN
            else:
                result = math.gcd(f, g)
        else:
            if e % 2 == 0 or e < 3:
                status = ST_EVEN
            elif c >= e:
                status = ST_C_RANGE
            elif (1 + f * c) % e:
                status = ST_NOT_EXACT
            else:
                result = (1 + f * c) // e
        check_words = result_words if status == ST_OK else 0
        delta = final_delta(f, g, bits) if limit_ok and op != EXACT else 0
        fields = [name, op, bits, int(status == ST_OK), status, delta,
                  expected_cycles(op, bits, self.max_bits), operand_words,
                  operand_words if op != EXACT else 0, check_words, c, e]
        self.lines.append(" ".join(str(field) for field in fields))
        words = words64(f, operand_words)
        if op != EXACT:
            words += words64(g, operand_words)
        words += words64(result, check_words)
        for start in range(0, len(words), 8):
            self.lines.append(" ".join(f"{word:016x}" for word in words[start:start + 8]))
        self.count += 1


def inverse_cases(out, bits, draw, random_count=3):
    f = odd_of(bits, draw)
    for _ in range(random_count):
        out.add(f"inv{bits}", INVERSE, bits, f, draw.randrange(f))
    out.add(f"inv{bits}", INVERSE, bits, f, 0)
    out.add(f"inv{bits}", INVERSE, bits, f, 1)
    out.add(f"inv{bits}", INVERSE, bits, f, f - 1)
    # f = 3 r with g a multiple of 3 has no inverse
    if bits > 3:
        shared = (odd_of(bits - 2, draw) | 1) * 3
        out.add(f"inv{bits}", INVERSE, bits, shared, 3 * draw.randrange(1, shared // 3))
    out.add(f"gcd{bits}", GCD, bits, f, draw.randrange(1 << bits))
    if bits > 8:
        common = random_prime(min(bits // 2, 64), draw)
        f2 = common * odd_of(bits - common.bit_length(), draw)
        if f2.bit_length() <= bits:
            out.add(f"gcd{bits}", GCD, bits, f2, common * draw.randrange(1 << (bits - common.bit_length())))
    out.add(f"gcd{bits}", GCD, bits, f, 0)


# Every case draws its own full-length odd modulus and an operand prime to it, so every result
# is an inverse that pow() gives.
def equal_fresh_cases(out, bits, count, draw):
    for _ in range(count):
        f = odd_of(bits, draw)
        g = draw.randrange(1, f)
        while math.gcd(f, g) != 1:
            g = draw.randrange(1, f)
        out.add(f"equal{bits}", INVERSE, bits, f, g)


# dp = (1 + (p - 1)(e - x)) / e with x = ((p - 1) mod e)^-1 mod e, as the key generator forms it
def key_cases(out, prime_bits, e, draw, count=1):
    for _ in range(count):
        while True:
            p = random_prime(prime_bits, draw)
            y = (p - 1) % e
            if math.gcd(y, e) == 1:
                break
        out.add(f"keyinv{e}", INVERSE, 32, e, y)
        x = pow(y, -1, e)
        out.add(f"dp{prime_bits}", EXACT, prime_bits, p - 1, 0, e - x, e)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-bits", type=int, default=4096)
    parser.add_argument("--sizes", default="32,64,100,256,521,1024,2048")
    parser.add_argument("--equal", type=int, default=50, help="random inversions per size for equal cycles")
    parser.add_argument("--equal-sizes", default="32,256", help="sizes of the equal-cycle inversions")
    parser.add_argument("--equal-only", action="store_true",
                        help="only the equal-cycle inversions, each with a modulus of its own")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    draw = random.Random(args.seed)
    out = Writer(args.max_bits)
    half = args.max_bits // 2
    sizes = [int(size) for size in args.sizes.split(",") if int(size) <= half]
    equal_sizes = [int(size) for size in args.equal_sizes.split(",")]
    if any(size < 1 or size > half for size in equal_sizes):
        parser.error(f"equal-cycle sizes must lie in 1 to {half}")

    if args.equal_only:
        for bits in equal_sizes:
            equal_fresh_cases(out, bits, args.equal, draw)
        write_cases(out, args.out)
        return

    # edge cases of the small inversion
    out.add("inv32", INVERSE, 32, 3, 1)
    out.add("inv32", INVERSE, 32, 3, 2)
    out.add("inv32", INVERSE, 32, 3, 0)
    out.add("inv32", INVERSE, 32, 1, 0)
    out.add("inv32", INVERSE, 32, 65537, 65536)
    out.add("inv32", INVERSE, 32, (1 << 32) - 1, 3)
    out.add("inv2", INVERSE, 2, 3, 2)
    out.add("gcd32", GCD, 32, 3 * 5 * 7 * 11 * 13 * 17 * 19 * 23, 17 * 19 * 1000)
    out.add("inv32", INVERSE, 32, 10, 3)
    out.add("gcd32", GCD, 32, 10, 4)
    for bits in sizes:
        inverse_cases(out, bits, draw)

    # small key: p = 11, e = 3 gives x = 1 and dp = 7
    out.add("keyinv3", INVERSE, 32, 3, 10 % 3)
    out.add("dp4", EXACT, 4, 10, 0, 2, 3)
    for prime_bits in (64, 256, half):
        key_cases(out, prime_bits, 3, draw)
        key_cases(out, prime_bits, 65537, draw)

    # exact divisions of random a, up to the largest operand
    for bits in (32, 33, 1000, args.max_bits):
        for _ in range(2):
            e = draw.randrange(3, 1 << 32) | 1
            a = draw.getrandbits(bits) | (1 << (bits - 1))
            while math.gcd(a, e) != 1:
                a += 2
            c = (-pow(a, -1, e)) % e
            out.add(f"exact{bits}", EXACT, bits, a, 0, c, e)
    # c at or above e would give a quotient longer than a, and is refused
    a = draw.getrandbits(args.max_bits) | (1 << (args.max_bits - 1))
    a -= 1 if a % 3 == 0 else 0
    c = ((1 << 32) - 1) - ((1 << 32) - 1 + pow(a, -1, 3)) % 3
    out.add(f"exact{args.max_bits}", EXACT, args.max_bits, a, 0, c, 3)
    e = draw.randrange(3, 1 << 32) | 1
    a = draw.getrandbits(2 * 64)
    out.add("exact128", EXACT, 128, a, 0, (1 << 32) - 1, (1 << 32) - 1)
    out.add("exact128", EXACT, 128, a | 1, 0, 0, e)
    out.add("exact128", EXACT, 128, a, 0, 5, 4)
    out.add("exact128", EXACT, 128, a, 0, 5, 1)

    # a gcd of 2^32 + 1 has the low word of 1, and its negative that of -1
    for _ in range(4):
        shared = (1 << 32) + 1
        f = shared * odd_of(200, draw)
        out.add("inv256", INVERSE, 256, f, shared * draw.randrange(1, f // shared))
        out.add("gcd256", GCD, 256, f, shared * draw.randrange(1, f // shared))

    # sizes past the limits
    out.add("badsize", INVERSE, half + 1, 3, 1)
    out.add("badsize", GCD, 0, 3, 1)
    out.add("badsize", EXACT, args.max_bits + 1, 3, 0, 1, 3)

    # equal cycles over random inputs of one size
    for bits in equal_sizes:
        f = odd_of(bits, draw)
        for _ in range(args.equal):
            out.add(f"equal{bits}", INVERSE, bits, f, draw.randrange(1, f))

    write_cases(out, args.out)


def write_cases(out, path):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{out.count}\n")
        handle.write("\n".join(out.lines) + "\n")


if __name__ == "__main__":
    main()
