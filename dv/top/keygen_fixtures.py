#!/usr/bin/env python3

import argparse
import math
import random

from cryptography.hazmat.primitives.asymmetric import ec

SMALL_PRIMES = [p for p in range(3, 252, 2) if all(p % f for f in range(3, p, 2))]
assert len(SMALL_PRIMES) == 53

CURVES = {
    1: (ec.SECP256R1(), 256, 4,
        0xffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc632551),
    2: (ec.SECP384R1(), 384, 6,
        0xffffffffffffffffffffffffffffffffffffffffffffffffc7634d81f4372ddf581a0db248b0a77aecec196accc52973),
    3: (ec.SECP521R1(), 521, 9,
        0x1fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffa51868783bf2f966b7fcc0148f709a5d03bb5c9b8899c47aebb6fb71e91386409),
}


# PRIMALITY
def probable_prime(value, draw):
    if value < 2 or any(value % p == 0 for p in SMALL_PRIMES) or value % 2 == 0:
        return value in SMALL_PRIMES or value == 2
    d = value - 1
    s = 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for _ in range(40):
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


def two_adic(value):
    return (value & -value).bit_length() - 1


# CANDIDATES
# A candidate has exactly half the modulus bits, with its top two bits and bit 0 set, so the
# words drawn for it are its own value.
class Stream:
    def __init__(self, bits, e, draw):
        self.half = bits // 2
        self.e = e
        self.draw = draw
        self.entries = []
        self.p = None  # once found, later candidates keep clear of it on either side

    def fresh(self, low_bits=1):
        while True:
            value = self.draw.getrandbits(self.half) | (3 << (self.half - 2))
            value = value >> low_bits << low_bits | 1
            if self.p is None or clear(value, self.p, self.half):
                return value

    def divisible(self, value):
        return any(value % p == 0 for p in SMALL_PRIMES)

    def coprime(self, value):
        return math.gcd((value - 1) % self.e, self.e) == 1

    def passes_draw(self, value):
        return not self.divisible(value) and self.coprime(value)

    def add(self, kind, value):
        self.entries.append((kind, value))
        return value

    def trial_division(self):
        while True:
            value = self.fresh()
            if self.divisible(value):
                return self.add("division", value)

    def gcd(self):
        while True:
            value = self.fresh()
            value -= (value - 1) % (2 * self.e)
            if not self.divisible(value) and (self.p is None or clear(value, self.p, self.half)):
                return self.add("gcd", value)

    def composite(self, s):
        while True:
            value = self.fresh(s + 1) | (1 << s)
            if self.passes_draw(value) and not probable_prime(value, self.draw):
                return self.add("composite", value)

    def deep(self):
        while True:
            value = self.fresh(65)
            if self.passes_draw(value):
                return self.add("deep", value)

    def prime(self, s, side=None):
        low = 3 << (self.half - 2)
        high = 1 << self.half
        if side == "below":
            high = self.p
        elif side == "above":
            low = self.p
        while True:
            value = self.draw.randrange(low, high)
            value = value >> (s + 1) << (s + 1) | (1 << s) | 1
            if self.p is not None and not clear(value, self.p, self.half):
                continue
            if self.passes_draw(value) and probable_prime(value, self.draw):
                return self.add("prime", value)

    def near(self, p, step):
        value = p + step
        while not (self.passes_draw(value) and probable_prime(value, self.draw)):
            value += step
        return self.add("near", value)


# With a 64-bit top word the top 128 bits must differ by more than 2^28, with a 32-bit top word
# the top 96 bits by more than 1.
def clear(q, p, half):
    top_bits, limit = (128, 1 << 28) if half % 64 == 0 else (96, 1)
    return abs((p >> (half - top_bits)) - (q >> (half - top_bits))) > limit


def rsa_stream(name, bits, e, draw, p_plan, q_plan):
    stream = Stream(bits, e, draw)
    for step in p_plan:
        step(stream)
    stream.p = stream.entries[-1][1]
    for step in q_plan:
        step(stream)
    q = stream.entries[-1][1]
    assert stream.entries[-1][0] == "prime" and clear(q, stream.p, bits // 2)
    lines = [f"stream {name} {bits} {e} {len(stream.entries)}"]
    lines += [f"cand {kind} {two_adic(value - 1)} {value:x}" for kind, value in stream.entries]
    return lines


def x25519_stream(name, draw):
    return [f"stream {name} 255 4 1", f"cand valid 0 {draw.getrandbits(256):x}"]


def ecc_stream(name, curve_id, draw):
    curve, bits, words, n = CURVES[curve_id]
    width = 64 * words
    entries = [("zero", 0)]
    high = draw.randrange(n, 1 << bits)
    entries.append(("high", high))
    d = draw.randrange(1, n)
    # bits above the cut of P-521's top word must be dropped by the draw
    padding = draw.getrandbits(width - bits) << bits if width > bits else 0
    entries.append(("valid", d | padding))
    host = draw.randrange(1, n)
    numbers = ec.derive_private_key(host, curve).public_key().public_numbers()
    lines = [f"stream {name} {bits} {curve_id} {len(entries)}"]
    lines += [f"cand {kind} 0 {value:x}" for kind, value in entries]
    lines.append(f"host {curve_id} {host:x} {numbers.x:x} {numbers.y:x}")
    return lines


# PLANS
# The small streams give Miller-Rabin rounds on candidates with s = 1, 2, 3, 4, 5 and s above
# 64. Each q plan holds a prime just beside p, which the distance check rejects, and ends with a
# prime on the given side of p. A q above p must come back exchanged into the p field.
def small_plans(side):
    step = 2 if side == "above" else -2
    p_plan = [lambda st: st.trial_division(), lambda st: st.gcd(),
              lambda st: st.composite(1), lambda st: st.deep(),
              lambda st: st.composite(3), lambda st: st.prime(2)]
    q_plan = [lambda st: st.trial_division(), lambda st: st.near(st.p, step),
              lambda st: st.gcd(), lambda st: st.composite(4),
              lambda st: st.prime(5, side)]
    return p_plan, q_plan


def long_plans(side):
    p_plan = [lambda st: st.trial_division(), lambda st: st.gcd(),
              lambda st: st.composite(2), lambda st: st.prime(1)]
    q_plan = [lambda st: st.gcd(), lambda st: st.trial_division(),
              lambda st: st.composite(1), lambda st: st.prime(3, side)]
    return p_plan, q_plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", action="store_true")
    args = parser.parse_args()
    draw = random.Random(f"keygen streams {args.seed}")
    lines = []
    lines += rsa_stream("rsa512_e65537", 512, 65537, draw, *small_plans("above"))
    lines += rsa_stream("rsa512_e3", 512, 3, draw, *small_plans("below"))
    lines += ecc_stream("p256", 1, draw)
    lines += x25519_stream("x25519", draw)
    if args.long:
        lines += rsa_stream("rsa2048", 2048, 65537, draw, *long_plans("above"))
        lines += rsa_stream("rsa4096", 4096, 65537, draw, *long_plans("below"))
        lines += ecc_stream("p384", 2, draw)
        lines += ecc_stream("p521", 3, draw)
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
