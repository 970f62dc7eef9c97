#!/usr/bin/env python3
"""Runs the ECC sequencer programs on the word-level model against Python's cryptography.

Usage: check_programs.py [--curves P256,X25519] [--count N] [--seed S] [--table-only]
"""
import argparse
import os
import random
import re
import sys

import ecc_ref as ref
import eccseq_model as model
import eccseq_asm as asm

ROM = os.path.join(model.HERE, '..', '..', 'rtl', 'core', 'srg_eccseq_rom.sv')
INBOUND = ('XFER_STAGE_IN', 'XFER_KEY_IN', 'XFER_HO_IN', 'XFER_ENTROPY_IN')

RFC7748_VECTORS = [
    (0xa546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4,
     0xe6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c,
     0xc3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552),
    (0x4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d,
     0xe5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493,
     0x95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957),
]


def le(value_hex):
    return int.from_bytes(value_hex.to_bytes(32, 'big'), 'little')


def check(condition, message, failures):
    if not condition:
        failures.append(message)
        print('FAIL', message)


def check_table(path, failures):
    """No transfer in of the program table names a result register, which the sequencer
    relies on."""
    text = open(path).read()
    words = re.findall(r"(\d+)'d(\d+):\s*word_o = '\{(.*?)\};", text, re.S)
    if not words or len(words) != text.count('word_o = \'{'):
        check(False, f'{os.path.basename(path)}: {len(words)} program words parsed', failures)
        return
    transfers = 0
    for _, pc, body in words:
        fields = dict(re.findall(r"(\w+): ([^,]+)", ' '.join(body.split())))
        if 'kind' not in fields or 'op' not in fields or 'x' not in fields:
            check(False, f'program word {pc}: cannot read its kind, op and x', failures)
            continue
        if fields['kind'] != 'EK_XFER':
            continue
        transfers += 1
        op = re.fullmatch(r"4'\((\w+)\)", fields['op'])
        x = re.fullmatch(r"6'd(\d+)", fields['x'])
        if not op or not x:
            check(False, f'program word {pc}: cannot read the transfer', failures)
            continue
        check(not (op.group(1) in INBOUND and asm.R0 <= int(x.group(1)) <= asm.R2),
              f'program word {pc}: {op.group(1)} into result register R{int(x.group(1)) - asm.R0}',
              failures)
    print(f'program table: {len(words)} words, {transfers} transfers, none in to R0 to R2'
          if not failures else f'program table: {len(words)} words, {transfers} transfers')


def run_p(name, rng, count, failures, cycles):
    c = ref.curve(name)
    w, n = c['host'], c['n']
    for index in range(count):
        d = rng.randrange(1, n)
        qx, qy = ref.public_point(name, d)
        record = {8 + i: v for i, v in enumerate(ref.words(d, w))}

        # import
        res = model.run('ECC_IMPORT', name, stage=ref.words(d, w), entropy=[rng.getrandbits(64)])
        kw = res['key_writes']
        got = (ref.number([kw.get(c['key_q'] + i, 0) for i in range(w)]),
               ref.number([kw.get(c['key_q'] + w + i, 0) for i in range(w)]))
        check(res['status'] == 'OK' and got == (qx, qy), f'{name} import {index}', failures)
        cycles.setdefault((name, 'ECC_IMPORT'), set()).add(res['cycles'])

        # sign
        e = rng.getrandbits(c['L'])
        entropy = [rng.getrandbits(64) for _ in range(c['nonce_words'] + 1)]
        status, r, s = ref.sign_expected(name, d, ref.words(e, w), entropy)
        res = model.run('ECDSA_SIGN', name, stage=ref.words(e, w), key=record, entropy=entropy)
        out = res['out']
        got = (ref.number([out.get(i, 0) for i in range(w)]),
               ref.number([out.get(w + i, 0) for i in range(w)]))
        check(res['status'] == status and got == (r, s), f'{name} sign {index}', failures)
        verdict = ref.library_verify(name, qx, qy, e, r, s)
        check(verdict in (True, None), f'{name} sign {index} refused by the library', failures)
        cycles.setdefault((name, 'ECDSA_SIGN'), set()).add(res['cycles'])

        # verify, valid and corrupted
        stage = ref.words(e, w) + ref.words(qx, w) + ref.words(qy, w) + ref.words(r, w) + \
            ref.words(s, w)
        res = model.run('ECDSA_VERIFY', name, stage=stage)
        check(res['status'] == 'OK' and res['result'] == 1, f'{name} verify {index}', failures)
        cycles.setdefault((name, 'VERIFY_USED'), set()).add(res['cycles'])
        bad = list(stage)
        bad[0] ^= 1
        res = model.run('ECDSA_VERIFY', name, stage=bad)
        check(res['status'] == 'SIG_INVALID', f'{name} verify corrupted {index}', failures)

        # ECDH
        peer = rng.randrange(1, n)
        px, py = ref.public_point(name, peer)
        res = model.run('ECDH', name, stage=ref.words(px, w) + ref.words(py, w), key=record,
                        entropy=[rng.getrandbits(64)])
        got = ref.number([res['out'].get(i, 0) for i in range(w)])
        check(res['status'] == 'OK' and got == ref.ecdh_expected(name, d, px, py),
              f'{name} ECDH {index}', failures)
        cycles.setdefault((name, 'ECDH'), set()).add(res['cycles'])

    # corner cases
    d = n - 1
    record = {8 + i: v for i, v in enumerate(ref.words(d, w))}
    px, py = ref.public_point(name, 5)
    res = model.run('ECDH', name, stage=ref.words(px, w) + ref.words(py, w), key=record,
                    entropy=[rng.getrandbits(64)])
    check(ref.number([res['out'].get(i, 0) for i in range(w)]) == px, f'{name} ECDH n-1',
          failures)
    bad = ref.words(px, w) + ref.words((py + 1) % c['p'], w)
    res = model.run('ECDH', name, stage=bad, key=record, entropy=[1])
    check(res['status'] == 'POINT_INVALID', f'{name} off-curve point', failures)
    bad = ref.words(px + c['p'], w) + ref.words(py, w)
    if px + c['p'] < 1 << (64 * w):
        res = model.run('ECDH', name, stage=bad, key=record, entropy=[1])
        check(res['status'] == 'POINT_INVALID', f'{name} x above p', failures)
    # nonce of n - 1: E = n - 1 with the top 64 bits zero
    entropy = ref.words(n - 1, c['nonce_words']) + [rng.getrandbits(64)]
    e = rng.getrandbits(c['L'])
    status, r, s = ref.sign_expected(name, d, ref.words(e, w), entropy)
    res = model.run('ECDSA_SIGN', name, stage=ref.words(e, w), key=record, entropy=entropy)
    got = (ref.number([res['out'].get(i, 0) for i in range(w)]),
           ref.number([res['out'].get(w + i, 0) for i in range(w)]))
    check(res['status'] == status and got == (r, s), f'{name} nonce n-1', failures)
    # nonce of zero: E = n
    entropy = ref.words(n, c['nonce_words']) + [rng.getrandbits(64)]
    res = model.run('ECDSA_SIGN', name, stage=ref.words(e, w), key=record, entropy=entropy)
    check(res['status'] == 'RETRY' and not res['out'], f'{name} nonce zero', failures)
    cycles.setdefault((name, 'ECDSA_SIGN'), set()).add(res['cycles'])
    # equal points: d = 2 and t = 1 make the last addition add P to P
    res = model.run('ECDH', name, stage=ref.words(px, w) + ref.words(py, w),
                    key={8 + i: v for i, v in enumerate(ref.words(2, w))}, entropy=[1])
    check(ref.number([res['out'].get(i, 0) for i in range(w)]) ==
          ref.ecdh_expected(name, 2, px, py), f'{name} equal points', failures)
    # verify: r = 0, s = n, sum at infinity with Q = G and e = n - r
    qx, qy = ref.public_point(name, 1)
    r = rng.randrange(1, n)
    s = rng.randrange(1, n)
    for rr, ss, expect in ((0, s, 'SIG_INVALID'), (r, n, 'SIG_INVALID'), (n, s, 'SIG_INVALID'),
                           (r, 0, 'SIG_INVALID'), (r, s, 'SIG_INVALID')):
        e_value = (n - rr) % n
        stage = ref.words(e_value, w) + ref.words(qx, w) + ref.words(qy, w) + \
            ref.words(rr, w) + ref.words(ss, w)
        res = model.run('ECDSA_VERIFY', name, stage=stage)
        check(res['status'] == expect, f'{name} verify r={rr:x} s={ss:x}', failures)


def run_x(rng, count, failures, cycles):
    for scalar_hex, u_hex, expected_hex in RFC7748_VECTORS:
        scalar, u, expected = le(scalar_hex), le(u_hex), le(expected_hex)
        record = {8 + i: v for i, v in enumerate(ref.words(ref.clamp(scalar), 4))}
        for _ in range(max(1, count // 2)):
            res = model.run('X25519', 'X25519', stage=ref.words(u, 4), key=record,
                            entropy=[rng.getrandbits(64) for _ in range(4)])
            got = ref.number([res['out'].get(i, 0) for i in range(4)])
            check(res['status'] == 'OK' and got == expected, 'X25519 RFC 7748 vector', failures)
            cycles.setdefault(('X25519', 'X25519'), set()).add(res['cycles'])
    for index in range(count):
        scalar = rng.getrandbits(256)
        res = model.run('ECC_IMPORT', 'X25519', stage=ref.words(scalar, 4),
                        entropy=[rng.getrandbits(64) for _ in range(4)])
        kw = res['key_writes']
        got = ref.number([kw.get(16 + i, 0) for i in range(4)])
        stored = ref.number([kw.get(8 + i, 0) for i in range(4)])
        check(res['status'] == 'OK' and got == ref.x25519_public(scalar) and
              stored == ref.clamp(scalar), f'X25519 import {index}', failures)
        cycles.setdefault(('X25519', 'ECC_IMPORT'), set()).add(res['cycles'])
        # twist and random u, bit 255 set
        u = rng.getrandbits(256)
        record = {8 + i: v for i, v in enumerate(ref.words(ref.clamp(scalar), 4))}
        res = model.run('X25519', 'X25519', stage=ref.words(u, 4), key=record,
                        entropy=[rng.getrandbits(64) for _ in range(4)])
        got = ref.number([res['out'].get(i, 0) for i in range(4)])
        check(got == ref.x25519_ladder(scalar, u), f'X25519 random u {index}', failures)
    # low order points give zero
    p = 2 ** 255 - 19
    for u in (0, 1, p - 1, p, p + 1):
        record = {8 + i: v for i, v in enumerate(ref.words(ref.clamp(rng.getrandbits(256)), 4))}
        res = model.run('X25519', 'X25519', stage=ref.words(u, 4), key=record,
                        entropy=[rng.getrandbits(64) for _ in range(4)])
        check(res['status'] == 'POINT_INVALID' and not res['out'], f'X25519 low order {u:x}',
              failures)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--curves', default='P256,X25519')
    parser.add_argument('--count', type=int, default=2)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--table-only', action='store_true',
                        help='check the register rules of the program table and stop')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    failures = []
    cycles = {}
    check_table(ROM, failures)
    for name in [] if args.table_only else args.curves.split(','):
        if name == 'X25519':
            run_x(rng, args.count, failures, cycles)
        else:
            run_p(name, rng, args.count, failures, cycles)
    for key, values in sorted(cycles.items()):
        print(f'{key[0]} {key[1]}: cycles {sorted(values)}')
    print(f'check_programs: {len(failures)} failures')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
