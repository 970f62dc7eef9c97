import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'rtl', 'core', 'gen'))

import ecc_curves  # noqa: E402
import eccseq_asm as asm  # noqa: E402

DIGIT = 32
MASK = (1 << DIGIT) - 1
FRAME_LEN = 5
ENTROPY_WORDS = 16


def mmul_cycles(m, num_pe):
    passes, first = 1, m
    while first > num_pe:
        first -= num_pe
        passes += 1
    if passes == 1:
        return 4 * m + 9
    first_period = max(m + 1, 3 * first + 3)
    full_period = max(m + 1, 3 * num_pe + 3)
    return first_period + (passes - 2) * full_period + 3 * num_pe + m + 9


def alu_cycles(op, m):
    if op in ('ALU_MODADD', 'ALU_MODSUB', 'ALU_MODDBL'):
        return 2 * m + 4
    if op == 'ALU_LMUL':
        return m * m + 7
    return m + 4


def xfer_cycles(op, m):
    if op in ('XFER_STAGE_IN', 'XFER_KEY_IN'):
        return FRAME_LEN * (m >> 1) + FRAME_LEN + 4
    if op == 'XFER_KEY_OUT':
        return FRAME_LEN * (m >> 1) + FRAME_LEN + 5
    return m + 3


BIT_CYCLES = 4


class DatapathError(Exception):
    pass


class Curve:
    def __init__(self, name):
        data = ecc_curves.CURVES[name]
        self.name = name
        self.__dict__.update(data)
        self.m = data['words']
        self.L = data['order_bits']
        self.nonce_words = (self.L + 64 + 63) // 64
        self.key_q = 8 * (1 + (data['host'] + 7) // 8)
        # zeros that fill the slots of d and of the public point (u alone for X25519)
        coordinates = 1 if name == 'X25519' else 2
        point_host = coordinates * data['host']
        self.d_pad = 2 * (8 * ((data['host'] + 7) // 8) - data['host'])
        self.q_pad = 2 * (8 * ((point_host + 7) // 8) - point_host)
        self.slots = 1 + (data['host'] + 7) // 8 + (2 * data['host'] + 7) // 8 \
            if name != 'X25519' else 3
        self.header = data['kind'] | (data['bits'] << 8)


class KeyRefused(Exception):
    pass


class Machine:
    def __init__(self, prog, curve, opcode, stage, key, entropy, max_m=128, num_pe=8,
                 keygen=False, rng=None, refuse_key=False):
        self.prog = prog
        self.refuse_key = refuse_key
        self.curve = curve
        self.opcode = opcode
        self.keygen = keygen
        self.M = max_m
        self.num_pe = num_pe
        self.rng = rng or random.Random(7)
        # RAMs start from arbitrary values, as after power-up, so a program must write every word
        # it reads
        self.ram = {name: [self.rng.getrandbits(DIGIT) for _ in range(depth * max_m)]
                    for name, depth in (('MOD', 2), ('A', 8), ('B', 8), ('C', 4), ('D', 4))}
        self.in_d = [0] * 4
        self.stage = list(stage)
        self.key = dict(key)  # host word index within the record -> value
        self.key_writes = {}
        self.entropy = list(entropy) + [0] * (ENTROPY_WORDS - len(entropy))
        self.out = {}
        self.cycles = 0
        self.steps = {}
        self.sel = 0
        self.bit = 0
        self.digit = 0
        self.pos = 0
        self.inv = 0
        self.retry = 0
        self.fault = 0
        self.less = 0
        self.equal = 0
        self.stack = []

    # REGISTERS
    def locate(self, reg, word_offset=0):
        if reg in (asm.TX, asm.TY, asm.TZ):
            if self.digit == 0:
                raise DatapathError('table read with a zero digit')
            reg = asm.B(3 * (self.digit - 1) + reg - asm.TX)
        if self.sel:
            for low in (asm.SWAP_A[0], asm.SWAP_B[0]):
                if low <= reg < low + 3:
                    reg += 3
                elif low + 3 <= reg < low + 6:
                    reg -= 3
        if reg < 24:
            return 'A', reg * asm.STRIDE + word_offset, None
        if reg < 48:
            return 'B', (reg - 24) * asm.STRIDE + word_offset, None
        index = reg - asm.R0
        return ('D' if self.in_d[index] else 'C'), index * self.M + word_offset, index

    def read(self, bank, addr, words):
        value = 0
        for i in range(words):
            value |= self.ram[bank][addr + i] << (DIGIT * i)
        return value

    def write(self, bank, addr, words, value):
        limit = len(self.ram[bank])
        if addr + words > limit:
            raise DatapathError(f'write past bank {bank}')
        for i in range(words):
            self.ram[bank][addr + i] = (value >> (DIGIT * i)) & MASK

    def size(self, name):
        c = self.curve
        return {'SZ_M': c.m, 'SZ_H2': 2 * c.host, 'SZ_BL': c.m + 2, 'SZ_E': 2 * c.nonce_words,
                'SZ_HI': 2 * c.nonce_words - c.m, 'SZ_TWO': 2, 'SZ_ONE': 1, 'SZ_SLOT': 16,
                'SZ_HOLD': 2 * c.host - 1, 'SZ_DPAD': c.d_pad, 'SZ_QPAD': c.q_pad}[name]

    def offset(self, value):
        return self.curve.m if value == 'M' else value

    def modulus(self, mod):
        slot = self.inv if mod == 2 else mod
        return self.read('MOD', slot * self.M, self.curve.m), slot

    # UNITS
    def do_mmul(self, word):
        c = self.curve
        m = c.m
        op = word['op']
        if op == 'MMUL_QINIT':
            self.cycles += 12 + 1
            return
        p, _ = self.modulus(word['mod'])
        if p % 2 == 0 or p == 0:
            raise DatapathError('product with an even modulus')
        if op == 'MMUL_MUL':
            abank, aaddr, aidx = self.locate(word['x'])
            if aidx is None:
                raise DatapathError('MUL A operand outside the result banks')
            bbank, baddr, bidx = self.locate(word['y'])
            if bidx is not None:
                raise DatapathError('MUL B operand in a result bank')
            a = self.read(abank, aaddr, m)
            b = self.read(bbank, baddr, m)
            fb_bank = 'D' if abank == 'C' else 'C'
        else:
            bbank, baddr, bidx = self.locate(word['y'])
            a = b = self.read(bbank, baddr, m)
            aidx = bidx
            fb_bank = ('D' if bbank == 'C' else 'C') if bidx is not None else 'C'
        dbank, daddr, didx = self.locate(word['d'])
        if didx is None or didx == 3 or didx == aidx or (bidx is not None and didx == bidx):
            raise DatapathError('product destination must be a free result register')
        if a >= p and b >= p:
            raise DatapathError('both product operands at or above p')
        r = 1 << (DIGIT * m)
        q = (a * b * (-pow(p, -1, r))) % r
        raw = (a * b + q * p) // r
        self.write(fb_bank, 3 * self.M, m + 1, self.rng.getrandbits(DIGIT * (m + 1)))
        self.write('C', didx * self.M, m, raw % r)
        self.write('D', didx * self.M, m, (raw - p) % r)
        self.in_d[didx] = int(raw >= p)
        self.cycles += mmul_cycles(m, self.num_pe) + 1

    def do_alu(self, word):
        op = word['op']
        m = self.size(word['size'])
        reads_x = op not in ('ALU_CONST', 'ALU_ZERO')
        reads_y = op in ('ALU_MODADD', 'ALU_MODSUB', 'ALU_CMP', 'ALU_LMUL', 'ALU_LADD',
                         'ALU_LSUB')
        x = y = 0
        banks = []
        if reads_x:
            xb, xa, xi = self.locate(word['x'], self.offset(word['xw']))
            x = self.read(xb, xa, m)
            banks.append((xb, xi))
        if reads_y:
            yb, ya, yi = self.locate(word['y'])
            y = self.read(yb, ya, m)
            banks.append((yb, yi))
        if len(banks) == 2 and banks[0][0] == banks[1][0]:
            raise DatapathError(f'ALU operands share RAM {banks[0][0]}')
        p = None
        if op in ('ALU_MODADD', 'ALU_MODSUB', 'ALU_MODDBL'):
            p, _ = self.modulus(word['mod'])
            if x >= p or (reads_y and y >= p):
                raise DatapathError(f'{op} operand at or above the modulus')
        r = 1 << (DIGIT * m)
        result = None
        if op == 'ALU_MODADD':
            result = (x + y) % p
        elif op == 'ALU_MODSUB':
            result = (x - y) % p
        elif op == 'ALU_MODDBL':
            result = (2 * x) % p
        elif op == 'ALU_CMP':
            self.less, self.equal = int(x < y), int(x == y)
        elif op == 'ALU_COPY':
            result = x
        elif op == 'ALU_SHR':
            result = x >> 1
        elif op == 'ALU_CONST':
            if word['csel'] == 'C_HEADER':
                result = self.curve.header
            elif word['csel'] == 'C_LENGTH':
                result = self.curve.slots
            else:
                result = word['imm']
        elif op == 'ALU_ZERO':
            result = 0
        elif op == 'ALU_LMUL':
            result = x * y
        elif op == 'ALU_LADD':
            result = (x + y) % r
        elif op == 'ALU_LSUB':
            result = (x - y) % r
        if op != 'ALU_CMP':
            self.less = self.equal = 0
        if result is not None:
            words = 2 * m if op == 'ALU_LMUL' else m
            dreg = word['d']
            if dreg >= asm.R0 and dreg <= asm.R2:
                index = dreg - asm.R0
                bank = 'D' if any(b == 'C' and i is not None for b, i in banks) else 'C'
                self.in_d[index] = int(bank == 'D')
                db, da, _ = self.locate(dreg, self.offset(word['dw']))
            else:
                db, da, _ = self.locate(dreg, self.offset(word['dw']))
                if any(b == db for b, _ in banks):
                    raise DatapathError(f'ALU writes bank {db} that it reads')
            if op == 'ALU_LMUL':
                if dreg in (word['x'], word['y']):
                    raise DatapathError('LMUL destination equals an operand')
            self.write(db, da, words, result)
        self.cycles += alu_cycles(op, m) + 1

    def do_xfer(self, word):
        op = word['op']
        c = self.curve
        m = self.size(word['size'])
        offset = word['imm'] + word['off_w'] * c.host + word['off_q'] * c.key_q + \
            word['off_n'] * c.nonce_words
        host = m // 2
        if self.refuse_key and op in ('XFER_KEY_IN', 'XFER_KEY_OUT'):
            # The refused transfer is the last step and no end step follows, so the job takes one
            # cycle less than a program that ends after the transfer.
            self.cycles += xfer_cycles(op, m) + 1
            raise KeyRefused()
        if op in ('XFER_STAGE_IN', 'XFER_KEY_IN', 'XFER_ENTROPY_IN'):
            if op == 'XFER_STAGE_IN':
                values = [self.stage[offset + i] if offset + i < len(self.stage) else None
                          for i in range(host)]
                if None in values:
                    raise DatapathError('staging read past the operands')
            elif op == 'XFER_KEY_IN':
                values = [self.key.get(offset + i, 0) for i in range(host)]
            else:
                values = [self.entropy[offset + i] for i in range(host)]
            value = sum(v << (64 * i) for i, v in enumerate(values))
            if word['to_mod']:
                self.write('MOD', word['mod'] * self.M, m, value)
            else:
                reg = word['x']
                if asm.R0 <= reg <= asm.R2:
                    self.in_d[reg - asm.R0] = 0
                bank, addr, _ = self.locate(reg)
                self.write(bank, addr, m, value)
        else:
            bank, addr, _ = self.locate(word['x'])
            value = self.read(bank, addr, m)
            for i in range(host):
                part = (value >> (64 * i)) & ((1 << 64) - 1)
                if op == 'XFER_OUT':
                    self.out[offset + i] = part
                else:
                    self.key_writes[offset + i] = part
                    self.key[offset + i] = part
        self.cycles += xfer_cycles(op, m) + 1

    def do_loadc(self, word):
        c = self.curve
        value = getattr(c, word['cid'][3:].lower())
        if word['to_mod']:
            self.write('MOD', word['mod'] * self.M, c.m, value)
        else:
            bank, addr, _ = self.locate(word['d'])
            if word['d'] >= asm.R0:
                raise DatapathError('constant load into a result register')
            self.write(bank, addr, c.m, value)
        self.cycles += 6 * c.m

    def do_bit(self, word):
        def bit_of(reg):
            bank, addr, _ = self.locate(reg)
            value = self.read(bank, addr, (self.pos >> 5) + 1)
            return (value >> self.pos) & 1
        if word['op'] == 'B_CLAMP':
            self.bit = 1 if self.pos == 254 else 0 if self.pos < 3 else bit_of(word['x'])
        else:
            self.bit = bit_of(word['x'])
        if word['op'] == 'B_DIGIT':
            self.digit = self.bit | (bit_of(word['y']) << 1)
        self.cycles += BIT_CYCLES

    def do_set(self, word):
        c = self.curve
        op = word['op']
        if op == 'S_SEL':
            self.sel = word['imm']
        elif op == 'S_SEL_XOR_BIT':
            self.sel ^= self.bit
        elif op == 'S_SEL_BIT':
            self.sel = self.bit
        elif op == 'S_SEL_FLIP':
            self.sel ^= 1
        elif op == 'S_RETRY_EQUAL':
            self.retry |= self.equal
        elif op == 'S_FAULT_NOT_EQUAL':
            self.fault |= int(not self.equal and not self.retry)
        elif op == 'S_INV':
            self.inv = word['imm']
        elif op == 'S_POS_BLIND':
            self.pos = c.L + 63
        elif op == 'S_POS_ORDER':
            self.pos = c.L - 1
        elif op == 'S_POS_LADDER':
            self.pos = 254
        elif op == 'S_POS_INV':
            self.pos = (c.L if self.inv else c.bits) - 2
        else:
            raise DatapathError('unknown set ' + op)
        self.cycles += 1

    def condition(self, cond):
        c = self.curve
        if cond == 'J_ALWAYS':
            return True
        if cond == 'J_NEXT_BIT':
            if self.pos != 0:
                self.pos -= 1
                return True
            return False
        return {'J_EQUAL': self.equal, 'J_NOT_EQUAL': not self.equal,
                'J_NOT_LESS': not self.less, 'J_BIT_ZERO': self.bit == 0,
                'J_DIGIT_ZERO': self.digit == 0, 'J_HELD': self.fault or self.retry,
                'J_NOT_P521': c.name != 'P521', 'J_X25519': c.name == 'X25519',
                'J_KEYGEN': self.keygen, 'J_NOT_KEYGEN': not self.keygen,
                'J_NO_QPAD': c.q_pad == 0}[cond]

    def run(self, entry):
        pc = self.prog.labels[entry]
        self.cycles = 0
        while True:
            word = self.prog.code[pc]
            kind = word['kind']
            self.steps[kind] = self.steps.get(kind, 0) + 1
            pc += 1
            if kind == 'K_MMUL':
                self.do_mmul(word)
            elif kind == 'K_ALU':
                self.do_alu(word)
            elif kind == 'K_XFER':
                self.do_xfer(word)
            elif kind == 'K_LOADC':
                self.do_loadc(word)
            elif kind == 'K_BIT':
                self.do_bit(word)
            elif kind == 'K_SET':
                self.do_set(word)
            elif kind == 'K_JUMP':
                self.cycles += 1
                if self.condition(word['op']):
                    pc = word['imm']
            elif kind == 'K_CALL':
                self.cycles += 1
                if len(self.stack) == 2:
                    raise DatapathError('call stack overflow')
                self.stack.append(pc)
                pc = word['imm']
            elif kind == 'K_RET':
                self.cycles += 1
                pc = self.stack.pop()
            elif kind == 'K_END':
                self.cycles += 1
                return self.finish(word['op'])

    def finish(self, code):
        if code == 'E_CHECKED':
            status = 'RETRY' if self.retry else 'FAULT' if self.fault else 'OK'
        else:
            status = {'E_VALID': 'OK', 'E_POINT_INVALID': 'POINT_INVALID',
                      'E_KEY_INVALID': 'KEY_INVALID', 'E_SIG_INVALID': 'SIG_INVALID',
                      'E_FAULT': 'FAULT', 'E_UNSUPPORTED': 'UNSUPPORTED'}[code]
        result = 1 if code == 'E_VALID' else 0
        return status, result


ENTRY = {'ECDSA_SIGN': 'ECDSA_SIGN', 'ECDSA_VERIFY': 'ECDSA_VERIFY', 'ECDH': 'ECDH',
         'X25519': 'X25519', 'ECC_IMPORT': 'ECC_IMPORT', 'KG_ECC_PUBLIC': 'KG_ECC_PUBLIC'}

_PROGRAM = None


def program():
    global _PROGRAM
    if _PROGRAM is None:
        _PROGRAM = asm.build()
    return _PROGRAM


def run(opcode, curve_name, stage=(), key=None, entropy=(), num_pe=8, max_m=128,
        refuse_key=False):
    curve = Curve(curve_name)
    machine = Machine(program(), curve, opcode, stage, key or {}, entropy, max_m, num_pe,
                      keygen=opcode == 'KG_ECC_PUBLIC', refuse_key=refuse_key)
    try:
        status, result = machine.run(ENTRY[opcode])
    except KeyRefused:
        status, result = 'KEY_SLOT', 0
    return dict(status=status, result=result, out=machine.out, key_writes=machine.key_writes,
                cycles=machine.cycles, steps=machine.steps)
