#!/usr/bin/env python3

import argparse
import random

from cryptography.hazmat.primitives.asymmetric import rsa


def key_numbers(bits):
    key = rsa.generate_private_key(public_exponent=65537, key_size=bits)
    numbers = key.private_numbers()
    return numbers.p, numbers.q, numbers.d, numbers.public_numbers.n


def crt_fields(p, q, d):
    return d % (p - 1), d % (q - 1), pow(q, -1, p)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    draw = random.Random(args.seed)

    lines = ["# bits p q dp dq qinv message signature (hex)"]
    for bits in (1024, 1024, 2048, 4096):
        p, q, d, n = key_numbers(bits)

        # q above p, so some messages give s_q >= p in the recombination
        if q < p:
            p, q = q, p
        dp, dq, qinv = crt_fields(p, q, d)

        messages = [0, n - 1, p * draw.randrange(1, q), q * draw.randrange(1, p)]
        messages += [draw.randrange(n) for _ in range(4)]
        for message in messages:
            signature = pow(message, d, n)
            fields = [bits, p, q, dp, dq, qinv, message, signature]
            lines.append(" ".join([str(bits)] + ["%x" % value for value in fields[1:]]))

    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
