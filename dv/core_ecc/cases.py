#!/usr/bin/env python3
"""Writes the job list of the core ECC testbench.

Keys, hashes and entropy are drawn from a fixed seed. Expected results come from Python's
cryptography and from ecc_ref, the cycles from the word-level model of the programs, and every
case is run on that model first so that a program fault shows up here.

Usage: cases.py OUT --seed S [--set ci|full] [--private N]
"""
import argparse
import random
import sys

import check_early_ends as early
import ecc_ref as ref
import eccseq_model as model

OPCODES = {'ECDSA_SIGN': 0x10, 'ECDSA_VERIFY': 0x11, 'ECDH': 0x12, 'X25519': 0x13,
           'ECC_IMPORT': 0x15, 'KG_ECC_PUBLIC': 0x82}
STATUS = {'OK': 0x00, 'KEY_SLOT': 0x05, 'KEY_INVALID': 0x0B, 'POINT_INVALID': 0x0D,
          'FAULT': 0x0E, 'RETRY': 0x0F, 'SIG_INVALID': 0x11}
CURVE_CODE = {'P256': 1, 'P384': 2, 'P521': 3, 'X25519': 4}
SIZE_BITS = {'P256': 256, 'P384': 384, 'P521': 521, 'X25519': 255}
SCRUB = 8 * 128 + 1
CORE_EXTRA = 2  # dispatch cycle and report cycle around the program and the scrub
KEY_SLOT = 40
ABORT_SLACK = 4  # abort flag, the sequencer's stop and its done

RFC7748_VECTORS = [
    (0xa546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4,
     0xe6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c,
     0xc3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552),
    (0x4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d,
     0xe5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493,
     0x95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957),
]


def le(value):
    return int.from_bytes(value.to_bytes(32, 'big'), 'little')


class Writer:
    def __init__(self):
        self.lines = []
        self.count = 0
        self.private_cycles = {}

    def job(self, name, opcode, curve, stage=(), key=None, entropy=(), status='OK',
            result=0, out=None, key_writes=None, private=False, on_model=True, refuse=False,
            abort=0, fault=False):
        """Runs the case on the model, checks it against the expected values and writes it.
        Random private jobs after the first of their kind skip the model, since their cycles
        are those of the first, and the testbench checks their results."""
        expected_out = out or {}
        cached = self.private_cycles.get((opcode, curve))
        if fault:
            run = early.run_fault_job(opcode, curve, stage=stage, key=key, entropy=entropy)
            program_cycles = run['cycles']
            written_keys = run['key_writes']
            if run['status'] != status or run['out'] != expected_out:
                sys.exit(f'cases: {name}: model gives {run["status"]}, expected {status}')
        elif on_model or cached is None:
            run = model.run(opcode, curve, stage=stage, key=key, entropy=entropy,
                            refuse_key=refuse)
            if run['status'] != status or run['result'] != result:
                sys.exit(f'cases: {name}: model gives {run["status"]}, expected {status}')
            if run['out'] != expected_out:
                sys.exit(f'cases: {name}: model result differs from the reference')
            if key_writes is not None and run['key_writes'] != key_writes:
                sys.exit(f'cases: {name}: model key record differs from the reference')
            if private:
                self.private_cycles[(opcode, curve)] = run['cycles']
            program_cycles = run['cycles']
            written_keys = run['key_writes'] if key_writes is None else key_writes
        else:
            program_cycles = cached
            written_keys = key_writes or {}
        cycles = program_cycles + SCRUB + CORE_EXTRA
        if abort:
            # The line of an aborted job gives its latest end, because the abort can arrive just as
            # a product starts. That end must still come before the end of the whole program.
            full = cycles
            cycles = abort + model.mmul_cycles(model.Curve(curve).m, 8) + ABORT_SLACK + SCRUB + \
                CORE_EXTRA
            if cycles >= full:
                sys.exit(f'cases: {name}: the abort comes after the end of the job')
            status, result, expected_out, written_keys = 'FAULT', 0, {}, {}
        slots = {'P256': 3, 'P384': 4, 'P521': 6, 'X25519': 3}[curve]
        self.lines.append(f'job {OPCODES[opcode]} {CURVE_CODE[curve]} {SIZE_BITS[curve]} '
                          f'{KEY_SLOT} {STATUS[status]} {result} {cycles} {int(private)} '
                          f'{name.replace(" ", "_")}')
        self.lines.append(f'slots {slots}')
        if refuse:
            self.lines.append('refuse')
        if abort:
            self.lines.append(f'abort {abort}')
        if fault:
            self.lines.append('fault')
        self.lines += [f'stage {v:x}' for v in stage]
        for index, v in sorted((key or {}).items()):
            self.lines.append(f'key {index} {v:x}')
        self.lines += [f'entropy {v:x}' for v in entropy]
        for index, v in sorted(expected_out.items()):
            self.lines.append(f'out {index} {v:x}')
        for index, v in sorted(written_keys.items()):
            self.lines.append(f'keyw {index} {v:x}')
        self.lines.append('end')
        self.count += 1


def record_of(curve, d):
    return {8 + i: v for i, v in enumerate(ref.words(d, ref.curve(curve)['host']))}


def out_words(values, w):
    out = {}
    for position, value in enumerate(values):
        for i, v in enumerate(ref.words(value, w)):
            out[position * w + i] = v
    return out


def public_writes(curve, d, qx, qy, imported):
    """Record words an import or a key-generation public key writes. Every field is written to
    the end of its last slot, with zeros after the value."""
    c = ref.curve(curve)
    w = c['host']
    slots = {'P256': 3, 'P384': 4, 'P521': 6, 'X25519': 3}[curve]
    writes = {}
    if imported:
        writes.update({i: 0 for i in range(8, c['key_q'])})
        writes.update(record_of(curve, d))
    writes.update({i: 0 for i in range(c['key_q'], 8 * slots)})
    for i, v in enumerate(ref.words(qx, w)):
        writes[c['key_q'] + i] = v
    if qy is not None:
        for i, v in enumerate(ref.words(qy, w)):
            writes[c['key_q'] + w + i] = v
    writes.update({i: 0 for i in range(8)})
    writes[0] = c['kind'] | (c['bits'] << 8)
    writes[1] = slots
    return writes


def old_record_cases(out, curve, rng):
    """An import and a key-generation public key over slots that still hold another key's
    words. Every word the job owns must come back as the new key or as zero."""
    c = ref.curve(curve)
    w = c['host']
    slots = {'P256': 3, 'P384': 4, 'P521': 6, 'X25519': 3}[curve]
    pattern = {i: 0xa5a5_0000_0000_5a5a | (i << 16) for i in range(8 * slots)}
    if curve == 'X25519':
        scalar = rng.getrandbits(256)
        d, qx, qy = ref.clamp(scalar), ref.x25519_public(scalar), None
        stage = ref.words(scalar, 4)
        entropy = [rng.getrandbits(64) for _ in range(4)]
        out_point = out_words((qx,), 4)
    else:
        d = rng.randrange(1, c['n'])
        qx, qy = ref.public_point(curve, d)
        stage = ref.words(d, w)
        entropy = [rng.getrandbits(64)]
        out_point = out_words((qx, qy), w)
    writes = public_writes(curve, d, qx, qy, True)
    if sorted(writes) != list(range(8 * slots)):
        sys.exit(f'cases: {curve} import over an old record leaves words unwritten')
    out.job(f'{curve} import over an old record', 'ECC_IMPORT', curve, stage=stage, key=pattern,
            entropy=entropy, key_writes=writes, private=True)
    record = dict(pattern)
    record.update(record_of(curve, d))
    out.job(f'{curve} keygen public over an old record', 'KG_ECC_PUBLIC', curve, key=record,
            entropy=entropy, out=out_point, key_writes=public_writes(curve, d, qx, qy, False),
            private=True)


def p_cases(out, curve, rng, count):
    c = ref.curve(curve)
    w, n, p = c['host'], c['n'], c['p']
    for index in range(count):
        d = rng.randrange(1, n)
        qx, qy = ref.public_point(curve, d)
        record = record_of(curve, d)
        out.job(f'{curve} import {index}', 'ECC_IMPORT', curve, stage=ref.words(d, w),
                entropy=[rng.getrandbits(64)], key_writes=public_writes(curve, d, qx, qy, True),
                private=True)
        out.job(f'{curve} keygen public {index}', 'KG_ECC_PUBLIC', curve, key=record,
                entropy=[rng.getrandbits(64)], out=out_words((qx, qy), w),
                key_writes=public_writes(curve, d, qx, qy, False), private=True)
        # a hash the library takes as it is (at most 512 bits), so it can verify the signature
        e = rng.getrandbits(min(c['L'], 512))
        entropy = [rng.getrandbits(64) for _ in range(c['nonce_words'] + 1)]
        status, r, s = ref.sign_expected(curve, d, ref.words(e, w), entropy)
        if status == 'OK' and not ref.library_verify(curve, qx, qy, e, r, s):
            sys.exit(f'cases: {curve} sign {index}: the library refuses the expected signature')
        out.job(f'{curve} sign {index}', 'ECDSA_SIGN', curve, stage=ref.words(e, w), key=record,
                entropy=entropy, status=status,
                out=out_words((r, s), w) if status == 'OK' else {}, private=True)
        if 64 * w > c['L']:
            # bits above L in the last hash word are ignored
            e_wide = rng.getrandbits(64 * w)
            entropy = [rng.getrandbits(64) for _ in range(c['nonce_words'] + 1)]
            wide_status, wide_r, wide_s = ref.sign_expected(curve, d, ref.words(e_wide, w),
                                                            entropy)
            out.job(f'{curve} sign wide hash {index}', 'ECDSA_SIGN', curve,
                    stage=ref.words(e_wide, w), key=record, entropy=entropy, status=wide_status,
                    out=out_words((wide_r, wide_s), w) if wide_status == 'OK' else {},
                    private=True)
        # verify the signature above, which the library accepted, and a corrupted copy
        for rr, ss, label in ((r, s, 'valid'), (r, (s + 1) % n or 1, 'bad s')):
            stage = ref.words(e, w) + ref.words(qx, w) + ref.words(qy, w) + \
                ref.words(rr, w) + ref.words(ss, w)
            valid = label == 'valid'
            out.job(f'{curve} verify {label} {index}', 'ECDSA_VERIFY', curve, stage=stage,
                    status='OK' if valid else 'SIG_INVALID', result=int(valid))
        peer = rng.randrange(1, n)
        px, py = ref.public_point(curve, peer)
        out.job(f'{curve} ECDH {index}', 'ECDH', curve, stage=ref.words(px, w) + ref.words(py, w),
                key=record, entropy=[rng.getrandbits(64)],
                out=out_words((ref.ecdh_expected(curve, d, px, py),), w), private=True)

    # scalar and nonce of n - 1
    d = n - 1
    record = record_of(curve, d)
    px, py = ref.public_point(curve, rng.randrange(1, n))
    out.job(f'{curve} ECDH d=n-1', 'ECDH', curve, stage=ref.words(px, w) + ref.words(py, w),
            key=record, entropy=[rng.getrandbits(64)],
            out=out_words((ref.ecdh_expected(curve, d, px, py),), w), private=True)
    e = rng.getrandbits(c['L'])
    entropy = ref.words(n - 1, c['nonce_words']) + [rng.getrandbits(64)]
    status, r, s = ref.sign_expected(curve, d, ref.words(e, w), entropy)
    out.job(f'{curve} sign d=n-1 k=n-1', 'ECDSA_SIGN', curve, stage=ref.words(e, w), key=record,
            entropy=entropy, status=status, out=out_words((r, s), w), private=True)
    # nonce of zero (E = n): RETRY at the full cost
    entropy = ref.words(n, c['nonce_words']) + [rng.getrandbits(64)]
    out.job(f'{curve} sign k=0', 'ECDSA_SIGN', curve, stage=ref.words(e, w), key=record,
            entropy=entropy, status='RETRY', private=True)
    # Equal points: d = 2 and t = 1 give the blinded scalar n + 2 = 2 (n + 1) / 2 + 1. After
    # the prefix (n + 1) / 2 the last doubling gives (n + 1) P = P, so the addition of the last
    # step adds P to P, and its sum 2 P is taken because the last bit is 1.
    px, py = ref.public_point(curve, 7)
    out.job(f'{curve} ECDH equal points', 'ECDH', curve, stage=ref.words(px, w) + ref.words(py, w),
            key=record_of(curve, 2), entropy=[1],
            out=out_words((ref.ecdh_expected(curve, 2, px, py),), w), private=True)
    # key store refusing the record, and an abort in the middle of the ladder
    out.job(f'{curve} ECDH key refused', 'ECDH', curve, stage=ref.words(px, w) + ref.words(py, w),
            key=record_of(curve, 3), entropy=[rng.getrandbits(64)], status='KEY_SLOT',
            refuse=True)
    d = rng.randrange(1, n)
    peer = rng.randrange(1, n)
    qx, qy = ref.public_point(curve, peer)
    shared = ref.ecdh_expected(curve, d, qx, qy)
    for label, abort in (('aborted', 250_000), ('after abort', 0)):
        out.job(f'{curve} ECDH {label}', 'ECDH', curve, stage=ref.words(qx, w) + ref.words(qy, w),
                key=record_of(curve, d), entropy=[rng.getrandbits(64)],
                out=out_words((shared,), w), abort=abort)

    # off-curve point, coordinate at p, the encoding (0, 0)
    record = record_of(curve, rng.randrange(1, n))
    for label, x, y in (('off curve', px, (py + 1) % p), ('x at p', p, py), ('zero', 0, 0)):
        out.job(f'{curve} ECDH {label}', 'ECDH', curve, stage=ref.words(x, w) + ref.words(y, w),
                key=record, entropy=[rng.getrandbits(64)], status='POINT_INVALID')
    # import out of range
    for label, value in (('zero', 0), ('n', n)):
        out.job(f'{curve} import {label}', 'ECC_IMPORT', curve, stage=ref.words(value, w),
                entropy=[1], status='KEY_INVALID', key_writes={})
    # verify: r or s of 0 and n, and a sum at infinity (Q = G, e = n - r)
    gx, gy = ref.public_point(curve, 1)
    r, s = rng.randrange(1, n), rng.randrange(1, n)
    for label, rr, ss, e_value in (('r=0', 0, s, 1), ('r=n', n, s, 1), ('s=0', r, 0, 1),
                                    ('s=n', r, n, 1), ('infinity', r, s, (n - r) % n)):
        stage = ref.words(e_value, w) + ref.words(gx, w) + ref.words(gy, w) + \
            ref.words(rr, w) + ref.words(ss, w)
        out.job(f'{curve} verify {label}', 'ECDSA_VERIFY', curve, stage=stage,
                status='SIG_INVALID')
    stage = ref.words(1, w) + ref.words(gx, w) + ref.words((gy + 1) % p, w) + \
        ref.words(r, w) + ref.words(s, w)
    out.job(f'{curve} verify off-curve key', 'ECDSA_VERIFY', curve, stage=stage,
            status='POINT_INVALID')

    # coordinates at or above p end at the compare, before the curve equation
    high = [('x at p', p, gy), ('y at p', gx, p)]
    if 64 * w > p.bit_length():
        high.append(('y above p', gx, gy + p))
    for label, x, y in high:
        if label != 'x at p':
            out.job(f'{curve} ECDH {label}', 'ECDH', curve,
                    stage=ref.words(x, w) + ref.words(y, w), key=record, entropy=[1],
                    status='POINT_INVALID')
        stage = ref.words(1, w) + ref.words(x, w) + ref.words(y, w) + ref.words(r, w) + \
            ref.words(s, w)
        out.job(f'{curve} verify key {label}', 'ECDSA_VERIFY', curve, stage=stage,
                status='POINT_INVALID')

    # the final point check forced to fail in the core: FAULT, and nothing written
    d = rng.randrange(1, n)
    record = record_of(curve, d)
    px, py = ref.public_point(curve, rng.randrange(1, n))
    e = rng.getrandbits(c['L'])
    faults = (('ECDH', ref.words(px, w) + ref.words(py, w), record, [rng.getrandbits(64)]),
              ('ECDSA_SIGN', ref.words(e, w), record,
               [rng.getrandbits(64) for _ in range(c['nonce_words'] + 1)]),
              ('ECC_IMPORT', ref.words(d, w), None, [rng.getrandbits(64)]),
              ('KG_ECC_PUBLIC', (), record, [rng.getrandbits(64)]))
    for opcode, stage, key, entropy in faults:
        out.job(f'{curve} {opcode} point fault', opcode, curve, stage=stage, key=key,
                entropy=entropy, status='FAULT', key_writes={}, fault=True)

    # key-generation public key from a record out of range
    for label, value in (('zero', 0), ('n', n)):
        out.job(f'{curve} keygen public {label}', 'KG_ECC_PUBLIC', curve,
                key=record_of(curve, value), entropy=[1], status='KEY_INVALID', key_writes={})


def private_runs(out, curve, rng, count):
    """count random keys and messages through every private operation of the curve."""
    c = ref.curve(curve)
    w, n = c['host'], c['n']
    for index in range(count):
        if curve == 'X25519':
            scalar = rng.getrandbits(256)
            u = rng.getrandbits(256)
            record = record_of(curve, ref.clamp(scalar))
            out.job(f'X25519 private {index}', 'X25519', curve, stage=ref.words(u, 4), key=record,
                    entropy=[rng.getrandbits(64) for _ in range(4)],
                    out=out_words((ref.x25519_ladder(scalar, u),), 4), private=True,
                    on_model=False)
            continue
        d = rng.randrange(1, n)
        record = record_of(curve, d)
        e = rng.getrandbits(c['L'])
        entropy = [rng.getrandbits(64) for _ in range(c['nonce_words'] + 1)]
        status, r, s = ref.sign_expected(curve, d, ref.words(e, w), entropy)
        out.job(f'{curve} private sign {index}', 'ECDSA_SIGN', curve, stage=ref.words(e, w),
                key=record, entropy=entropy, status=status,
                out=out_words((r, s), w) if status == 'OK' else {}, private=True,
                    on_model=False)
        px, py = ref.public_point(curve, rng.randrange(1, n))
        out.job(f'{curve} private ECDH {index}', 'ECDH', curve,
                stage=ref.words(px, w) + ref.words(py, w), key=record,
                entropy=[rng.getrandbits(64)],
                out=out_words((ref.ecdh_expected(curve, d, px, py),), w), private=True,
                    on_model=False)


def x_cases(out, rng, rounds):
    for vector, (scalar_hex, u_hex, expected_hex) in enumerate(RFC7748_VECTORS):
        scalar, u, expected = le(scalar_hex), le(u_hex), le(expected_hex)
        record = record_of('X25519', ref.clamp(scalar))
        for round_index in range(rounds):
            out.job(f'X25519 RFC 7748 vector {vector + 1} round {round_index}', 'X25519', 'X25519',
                    stage=ref.words(u, 4), key=record,
                    entropy=[rng.getrandbits(64) for _ in range(4)],
                    out=out_words((expected,), 4), private=True)
    # twist points: u with no square root of u^3 + A u^2 + u, fresh entropy each
    p = 2 ** 255 - 19
    twists = 0
    while twists < rounds:
        u = rng.randrange(2, p)
        if pow((u ** 3 + 486662 * u * u + u) % p, (p - 1) // 2, p) != p - 1:
            continue
        scalar = rng.getrandbits(256)
        record = record_of('X25519', ref.clamp(scalar))
        out.job(f'X25519 twist {twists}', 'X25519', 'X25519', stage=ref.words(u, 4), key=record,
                entropy=[rng.getrandbits(64) for _ in range(4)],
                out=out_words((ref.x25519_ladder(scalar, u),), 4), private=True)
        twists += 1
    # an abort in the middle of the ladder, then the same job to its end
    scalar = rng.getrandbits(256)
    u = rng.getrandbits(255)
    for label, abort in (('aborted', 150_000), ('after abort', 0)):
        out.job(f'X25519 {label}', 'X25519', 'X25519', stage=ref.words(u, 4),
                key=record_of('X25519', ref.clamp(scalar)),
                entropy=[rng.getrandbits(64) for _ in range(4)],
                out=out_words((ref.x25519_ladder(scalar, u),), 4), abort=abort)

    # low order inputs give an all-zero result
    record = record_of('X25519', ref.clamp(rng.getrandbits(256)))
    for u in (0, 1, p - 1, p, p + 1,
              le(0xe0eb7a7c3b41b8ae1656e3faf19fc46ada098deb9c32b1fd866205165f49b800)):
        out.job(f'X25519 low order {u:x}', 'X25519', 'X25519', stage=ref.words(u, 4), key=record,
                entropy=[rng.getrandbits(64) for _ in range(4)], status='POINT_INVALID')
    # import and key-generation public key
    scalar = rng.getrandbits(256)
    public = ref.x25519_public(scalar)
    clamped = ref.clamp(scalar)
    out.job('X25519 import', 'ECC_IMPORT', 'X25519', stage=ref.words(scalar, 4),
            entropy=[rng.getrandbits(64) for _ in range(4)],
            key_writes=public_writes('X25519', clamped, public, None, True), private=True)
    out.job('X25519 keygen public', 'KG_ECC_PUBLIC', 'X25519', key=record_of('X25519', clamped),
            entropy=[rng.getrandbits(64) for _ in range(4)], out=out_words((public,), 4),
            key_writes=public_writes('X25519', clamped, public, None, False), private=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('out')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--set', choices=('ci', 'full'), default='ci')
    parser.add_argument('--private', type=int, default=0, help='random private jobs per curve')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Writer()
    if args.set == 'ci':
        p_cases(out, 'P256', rng, 1)
        x_cases(out, rng, 4)
        for curve in ('P256', 'X25519'):
            old_record_cases(out, curve, rng)
        private_runs(out, 'P256', rng, args.private)
        private_runs(out, 'X25519', rng, args.private)
    else:
        for curve in ('P384', 'P521'):
            p_cases(out, curve, rng, 1)
            old_record_cases(out, curve, rng)
        for curve in ('P256', 'X25519', 'P384', 'P521'):
            private_runs(out, curve, rng, args.private)
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(out.lines) + '\n')
    print(f'cases: {out.count} jobs written to {args.out}')


if __name__ == '__main__':
    main()
