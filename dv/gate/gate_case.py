#!/usr/bin/env python3

import argparse
import random


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bits", type=int, default=512)
    args = parser.parse_args()

    draw = random.Random(args.seed)
    modulus = draw.getrandbits(args.bits) | (1 << (args.bits - 1)) | 1
    base = draw.randrange(2, modulus)
    exponent = 65537
    result = pow(base, exponent, modulus)

    digits = args.bits // 4
    with open(args.out, "w") as stream:
        stream.write(f"{args.bits} {exponent.bit_length()}\n")
        for value in (base, exponent, modulus, result):
            stream.write(f"{value:0{digits}x}\n")


if __name__ == "__main__":
    main()
