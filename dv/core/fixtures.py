#!/usr/bin/env python3

import argparse
import hashlib
import math
import random
import sys

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import padding, rsa

SMALL_PRIMES = [p for p in range(3, 2000) if all(p % f for f in range(2, int(p**0.5) + 1))]

# Bits of w - 1 that the private schedule takes one squaring at a time. A candidate with more
# trailing zeros than this fails every round.
TAIL_BITS = 64
ENTROPY_WORDS = 16

# Public exponents of the signing keys, in turn by key index. The sizes with two keys get the
# shortest and the longest e, 2^32 - 5 being the largest prime below 2^32.
SIGNING_EXPONENTS = (3, (1 << 32) - 5, 65537)

# DER prefix of a SHA-256 DigestInfo in an EMSA-PKCS1-v1_5 block
SHA256_PREFIX = bytes.fromhex("3031300d060960864801650304020105000420")


# NUMBER HELPERS
def is_probable_prime(value, draw, rounds=16):
    if value < 3 or value % 2 == 0:
        return value == 2
    for prime in SMALL_PRIMES:
        if value % prime == 0:
            return value == prime
    return all(plain_round(value, draw.randrange(2, value - 1), False)[0] for _ in range(rounds))


# A prime of exactly bits bits, congruent to residue modulo 8 when one is given.
def random_prime(bits, draw, residue=None):
    while True:
        value = draw.getrandbits(bits) | (1 << (bits - 1)) | 1
        if residue is not None:
            value = value - value % 8 + residue
        if is_probable_prime(value, draw, rounds=1) and is_probable_prime(value, draw):
            return value


def split_power(w):
    d, s = w - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    return d, s


# Plain round: a^d, then up to s - 1 squarings, stopping at 1 or w - 1 only when public.
def plain_round(w, a, public):
    d, s = split_power(w)
    x = pow(a % w, d, w)
    passed = x == 1 or x == w - 1
    squarings = 0
    for _ in range(s - 1):
        if public and (x == 1 or x == w - 1):
            break
        x = x * x % w
        squarings += 1
        if x == w - 1:
            passed = True
    return passed, squarings


# The round of the core, which fails every candidate with s above TAIL_BITS.
def mr_round(w, a, public):
    return split_power(w)[1] <= TAIL_BITS and plain_round(w, a, public)[0]


# An odd number d 2^s + 1 of exactly bits bits, prime when asked, with top two bits set.
def with_power(bits, s, draw, prime=True):
    while True:
        d = draw.getrandbits(bits - s) | (3 << (bits - s - 2)) | 1
        value = (d << s) + 1
        if value.bit_length() == bits and is_probable_prime(value, draw, rounds=1) == prime:
            if not prime or is_probable_prime(value, draw):
                return value


def non_residue(w, draw):
    while True:
        a = draw.randrange(2, w - 1)
        if pow(a, (w - 1) // 2, w) == w - 1:
            return a


def pkcs1_block(bits, data):
    digest = SHA256_PREFIX + hashlib.sha256(data).digest()
    length = bits // 8
    block = b"\x00\x01" + b"\xff" * (length - len(digest) - 3) + b"\x00" + digest
    return int.from_bytes(block, "big")


# OUTPUT
class Writer:
    def __init__(self):
        self.lines = []

    def add(self, kind, *fields):
        words = [kind]
        for field in fields:
            words.append(field if isinstance(field, str) else "%x" % field)
        self.lines.append(" ".join(words))


# PUBLIC OPERATIONS
def modexp_cases(out, bits, draw, brief):
    def case(base, exponent, modulus, exp_bits=None):
        exp_bits = exp_bits or max(exponent.bit_length(), 2)
        out.add("modexp", "%d" % bits, "%d" % exp_bits, base, exponent, modulus,
                pow(base, exponent, modulus))

    def odd_modulus(length):
        return draw.getrandbits(length) | (1 << (length - 1)) | 1

    modulus = odd_modulus(bits)
    for exp_bits in (17, 64, bits) if brief else (2, 3, 17, 64, 65, 129, 300, bits):
        exponent = draw.getrandbits(exp_bits) | (1 << (exp_bits - 1))
        case(draw.randrange(modulus), exponent, odd_modulus(bits))
    case(draw.randrange(modulus), 65537, modulus)

    # base at or above the modulus
    case(modulus, 65537, modulus)
    case(modulus + 1 + draw.randrange((1 << bits) - modulus - 1), draw.getrandbits(64) | 1, modulus)
    case((1 << bits) - 1, draw.getrandbits(bits // 2) | (1 << (bits // 2 - 1)), modulus)

    # modulus shorter than its declared length, by a few bits and by whole words
    for short in (3, 40, bits // 2):
        short_modulus = odd_modulus(bits - short)
        case(draw.getrandbits(bits), draw.getrandbits(64) | (1 << 63), short_modulus)
    if brief:
        return

    # exponent with zero bits above its length
    case(draw.randrange(modulus), draw.getrandbits(40) | 1, modulus, exp_bits=100)

    # two cores at once, sharing the frame and the staging port
    for exp_bits in (64, 300):
        out.add("together")
        case(draw.randrange(modulus), draw.getrandbits(exp_bits) | 1, modulus)
        case(draw.randrange(modulus), draw.getrandbits(exp_bits + 7) | 1, odd_modulus(bits))


def mr_cases(out, bits, draw, brief):
    prime = random_prime(bits, draw, residue=1)
    d, s = split_power(prime)

    # a non-residue first reaches w - 1 on the last of the s - 1 squarings
    witnesses = [(prime, non_residue(prime, draw))]

    # a random odd number, almost surely composite, so the round fails
    composite = draw.getrandbits(bits) | (1 << (bits - 1)) | 1
    witnesses.append((composite, draw.randrange(2, composite - 1)))
    if not brief:
        witnesses.append((prime, draw.randrange(2, prime - 1)))
        witnesses.append((prime, pow(draw.randrange(2, prime - 1), 1 << s, prime)))
        other = random_prime(bits, draw, residue=3)
        witnesses.append((other, draw.randrange(2, other - 1)))
        product = 0
        while product.bit_length() != bits:
            product = random_prime(bits // 2, draw) * random_prime(bits // 2, draw)
        witnesses.append((product, draw.randrange(2, product - 1)))
        witnesses.append((product + 2, draw.randrange(2, product - 1)))

        # candidates shorter than their declared length
        short = random_prime(bits - 1, draw)
        witnesses.append((short, draw.randrange(2, short - 1)))
        witnesses.append((short + 2, draw.randrange(2, short - 1)))

    # one cost for every s of a private round, the last squarings and the rejected s > 64
    public_count = len(witnesses) if not brief else 2
    powers = (2, TAIL_BITS, TAIL_BITS + 1) if brief else (2, 5, TAIL_BITS - 1, TAIL_BITS,
                                                          TAIL_BITS + 1, 100)
    for power in powers:
        w = with_power(bits, power, draw)
        witnesses.append((w, non_residue(w, draw) if power <= TAIL_BITS else draw.randrange(2, w - 1)))
    if not brief:
        w = with_power(bits, TAIL_BITS, draw, prime=False)
        witnesses.append((w, draw.randrange(2, w - 1)))
        public_count = len(witnesses)

    for w, a in witnesses[:public_count]:
        out.add("mr", "%d" % bits, "1", w, a, int(mr_round(w, a, True)))
    for w, a in witnesses:
        out.add("mr", "%d" % bits, "0", w, a, int(mr_round(w, a, False)))

    # Primes with s = 1 and s = 70 and a witness that passes the plain round. The round of s = 70
    # must still report 0, on public and private jobs alike, because s is above the tail. They
    # take their own draw so that the later cases stay as they were.
    if bits == 512:
        own = random.Random(bits)
        for power in (1, 70):
            w = with_power(bits, power, own)
            a = own.randrange(2, w - 1)
            if not plain_round(w, a, True)[0]:
                sys.exit("fixtures: a prime fails its plain round")
            for public in (1, 0):
                out.add("mr", "%d" % bits, "%d" % public, w, a, int(mr_round(w, a, public)))


# KEYS
# The primes come from the seeded draw, so a failing key can be made again, and the library
# loads them, which checks the key, and signs with them.
def new_key(bits, q_above_p, draw, e=65537):
    while True:
        p = random_prime(bits // 2, draw)
        q = random_prime(bits // 2, draw)
        if (p != q and (p * q).bit_length() == bits and math.gcd(e, p - 1) == 1
                and math.gcd(e, q - 1) == 1):
            break
    if (q > p) != q_above_p:
        p, q = q, p
    d = pow(e, -1, (p - 1) * (q - 1))
    public = rsa.RSAPublicNumbers(e, p * q)
    key = rsa.RSAPrivateNumbers(p, q, d, d % (p - 1), d % (q - 1), pow(q, -1, p), public)
    return key.private_key(), p, q, d, e


def add_key(out, bits, p, q, d, e):
    out.add("key", "%d" % bits, e, p, q, d, d % (p - 1), d % (q - 1), pow(q, -1, p), p * q)


def add_sign(out, message, n, d, draw, status="ok", core_first=0, core_second=1, abort=None):
    if abort is not None:
        out.add("abort", *abort)
    signature = pow(message, d, n) if status == "ok" else 0
    out.add("sign", "%d" % core_first, "%d" % core_second, status, message,
            draw.getrandbits(64), draw.getrandbits(64), signature)


# Entropy words 0 and 1 are the witnesses and blinding factors of p and q, word 2 the value of
# the consistency test.
def add_import(out, part, slot, draw, status="ok", abort=None, witness=None):
    if abort is not None:
        out.add("abort", *abort)
    r_p = witness if witness is not None else draw.getrandbits(64) | 1
    out.add("import", "%d" % part, "%d" % slot, status, r_p, draw.getrandbits(64) | 1,
            draw.getrandbits(64))


def signing_keys(out, bits, count, draw, corners):
    for index in range(count):
        signing_key(out, bits, index, draw, corners)


# One key of a size, its import and its signatures. The index sets the key's e, order of primes,
# partition, slot and cores.
def signing_key(out, bits, index, draw, corners):
    record = 1 + 11 * ((bits + 1023) // 1024) + 2 * ((bits + 511) // 512)
    q_above_p = index % 2 == 1
    e = SIGNING_EXPONENTS[index % len(SIGNING_EXPONENTS)]
    key, p, q, d, e = new_key(bits, q_above_p, draw, e)
    n = p * q
    part = index % 8
    slot = (index * 37) % (512 - record)
    add_key(out, bits, p, q, d, e)
    add_import(out, part, slot, draw)

    # the first key of a size checks the signature of an EMSA-PKCS1-v1_5 block against the
    # library, the others a random message
    if index == 0:
        data = draw.getrandbits(256).to_bytes(32, "big")
        signature = int.from_bytes(key.sign(data, padding.PKCS1v15(), hashes.SHA256()), "big")
        message = pkcs1_block(bits, data)
        if pow(message, d, n) != signature:
            sys.exit("fixtures: library signature differs from pow")
        add_sign(out, message, n, d, draw)
    else:
        add_sign(out, draw.randrange(n), n, d, draw, core_first=index % 2,
                 core_second=1 - index % 2)

    if not corners or index >= 2:
        return

    # message divisible by p, then by q
    add_sign(out, p * draw.randrange(1, q), n, d, draw)
    add_sign(out, q * draw.randrange(1, p), n, d, draw)

    # q above p and s_q at or above p
    if q_above_p:
        dq = d % (q - 1)
        for _ in range(20000):
            message = draw.randrange(n)
            if pow(message, dq, q) >= p:
                add_sign(out, message, n, d, draw)
                break
        else:
            sys.exit("fixtures: no message with s_q >= p")

    # range edges
    add_sign(out, 0, n, d, draw)
    add_sign(out, n - 1, n, d, draw)
    add_sign(out, n, n, d, draw, status="out_of_range")
    add_sign(out, n + 1, n, d, draw, status="out_of_range")

    # a slot of N taken from the partition, so both halves are refused at their first read
    half_slots = (bits + 1023) // 1024
    out.add("deny", "%d" % (1 + 5 * half_slots + (bits + 511) // 512))
    add_sign(out, draw.randrange(n), n, d, draw, status="key_slot")

    # both halves on one core, as in a one-core build
    add_sign(out, draw.randrange(n), n, d, draw, core_first=1, core_second=1)


def add_raw_key(out, bits, e, p, q, dp, dq, qinv):
    out.add("key", "%d" % bits, e, p, q, 0, dp, dq, qinv, p * q)


# A key that fails a blob check ends before any key word is written. One that fails its round or
# the consistency test has its record zeroized.
def invalid_imports(out, bits, draw):
    half = bits // 2
    _, p, q, d, e = new_key(bits, False, draw)
    dp, dq, qinv = d % (p - 1), d % (q - 1), pow(q, -1, p)

    # unbalanced primes: p short by a byte, so N is short as well
    small = random_prime(half - 8, draw)
    add_raw_key(out, bits, 65537, small, q, d % (small - 1), dq, pow(q, -1, small))
    add_import(out, 1, 100, draw, status="key_invalid")

    # even e, e below 3, e of 2^32 and above
    for e_case in (65538, 1, 1 << 32 | 1):
        add_raw_key(out, bits, e_case, p, q, dp, dq, qinv)
        add_import(out, 1, 100, draw, status="key_invalid")

    # a composite p of exactly n/2 bits, with a witness that shows it
    while True:
        composite = draw.getrandbits(half) | (3 << (half - 2)) | 1
        if not is_probable_prime(composite, draw, rounds=1):
            witness = draw.getrandbits(64) | 1
            if not mr_round(composite, witness, False):
                break
    add_raw_key(out, bits, e, composite, q, dp, dq, 1)
    add_import(out, 1, 100, draw, status="key_composite", witness=witness)

    # dp + 2, a wrong qinv
    add_raw_key(out, bits, e, p, q, dp + 2, dq, qinv)
    add_import(out, 1, 100, draw, status="key_discard")
    add_raw_key(out, bits, e, p, q, dp, dq, (qinv + 1) % p)
    add_import(out, 1, 100, draw, status="key_discard")

    # p = q, with N still of n bits
    while True:
        same = random_prime(half, draw)
        if (same * same).bit_length() == bits and (same - 1) % e:
            break
    exponent = pow(e, -1, same - 1)
    add_raw_key(out, bits, e, same, same, exponent, exponent, 1)
    add_import(out, 1, 100, draw, status="key_discard")


def discarded_import(out, bits, draw):
    _, p, q, d, e = new_key(bits, False, draw)
    add_raw_key(out, bits, e, p, q, d % (p - 1) + 2, d % (q - 1), pow(q, -1, p))
    add_import(out, 1, 100, draw, status="key_discard")


# KEY-GENERATION SUB-JOBS
# The witness of a sub-job round is (b >> 1) + 2, with b the first min(h, 32) words of entropy.
def kg_round_cases(out, bits, draw):
    half = bits // 2
    words = min((half + 63) // 64, ENTROPY_WORDS)
    cases = [with_power(half, power, draw) for power in (1, 7, TAIL_BITS, TAIL_BITS + 3)]
    cases.append(with_power(half, 3, draw, prime=False))
    cases.append(with_power(half, 2, draw, prime=False))
    for index, candidate in enumerate(cases):
        entropy = [draw.getrandbits(64) for _ in range(words)]
        b = sum(word << (64 * i) for i, word in enumerate(entropy)) & ((1 << (32 * (bits // 64))) - 1)
        witness = (b >> 1) + 2
        other = draw.getrandbits(half) | (1 << (half - 1)) | 1
        field = index % 2
        out.add("kgmr", "%d" % bits, "%d" % field, candidate, other,
                int(mr_round(candidate, witness, False)), "%d" % words, *entropy)


def kg_prep_cases(out, bits, draw):
    key, p, q, d, e = new_key(bits, True, draw)
    add_key(out, bits, p, q, d, e)
    out.add("kgprep", "3", "300", "ok", draw.getrandbits(64) | 1, draw.getrandbits(64) | 1,
            draw.getrandbits(64))
    dp, dq, qinv = d % (p - 1), d % (q - 1), pow(q, -1, p)
    out.add("key", "%d" % bits, e, p, q, d, dp + 2, dq, qinv, p * q)
    out.add("kgprep", "3", "300", "key_discard", draw.getrandbits(64) | 1,
            draw.getrandbits(64) | 1, draw.getrandbits(64))


def abort_cases(out, bits, draw):
    _, p, q, d, e = new_key(bits, True, draw)
    n = p * q
    modulus = draw.getrandbits(bits) | (1 << (bits - 1)) | 1

    # the job after an abort runs on the same core and must give the right result
    def probe():
        exponent = draw.getrandbits(64) | (1 << 63)
        base = draw.randrange(modulus)
        out.add("modexp", "%d" % bits, "64", base, exponent, modulus, pow(base, exponent, modulus))

    add_key(out, bits, p, q, d, e)
    add_import(out, 2, 200, draw, abort=("import", "3000"))
    probe()
    add_import(out, 2, 200, draw)
    add_sign(out, draw.randrange(n), n, d, draw, abort=("first", "5000"))
    probe()
    add_sign(out, draw.randrange(n), n, d, draw, abort=("second", "9000"))
    probe()
    add_sign(out, draw.randrange(n), n, d, draw)

    # an abort in the last cycles of the scrub leaves the charge whole
    add_sign(out, draw.randrange(n), n, d, draw, abort=("first", "-3"))
    probe()
    add_sign(out, draw.randrange(n), n, d, draw)

    out.add("abort", "modexp", "7000")
    out.add("modexp", "%d" % bits, "%d" % bits, draw.randrange(modulus),
            draw.getrandbits(bits) | (1 << (bits - 1)), modulus, 0)
    probe()

    # an abort 12 cycles into the first write-back of a half's blinding pair, then signatures
    # with the same record
    for half in ("first", "second"):
        add_sign(out, draw.randrange(n), n, d, draw, abort=(half + "_pair", "12"))
        add_sign(out, draw.randrange(n), n, d, draw)


# Directed cases hold Python expressions of constants and powers, so they are evaluated with
# no names in scope.
def directed_cases(out, path):
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind, bits = fields[0], int(fields[1])
            values = [eval(field, {"__builtins__": {}}, {}) for field in fields[2:]]
            if kind == "modexp":
                base, exponent, modulus = values
                out.add("modexp", "%d" % bits, "%d" % max(exponent.bit_length(), 2), base,
                        exponent, modulus, pow(base, exponent, modulus))
            elif kind == "mr":
                public, w, a = values
                out.add("mr", "%d" % bits, "%d" % public, w, a, int(mr_round(w, a, public)))
            else:
                sys.exit("fixtures: unknown directed case " + kind)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", default="512,1024")
    parser.add_argument("--keys", type=int, default=50, help="signing keys at the first size")
    parser.add_argument("--crt-sizes", default="512,1024,576")
    parser.add_argument("--directed", action="append", default=[])
    parser.add_argument("--full", action="store_true", help="fewer cases, for the long sizes")
    parser.add_argument("--key-range", metavar="FIRST:END",
                        help="only keys FIRST to END - 1 of every CRT size, each with one signature")
    args = parser.parse_args()
    draw = random.Random(args.seed)
    out = Writer()

    # Every key of a range has a draw of its own, so a range gives the same keys whichever way
    # the keys of a size are split between runs.
    if args.key_range:
        first, end = (int(field) for field in args.key_range.split(":"))
        for bits in (int(size) for size in args.crt_sizes.split(",") if size):
            for index in range(first, end):
                own = random.Random("keys %d %d %d" % (args.seed, bits, index))
                signing_key(out, bits, index, own, corners=False)
        with open(args.output, "w") as handle:
            handle.write("\n".join(out.lines) + "\nend\n")
        return

    for path in args.directed:
        directed_cases(out, path)
    sizes = [int(size) for size in args.sizes.split(",") if size]
    crt_sizes = [int(size) for size in args.crt_sizes.split(",") if size]
    for bits in sizes:
        modexp_cases(out, bits, draw, args.full)
        mr_cases(out, bits, draw, args.full)
    for position, bits in enumerate(crt_sizes):
        signing_keys(out, bits, args.keys if position == 0 else 2, draw, corners=not args.full)
        if args.full:
            discarded_import(out, bits, draw)
    for bits in sizes if not args.full else []:
        kg_round_cases(out, bits, draw)
        kg_prep_cases(out, bits, draw)
    if crt_sizes and not args.full:
        invalid_imports(out, crt_sizes[0], draw)
        abort_cases(out, crt_sizes[0], draw)

    with open(args.output, "w") as handle:
        handle.write("\n".join(out.lines) + "\nend\n")


if __name__ == "__main__":
    main()
