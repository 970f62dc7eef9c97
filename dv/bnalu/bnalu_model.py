#!/usr/bin/env python3
import argparse
import random

WORD_BITS = 32
MAX_WORDS = 128
MASK = (1 << WORD_BITS) - 1

# must match alu_op_e
OPS = {
    "MODADD": 0,
    "MODSUB": 1,
    "CMP": 2,
    "COPY": 3,
    "SHR": 4,
    "MODDBL": 5,
    "CONST": 6,
    "LMUL": 7,
    "LADD": 8,
    "LSUB": 9,
    "ZERO": 10,
}

HEADER_WORDS = 4
RECORD_WORDS = HEADER_WORDS + 5 * MAX_WORDS


def to_words(value, count):
    return [(value >> (WORD_BITS * i)) & MASK for i in range(count)]


def evaluate(op, m, x, y, p, constant):
    """Return (result, result words, less, equal, borrow)."""
    top = 1 << (WORD_BITS * m)
    less = equal = borrow = 0
    out_words = m
    result = 0
    if op == "MODADD":
        result = (x + y) % p
    elif op == "MODSUB":
        result = (x - y) % p
    elif op == "MODDBL":
        result = (2 * x) % p
    elif op == "CMP":
        less = int(x < y)
        equal = int(x == y)
        out_words = 0
    elif op == "COPY":
        result = x
    elif op == "SHR":
        result = x >> 1
    elif op == "CONST":
        result = constant
    elif op == "ZERO":
        result = 0
    elif op == "LADD":
        result = (x + y) % top
        borrow = int(x + y >= top)
    elif op == "LSUB":
        result = (x - y) % top
        borrow = int(x < y)
    elif op == "LMUL":
        result = x * y
        out_words = 2 * m
    return result, out_words, less, equal, borrow


def random_modulus(rng, m, short):
    bits = WORD_BITS * m
    if short and bits > 8:
        bits -= rng.randrange(1, min(bits - 2, 40))
    p = rng.getrandbits(bits) | 1 | (1 << (bits - 1))
    return p


def make_cases(rng):
    cases = []
    sizes = [1, 2, 3, 5, 8, 16, 17, 32, 64, 128]
    for m in sizes:
        for op in OPS:
            runs = 1 if (op == "LMUL" and m >= 64) else 4
            for run in range(runs):
                p = random_modulus(rng, m, short=(run == 3))
                x = rng.randrange(p)
                y = rng.randrange(p)
                if op in ("LADD", "LSUB", "LMUL", "COPY", "SHR", "CMP"):
                    x = rng.getrandbits(WORD_BITS * m)
                    y = rng.getrandbits(WORD_BITS * m)
                if run == 1:
                    y = x if op == "CMP" else y
                    if op in ("MODADD",):
                        y = p - x if x else 0
                    if op in ("LMUL", "LADD"):
                        x = y = (1 << (WORD_BITS * m)) - 1
                if run == 2 and op in ("MODSUB", "LSUB", "CMP"):
                    x, y = min(x, y), max(x, y)
                    if op == "CMP" and x == y and y:
                        x = y - 1
                if run == 2 and op in ("MODADD", "MODDBL"):
                    x = y = p - 1
                constant = rng.getrandbits(WORD_BITS)
                cases.append((op, m, x, y, p, constant))
    return cases


def main():
    parser = argparse.ArgumentParser(description="Write ALU test cases and results as a hex image.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = make_cases(rng)
    with open(args.out, "w", encoding="ascii") as image:
        image.write(f"{len(cases):08x}\n")
        for op, m, x, y, p, constant in cases:
            result, out_words, less, equal, borrow = evaluate(op, m, x, y, p, constant)
            flags = less | (equal << 1) | (borrow << 2)
            words = [OPS[op], m, constant, flags | (out_words << 8)]
            words += to_words(x, MAX_WORDS)
            words += to_words(y, MAX_WORDS)
            words += to_words(p, MAX_WORDS)
            words += to_words(result, 2 * MAX_WORDS)
            assert len(words) == RECORD_WORDS
            image.write("\n".join(f"{w:08x}" for w in words))
            image.write("\n")


if __name__ == "__main__":
    main()
