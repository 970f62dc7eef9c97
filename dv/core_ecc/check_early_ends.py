#!/usr/bin/env python3
import argparse
import sys

import ecc_ref as ref
import eccseq_model as model

QINIT_CYCLES = 12


# UNIT TERMS
class Terms:
    def __init__(self, name, num_pe):
        curve = model.Curve(name)
        self.m = curve.m
        self.c = 2 * curve.host
        self.L = curve.L
        self.b = curve.bits
        self.name = name
        self.num_pe = num_pe
        self.ones_p = bin(curve.p - 2).count('1') - 1
        self.ones_n = bin(curve.n - 2).count('1') - 1 if name != 'X25519' else 0
        self.product = model.mmul_cycles(self.m, num_pe) + 1
        self.modular = model.alu_cycles('ALU_MODADD', self.m) + 1
        self.constant = 6 * self.m
        self.qinit = QINIT_CYCLES + 1

    def lin(self, s):
        return model.alu_cycles('ALU_COPY', s) + 1

    def lmul(self, s):
        return model.alu_cycles('ALU_LMUL', s) + 1

    def xin(self, s):
        return model.xfer_cycles('XFER_KEY_IN', s) + 1

    def keyout(self, s):
        return model.xfer_cycles('XFER_KEY_OUT', s) + 1

    def out(self, s):
        return model.xfer_cycles('XFER_OUT', s) + 1

    def invert(self, bits, ones):
        return self.lin(self.m) + 2 + (bits - 1) * (self.product + 6) + ones * self.product + \
            (bits - 1 - ones) * self.lin(self.m)

    def mask(self):
        return 4 * self.lin(1) + 2 * self.lmul(1) if self.name == 'P521' else 0

    def scalar_mult(self):
        return 3 + 3 * self.lin(self.m) + (self.L + 64) * (
            27 * self.product + 50 * self.modular + 35 * self.lin(self.m) + 6)

    def common(self):
        m, c = self.m, self.c
        return 2 * self.qinit + self.out(2) + self.lmul(m) + 2 * self.lin(m + 2) + self.lin(2) + \
            6 * self.lin(c) + self.scalar_mult() + self.invert(self.b, self.ones_p)

    def ladder(self):
        return 255 * (10 * self.product + 8 * self.modular + 11 * self.lin(8) + 6) + \
            self.invert(255, 252)

    def x_base(self):
        return 7 * self.product + self.qinit + self.out(8) + self.xin(8) + 17 * self.lin(8) + \
            3 * self.constant + self.ladder()


# EARLY-END FORMULAS
def setup(t):
    return 2 * t.qinit + 2 * t.product + 5 * t.constant + 6 * t.lin(t.c) + 4 * t.lin(t.m) + 2


def ecdh_high(t, coordinate):
    return setup(t) + 2 * t.xin(t.c) + (coordinate + 1) * t.lin(t.c) + t.lin(t.m) + 6 + coordinate


def ecdh_off_curve(t):
    return setup(t) + 2 * t.xin(t.c) + 2 * t.lin(t.c) + 7 * t.lin(t.m) + 6 * t.product + \
        2 * t.modular + 7


def verify_range(t, k):
    return setup(t) + 2 * t.xin(t.c) + (k + 1) * t.lin(t.c) + t.constant + k + 2


def verify_high(t, coordinate):
    return setup(t) + 4 * t.xin(t.c) + (coordinate + 6) * t.lin(t.c) + t.lin(t.m) + t.constant + \
        10 + coordinate


def verify_off_curve(t):
    return setup(t) + 4 * t.xin(t.c) + 7 * t.lin(t.c) + 7 * t.lin(t.m) + t.constant + \
        6 * t.product + 2 * t.modular + 11


def verify_infinity(t, z):
    m, c = t.m, t.c
    return 35 * t.product + 2 * t.qinit + 5 * t.xin(c) + 23 + 15 * t.lin(c) + 60 * t.lin(m) + \
        11 * t.constant + 33 * t.modular + t.mask() + t.invert(t.L, t.ones_n) + \
        t.L * (13 * t.product + 21 * t.modular + 10 * t.lin(m) + 7) + \
        z * (14 * t.product + 29 * t.modular + 22 * t.lin(m) + 1)


def key_zero(t):
    return setup(t) + t.xin(t.c) + t.lin(t.c) + 4


def key_high(t):
    return setup(t) + t.xin(t.c) + 3 * t.lin(t.c) + t.constant + 5


def ecdh_fault(t):
    m, c = t.m, t.c
    return 18 * t.product + 3 * t.xin(c) + 19 + 4 * t.lin(c) + 24 * t.lin(m) + 7 * t.constant + \
        4 * t.modular + t.common()


def public_fault(t):
    m, c = t.m, t.c
    return 18 * t.product + t.xin(c) + 21 + 7 * t.lin(c) + 24 * t.lin(m) + 10 * t.constant + \
        4 * t.modular + t.common()


def x25519_zero(t):
    return t.x_base() + t.xin(8) + 11 + 11 * t.lin(1) + 3 * t.lmul(1)


def x_public_fault(t, imported):
    return t.x_base() + 11 + imported + t.lin(8) + 23 * t.lin(1) + 5 * t.lmul(1)


# FORCED FAULTS
# The fault ends cannot be reached with valid inputs, so this copy of the model fails the last
# point check, or the zero test of an X25519 public key, whatever the values.
class FaultMachine(model.Machine):

    def do_set(self, word):
        if word['op'] == 'S_FAULT_NOT_EQUAL':
            self.equal = 0
        super().do_set(word)

    def do_alu(self, word):
        super().do_alu(word)
        if word['op'] == 'ALU_CMP' and word['x'] == model.asm.WORK[0] and \
                word['y'] == model.asm.K_ZERO and self.curve.name == 'X25519':
            self.equal = 1


def run_fault(opcode, name, stage=(), key=None, entropy=(), num_pe=8):
    curve = model.Curve(name)
    machine = FaultMachine(model.program(), curve, opcode, stage, key or {}, entropy, 128, num_pe,
                           keygen=opcode == 'KG_ECC_PUBLIC')
    status, _ = machine.run(model.ENTRY[opcode])
    return status, machine.cycles


def run_fault_job(opcode, name, stage=(), key=None, entropy=()):
    """A P-curve job of the default build with its last point check failed, as a core test
    provokes it."""
    machine = FaultMachine(model.program(), model.Curve(name), opcode, stage, key or {}, entropy,
                           keygen=opcode == 'KG_ECC_PUBLIC')
    status, result = machine.run(model.ENTRY[opcode])
    return dict(status=status, result=result, out=machine.out, key_writes=machine.key_writes,
                cycles=machine.cycles)


# CASES
def nonzero_digits(u1, u2, bits):
    return sum(1 for i in range(bits) if (u1 >> i) & 1 or (u2 >> i) & 1)


def p_cases(name):
    c = ref.curve(name)
    w, n, p = c['host'], c['n'], c['p']
    gx, gy = ref.public_point(name, 1)
    record = {8 + i: v for i, v in enumerate(ref.words(3, w))}
    r, s = n // 3, n // 5

    def signed(e, x, y, rr, ss):
        return ref.words(e, w) + ref.words(x, w) + ref.words(y, w) + ref.words(rr, w) + \
            ref.words(ss, w)

    def point(x, y):
        return ref.words(x, w) + ref.words(y, w)

    def at_infinity(rr, ss):
        inverse = pow(ss, -1, n)
        u1, u2 = (n - rr) * inverse % n, rr * inverse % n
        return ('ECDSA_VERIFY', signed(n - rr, gx, gy, rr, ss), 'SIG_INVALID',
                lambda t: verify_infinity(t, nonzero_digits(u1, u2, t.L)))

    cases = [
        ('ECDH x at p', 'ECDH', point(p, gy), 'POINT_INVALID', lambda t: ecdh_high(t, 0)),
        ('ECDH y at p', 'ECDH', point(gx, p), 'POINT_INVALID', lambda t: ecdh_high(t, 1)),
        ('ECDH off curve', 'ECDH', point(gx, (gy + 1) % p), 'POINT_INVALID', ecdh_off_curve),
        ('verify r = 0', 'ECDSA_VERIFY', signed(1, gx, gy, 0, s), 'SIG_INVALID',
         lambda t: verify_range(t, 1)),
        ('verify r = n', 'ECDSA_VERIFY', signed(1, gx, gy, n, s), 'SIG_INVALID',
         lambda t: verify_range(t, 2)),
        ('verify s = 0', 'ECDSA_VERIFY', signed(1, gx, gy, r, 0), 'SIG_INVALID',
         lambda t: verify_range(t, 3)),
        ('verify s = n', 'ECDSA_VERIFY', signed(1, gx, gy, r, n), 'SIG_INVALID',
         lambda t: verify_range(t, 4)),
        ('verify key x at p', 'ECDSA_VERIFY', signed(1, p, gy, r, s), 'POINT_INVALID',
         lambda t: verify_high(t, 0)),
        ('verify key y at p', 'ECDSA_VERIFY', signed(1, gx, p, r, s), 'POINT_INVALID',
         lambda t: verify_high(t, 1)),
        ('verify key off curve', 'ECDSA_VERIFY', signed(1, gx, (gy + 1) % p, r, s),
         'POINT_INVALID', verify_off_curve),
        ('verify sum at infinity', *at_infinity(r, s)),
        ('verify sum at infinity, other digits', *at_infinity(n // 7, n // 11)),
        ('import d = 0', 'ECC_IMPORT', ref.words(0, w), 'KEY_INVALID', key_zero),
        ('import d = n', 'ECC_IMPORT', ref.words(n, w), 'KEY_INVALID', key_high),
    ]
    if 64 * w > p.bit_length():
        cases += [
            ('ECDH y above p', 'ECDH', point(gx, gy + p), 'POINT_INVALID',
             lambda t: ecdh_high(t, 1)),
            ('verify key y above p', 'ECDSA_VERIFY', signed(1, gx, gy + p, r, s), 'POINT_INVALID',
             lambda t: verify_high(t, 1)),
        ]
    keys = [('keygen public d = 0', 0, key_zero), ('keygen public d = n', n, key_high)]
    faults = [('ECDH fault', 'ECDH', point(gx, gy), record, ecdh_fault),
              ('import fault', 'ECC_IMPORT', ref.words(3, w), None, public_fault),
              ('keygen public fault', 'KG_ECC_PUBLIC', (), record, public_fault)]
    return cases, keys, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--pe', default='2,3,4,5,6,7,8')
    args = parser.parse_args()
    failures = 0
    checked = 0

    def compare(label, num_pe, status, expect_status, cycles, formula):
        nonlocal failures, checked
        checked += 1
        if status != expect_status or cycles != formula:
            failures += 1
            print(f'FAIL {label} P={num_pe}: model {status} {cycles}, formula {expect_status} '
                  f'{formula}')

    for num_pe in (int(v) for v in args.pe.split(',')):
        for name in ('P256', 'P384', 'P521'):
            t = Terms(name, num_pe)
            cases, keys, faults = p_cases(name)
            for label, opcode, stage, expect, formula in cases:
                run = model.run(opcode, name, stage=stage, entropy=[1], num_pe=num_pe)
                compare(f'{name} {label}', num_pe, run['status'], expect, run['cycles'],
                        formula(t))
            for label, value, formula in keys:
                key = {8 + i: v for i, v in enumerate(ref.words(value, ref.curve(name)['host']))}
                run = model.run('KG_ECC_PUBLIC', name, key=key, entropy=[1], num_pe=num_pe)
                compare(f'{name} {label}', num_pe, run['status'], 'KEY_INVALID', run['cycles'],
                        formula(t))
            for label, opcode, stage, key, formula in faults:
                status, cycles = run_fault(opcode, name, stage=stage, key=key, entropy=[1],
                                           num_pe=num_pe)
                compare(f'{name} {label}', num_pe, status, 'FAULT', cycles, formula(t))
        t = Terms('X25519', num_pe)
        record = {8 + i: v for i, v in enumerate(ref.words(ref.clamp(12345), 4))}
        run = model.run('X25519', 'X25519', stage=ref.words(0, 4), key=record,
                        entropy=[1, 2, 3, 4], num_pe=num_pe)
        compare('X25519 zero result', num_pe, run['status'], 'POINT_INVALID', run['cycles'],
                x25519_zero(t))
        for label, opcode, stage, key in (('import', 'ECC_IMPORT', ref.words(12345, 4), None),
                                          ('keygen public', 'KG_ECC_PUBLIC', (), record)):
            status, cycles = run_fault(opcode, 'X25519', stage=stage, key=key,
                                       entropy=[1, 2, 3, 4], num_pe=num_pe)
            compare(f'X25519 {label} fault', num_pe, status, 'FAULT', cycles,
                    x_public_fault(t, int(opcode == 'ECC_IMPORT')))
        print(f'P={num_pe}: checked')
    print(f'check_early_ends: {checked} cases, {failures} failures')
    return 1 if failures or not checked else 0


if __name__ == '__main__':
    sys.exit(main())
