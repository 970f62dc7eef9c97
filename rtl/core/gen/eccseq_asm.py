#!/usr/bin/env python3
"""Assemble the ECC sequencer programs into the constant table of srg_eccseq_rom.sv.

The point formulas are written on named values, and a small allocator places them in the core
registers under the datapath rules (a product takes A from a result register and B from an
operand bank, the ALU reads two different RAMs and never writes an operand bank it reads).

Usage: eccseq_asm.py > rtl/core/srg_eccseq_rom.sv, then format with Verible (make ecc-rom).
"""
import random
import sys

# REGISTERS
# 0..23 bank A and 24..47 bank B, STRIDE words apart, 48..50 the result registers R0..R2.
# 51..53 name the verify table entry of the current digit. A18..A23 and B42..B47 are three
# swap pairs each, exchanged while the sequencer's select bit is set.
STRIDE = 20
R0, R1, R2 = 48, 49, 50
TX, TY, TZ = 51, 52, 53
NONE = 63
TABLE_BASE = 24
SWAP_A = (18, 21)
SWAP_B = (42, 45)


def bank_of(reg):
    if reg < 24:
        return 'A'
    if reg < 48 or reg in (TX, TY, TZ):
        return 'B'
    return 'R'


def A(i):
    return i


def B(i):
    return 24 + i


def reg_name(reg):
    if reg == NONE:
        return 'NONE'
    if reg < 24:
        return f'A{reg}'
    if reg < 48:
        return f'B{reg - 24}'
    if reg <= R2:
        return f'R{reg - R0}'
    return {TX: 'TX', TY: 'TY', TZ: 'TZ'}[reg]


# INSTRUCTIONS
# (kind, fields); the RTL decodes the same fields from the table.
class Program:
    def __init__(self):
        self.code = []
        self.labels = {}

    def label(self, name):
        assert name not in self.labels, name
        self.labels[name] = len(self.code)

    def emit(self, kind, **fields):
        fields.setdefault('op', 0)
        for key in ('x', 'y', 'd'):
            fields.setdefault(key, NONE)
        fields.setdefault('xw', 0)
        fields.setdefault('dw', 0)
        fields.setdefault('size', 'SZ_M')
        fields.setdefault('mod', 0)
        fields.setdefault('to_mod', 0)
        fields.setdefault('imm', 0)
        fields.setdefault('off_w', 0)
        fields.setdefault('off_q', 0)
        fields.setdefault('off_n', 0)
        fields.setdefault('cid', 'CC_P')
        fields.setdefault('csel', 'C_IMM')
        fields.setdefault('target', None)
        self.code.append(dict(kind=kind, **fields))

    # units
    def mul(self, a, b, d, mod=0):
        self.emit('K_MMUL', op='MMUL_MUL', x=a, y=b, d=d, mod=mod)

    def sqr(self, b, d, mod=0):
        self.emit('K_MMUL', op='MMUL_SQR', y=b, d=d, mod=mod)

    def qinit(self, mod=0):
        self.emit('K_MMUL', op='MMUL_QINIT', mod=mod)

    def alu(self, op, x=NONE, y=NONE, d=NONE, size='SZ_M', mod=0, imm=0, xw=0, dw=0,
            csel='C_IMM'):
        self.emit('K_ALU', op=op, x=x, y=y, d=d, size=size, mod=mod, imm=imm, xw=xw, dw=dw,
                  csel=csel)

    def xfer(self, op, reg=NONE, size='SZ_H2', imm=0, off_w=0, off_q=0, off_n=0, to_mod=0,
             mod=0):
        self.emit('K_XFER', op=op, x=reg, size=size, imm=imm, off_w=off_w, off_q=off_q,
                  off_n=off_n, to_mod=to_mod, mod=mod)

    def loadc(self, cid, d=NONE, to_mod=0, mod=0):
        self.emit('K_LOADC', cid=cid, d=d, to_mod=to_mod, mod=mod)

    # control
    def bit(self, x, y=NONE, mode='B_PLAIN'):
        self.emit('K_BIT', op=mode, x=x, y=y)

    def setr(self, what, imm=0):
        self.emit('K_SET', op=what, imm=imm)

    def jump(self, cond, target):
        self.emit('K_JUMP', op=cond, target=target)

    def call(self, target):
        self.emit('K_CALL', target=target)

    def ret(self):
        self.emit('K_RET')

    def end(self, code):
        self.emit('K_END', op=code)

    def resolve(self):
        for word in self.code:
            if word['target'] is not None:
                word['imm'] = self.labels[word['target']]


# FORMULA ALLOCATOR
class Allocator:
    """Places one straight-line formula. inputs and outputs map names to registers, pool lists
    free registers for intermediate values."""

    def __init__(self, prog, ops, inputs, outputs, pool, mod=0, rng=None):
        self.prog = prog
        self.mod = mod
        self.rng = rng
        self.pool = list(pool)
        self.outputs = dict(outputs)
        # single assignment names
        version = {name: 0 for name in inputs}
        self.ops = []
        for op in ops:
            kind, dst, *srcs = op
            srcs = [f'{s}#{version[s]}' for s in srcs]
            version[dst] = version.get(dst, -1) + 1
            self.ops.append((kind, f'{dst}#{version[dst]}', *srcs))
        self.final = {f'{name}#{version[name]}': reg for name, reg in outputs.items()}
        self.last_use = {}
        for index, (_, _, *srcs) in enumerate(self.ops):
            for s in srcs:
                self.last_use[s] = index
        for name in self.final:
            self.last_use[name] = len(self.ops)
        self.home = {}
        self.valid_home = set()
        self.cache = {}  # var -> R register
        self.dirty = set()
        self.owner = {}  # register -> var
        self.slots = {R0: None, R1: None, R2: None}
        self.age = {R0: 0, R1: 0, R2: 0}
        self.clock = 0
        self.now = 0
        for name, reg in inputs.items():
            var = f'{name}#0'
            self.home[var] = reg
            self.valid_home.add(var)
            self.owner[reg] = var
            self.last_use.setdefault(var, -1)

    def live(self, var, after=None):
        point = self.now if after is None else after
        return var is not None and self.last_use.get(var, -1) >= point

    def free_register(self, reg):
        owner = self.owner.get(reg)
        return owner is None or not self.live(owner)

    def new_home(self, var, avoid=()):
        want = self.final.get(var)
        if want is not None and self.free_register(want) and bank_of(want) not in avoid:
            return want
        choices = [r for r in self.pool if self.free_register(r) and bank_of(r) not in avoid]
        assert choices, 'allocator ran out of registers'
        if self.rng:
            return self.rng.choice(choices[:3])
        return choices[0]

    def touch(self, r):
        self.clock += 1
        self.age[r] = self.clock

    def get_r(self, exclude=()):
        free = [r for r in self.slots if r not in exclude and
                (self.slots[r] is None or not self.live(self.slots[r]))]
        if not free:
            victims = [r for r in self.slots if r not in exclude]
            victim = min(victims, key=lambda r: self.age[r])
            self.write_back(self.slots[victim])
            free = [victim]
        r = free[0]
        old = self.slots[r]
        if old is not None:
            self.cache.pop(old, None)
            self.dirty.discard(old)
        self.slots[r] = None
        return r

    def write_back(self, var, avoid=()):
        """Gives var a valid home in bank A or B."""
        if var in self.valid_home:
            return self.home[var]
        r = self.cache[var]
        reg = self.new_home(var, avoid)
        self.prog.alu('ALU_COPY', x=r, d=reg, mod=self.mod)
        self.set_home(var, reg)
        self.dirty.discard(var)
        return reg

    def set_home(self, var, reg):
        self.home[var] = reg
        self.valid_home.add(var)
        self.owner[reg] = var

    def in_r(self, var, exclude=()):
        if var in self.cache:
            self.touch(self.cache[var])
            return self.cache[var]
        r = self.get_r(exclude)
        self.prog.alu('ALU_COPY', x=self.home[var], d=r, mod=self.mod)
        self.place_r(var, r, dirty=False)
        return r

    def place_r(self, var, r, dirty):
        self.slots[r] = var
        self.cache[var] = r
        self.touch(r)
        if dirty:
            self.dirty.add(var)

    def define_r(self, var, r):
        self.place_r(var, r, dirty=True)

    def run(self):
        for index, op in enumerate(self.ops):
            self.now = index
            kind, dst, *srcs = op
            if kind == 'mul' and srcs[0] == srcs[1]:
                kind, srcs = 'sqr', srcs[:1]
            if kind == 'add' and srcs[0] == srcs[1]:
                kind, srcs = 'dbl', srcs[:1]
            getattr(self, 'op_' + kind)(dst, *srcs)
        self.now = len(self.ops)
        self.finish()

    def op_mul(self, dst, a, b):
        if b in self.cache and a not in self.cache:
            a, b = b, a
        elif a not in self.cache and b not in self.cache and self.rng and self.rng.random() < 0.5:
            a, b = b, a
        ra = self.in_r(a)
        rb = self.write_back(b)
        rd = self.get_r(exclude=(ra,))
        self.prog.mul(ra, rb, rd, mod=self.mod)
        self.define_r(dst, rd)

    def op_sqr(self, dst, a):
        src = self.cache.get(a)
        if src is None:
            src = self.home[a]
        else:
            self.touch(src)
        rd = self.get_r(exclude=(src,))
        self.prog.sqr(src, rd, mod=self.mod)
        self.define_r(dst, rd)

    def place_alu_result(self, dst, read_banks, read_regs):
        """Destination of an ALU result: an operand bank it does not read, else a result
        register."""
        want_r = self.rng.random() < 0.3 if self.rng else False
        if not want_r:
            avoid = set(read_banks)
            try:
                reg = self.new_home(dst, avoid=avoid | {'R'})
                return reg, False
            except AssertionError:
                pass
        return self.get_r(exclude=read_regs), True

    def op_two(self, alu_op, dst, x, y):
        # at most one operand from a result register, since two of them may share a RAM
        if x in self.cache and y in self.cache:
            if y in self.valid_home:
                lx, ly = self.cache[x], self.home[y]
            elif x in self.valid_home:
                lx, ly = self.home[x], self.cache[y]
            else:
                ly = self.write_back(y)
                lx = self.cache[x]
        elif x in self.cache:
            lx = self.cache[x]
            ly = self.write_back(y)
        elif y in self.cache:
            ly = self.cache[y]
            lx = self.write_back(x)
        else:
            lx, ly = self.home[x], self.home[y]
            if bank_of(lx) == bank_of(ly):
                if self.rng and self.rng.random() < 0.5:
                    ly = self.in_r(y)
                else:
                    lx = self.in_r(x)
        for loc in (lx, ly):
            if loc in self.slots:
                self.touch(loc)
        banks = {bank_of(lx), bank_of(ly)}
        reads = tuple(r for r in (lx, ly) if r in self.slots)
        dreg, is_r = self.place_alu_result(dst, banks, reads)
        self.prog.alu(alu_op, x=lx, y=ly, d=dreg, mod=self.mod)
        if is_r:
            self.define_r(dst, dreg)
        else:
            self.set_home(dst, dreg)

    def op_add(self, dst, x, y):
        self.op_two('ALU_MODADD', dst, x, y)

    def op_sub(self, dst, x, y):
        self.op_two('ALU_MODSUB', dst, x, y)

    def op_dbl(self, dst, x):
        lx = self.cache.get(x, self.home.get(x))
        if lx in self.slots:
            self.touch(lx)
        reads = (lx,) if lx in self.slots else ()
        dreg, is_r = self.place_alu_result(dst, {bank_of(lx)}, reads)
        self.prog.alu('ALU_MODDBL', x=lx, d=dreg, mod=self.mod)
        if is_r:
            self.define_r(dst, dreg)
        else:
            self.set_home(dst, dreg)

    def finish(self):
        # outputs land in their registers, values held elsewhere are moved last
        pending = dict(self.final)
        for var, reg in list(pending.items()):
            if var in self.valid_home and self.home[var] == reg:
                del pending[var]
        for var, reg in pending.items():
            if var in self.cache:
                self.prog.alu('ALU_COPY', x=self.cache[var], d=reg, mod=self.mod)
            elif bank_of(self.home[var]) != bank_of(reg):
                self.prog.alu('ALU_COPY', x=self.home[var], d=reg, mod=self.mod)
            else:
                r = self.get_r()
                self.prog.alu('ALU_COPY', x=self.home[var], d=r, mod=self.mod)
                self.prog.alu('ALU_COPY', x=r, d=reg, mod=self.mod)
                self.slots[r] = None


def place(prog, ops, inputs, outputs, pool, mod=0, tries=200, seed=1):
    """Places a formula, trying random tie-breaks and keeping the shortest sequence."""
    best = None
    rng = random.Random(seed)
    for attempt in range(tries):
        trial = Program()
        Allocator(trial, ops, inputs, outputs, pool, mod, rng if attempt else None).run()
        cost = sum(step_weight(word) for word in trial.code)
        if best is None or cost < best[0]:
            best = (cost, trial.code)
    prog.code.extend(best[1])


def step_weight(word):
    # product of P-256 as 42 cycles, an ALU step as m + 5 or 2 m + 5
    if word['kind'] == 'K_MMUL':
        return 42
    if word['op'] in ('ALU_MODADD', 'ALU_MODSUB', 'ALU_MODDBL'):
        return 21
    return 13


# POINT FORMULAS
# "Complete addition formulas for prime order elliptic curves", Renes, Costello and Batina,
# algorithm 4 (addition) and algorithm 6 (doubling), a = -3.
ADD_A3 = [
    ('mul', 't0', 'X1', 'X2'), ('mul', 't1', 'Y1', 'Y2'), ('mul', 't2', 'Z1', 'Z2'),
    ('add', 't3', 'X1', 'Y1'), ('add', 't4', 'X2', 'Y2'), ('mul', 't3', 't3', 't4'),
    ('add', 't4', 't0', 't1'), ('sub', 't3', 't3', 't4'), ('add', 't4', 'Y1', 'Z1'),
    ('add', 'X3', 'Y2', 'Z2'), ('mul', 't4', 't4', 'X3'), ('add', 'X3', 't1', 't2'),
    ('sub', 't4', 't4', 'X3'), ('add', 'X3', 'X1', 'Z1'), ('add', 'Y3', 'X2', 'Z2'),
    ('mul', 'X3', 'X3', 'Y3'), ('add', 'Y3', 't0', 't2'), ('sub', 'Y3', 'X3', 'Y3'),
    ('mul', 'Z3', 'b', 't2'), ('sub', 'X3', 'Y3', 'Z3'), ('add', 'Z3', 'X3', 'X3'),
    ('add', 'X3', 'X3', 'Z3'), ('sub', 'Z3', 't1', 'X3'), ('add', 'X3', 't1', 'X3'),
    ('mul', 'Y3', 'b', 'Y3'), ('add', 't1', 't2', 't2'), ('add', 't2', 't1', 't2'),
    ('sub', 'Y3', 'Y3', 't2'), ('sub', 'Y3', 'Y3', 't0'), ('add', 't1', 'Y3', 'Y3'),
    ('add', 'Y3', 't1', 'Y3'), ('add', 't1', 't0', 't0'), ('add', 't0', 't1', 't0'),
    ('sub', 't0', 't0', 't2'), ('mul', 't1', 't4', 'Y3'), ('mul', 't2', 't0', 'Y3'),
    ('mul', 'Y3', 'X3', 'Z3'), ('add', 'Y3', 'Y3', 't2'), ('mul', 'X3', 'X3', 't3'),
    ('sub', 'X3', 'X3', 't1'), ('mul', 'Z3', 't4', 'Z3'), ('mul', 't1', 't3', 't0'),
    ('add', 'Z3', 'Z3', 't1'),
]

DBL_A3 = [
    ('mul', 't0', 'X', 'X'), ('mul', 't1', 'Y', 'Y'), ('mul', 't2', 'Z', 'Z'),
    ('mul', 't3', 'X', 'Y'), ('add', 't3', 't3', 't3'), ('mul', 'Z3', 'X', 'Z'),
    ('add', 'Z3', 'Z3', 'Z3'), ('mul', 'Y3', 'b', 't2'), ('sub', 'Y3', 'Y3', 'Z3'),
    ('add', 'X3', 'Y3', 'Y3'), ('add', 'Y3', 'X3', 'Y3'), ('sub', 'X3', 't1', 'Y3'),
    ('add', 'Y3', 't1', 'Y3'), ('mul', 'Y3', 'X3', 'Y3'), ('mul', 'X3', 'X3', 't3'),
    ('add', 't3', 't2', 't2'), ('add', 't2', 't2', 't3'), ('mul', 'Z3', 'b', 'Z3'),
    ('sub', 'Z3', 'Z3', 't2'), ('sub', 'Z3', 'Z3', 't0'), ('add', 't3', 'Z3', 'Z3'),
    ('add', 'Z3', 'Z3', 't3'), ('add', 't3', 't0', 't0'), ('add', 't0', 't3', 't0'),
    ('sub', 't0', 't0', 't2'), ('mul', 't0', 't0', 'Z3'), ('add', 'Y3', 'Y3', 't0'),
    ('mul', 't0', 'Y', 'Z'), ('add', 't0', 't0', 't0'), ('mul', 'Z3', 't0', 'Z3'),
    ('sub', 'X3', 'X3', 'Z3'), ('mul', 'Z3', 't0', 't1'), ('add', 'Z3', 'Z3', 'Z3'),
    ('add', 'Z3', 'Z3', 'Z3'),
]

# RFC 7748 section 5 ladder step on (x2 : z2) and (x3 : z3), x1 the affine difference
LADDER = [
    ('add', 'A', 'x2', 'z2'), ('mul', 'AA', 'A', 'A'), ('sub', 'Bv', 'x2', 'z2'),
    ('mul', 'BB', 'Bv', 'Bv'), ('sub', 'E', 'AA', 'BB'), ('add', 'C', 'x3', 'z3'),
    ('sub', 'D', 'x3', 'z3'), ('mul', 'DA', 'D', 'A'), ('mul', 'CB', 'C', 'Bv'),
    ('add', 'x3', 'DA', 'CB'), ('mul', 'x3', 'x3', 'x3'), ('sub', 'z3', 'DA', 'CB'),
    ('mul', 'z3', 'z3', 'z3'), ('mul', 'z3', 'x1', 'z3'), ('mul', 'x2', 'AA', 'BB'),
    ('mul', 'T', 'a24', 'E'), ('add', 'T', 'AA', 'T'), ('mul', 'z2', 'E', 'T'),
]

# REGISTER PLAN
K_B = A(0)       # b, Montgomery form
K_ONE = A(1)     # plain 1
K_ONEM = A(2)    # 1 in Montgomery form, also Z of the base point
K_R2 = B(9)      # R^2 mod the modulus in use
K_P = B(10)      # p as a register, for range compares
K_ZERO = B(11)   # never written
PX, PY, PZ = A(3), B(12), K_ONEM
CX, CY, CZ = A(18), B(18), A(19)
OX, OY, OZ = A(21), B(21), A(22)
LX2, LZ2, LX3, LZ3 = A(18), B(18), A(21), B(21)
LX1, LA24 = A(3), B(12)
SCALAR = B(14)       # read bit by bit, up to 20 words
SCALAR2 = A(5)       # u2 of the verify
EXPONENT = A(6)      # p - 2 or n - 2
WORK = [A(7), A(8), B(13)]
KEEP = [A(4), A(15), A(16), A(17)]   # values kept across calls
POOL = [A(9), B(15), A(10), B(16), A(11), B(17), A(12), A(13), A(14)]
# verify table entries 1 (G), 2 (Q) and 3 (G + Q) at B0..B8, free for other jobs
TABLE = [B(i) for i in range(9)]

HOST_OFFSETS = dict(M='m')


def formula_add(prog, out, second):
    place(prog, ADD_A3, dict(X1=CX, Y1=CY, Z1=CZ, X2=second[0], Y2=second[1], Z2=second[2],
                             b=K_B), dict(X3=out[0], Y3=out[1], Z3=out[2]), POOL)


def formula_dbl(prog, out):
    place(prog, DBL_A3, dict(X=CX, Y=CY, Z=CZ, b=K_B),
          dict(X3=out[0], Y3=out[1], Z3=out[2]), POOL)


def formula_ladder(prog):
    place(prog, LADDER, dict(x2=LX2, z2=LZ2, x3=LX3, z3=LZ3, x1=LX1, a24=LA24),
          dict(x2=LX2, z2=LZ2, x3=LX3, z3=LZ3), POOL)


def move(prog, src, dst, mod=0):
    if bank_of(src) != bank_of(dst) or bank_of(src) == 'R':
        prog.alu('ALU_COPY', x=src, d=dst, mod=mod)
    else:
        prog.alu('ALU_COPY', x=src, d=R0, mod=mod)
        prog.alu('ALU_COPY', x=R0, d=dst, mod=mod)


def mask_word(prog, reg, word):
    """Keeps bits 0 to 8 of word `word` of reg and clears the word above, for the P-521 lengths
    (521 and 585 bits) that end 9 bits into a word."""
    scratch = WORK[2] if bank_of(reg) == 'A' else KEEP[0]
    prog.alu('ALU_CONST', d=scratch, size='SZ_ONE', imm=1 << 23)
    prog.alu('ALU_LMUL', x=reg, xw=word, y=scratch, d=R1, size='SZ_ONE')
    prog.alu('ALU_CONST', d=scratch, size='SZ_ONE', imm=1 << 9)
    prog.alu('ALU_LMUL', x=R1, y=scratch, d=R2, size='SZ_ONE')
    prog.alu('ALU_COPY', x=R2, xw=1, d=reg, dw=word, size='SZ_ONE')
    prog.alu('ALU_ZERO', d=reg, dw=word + 1, size='SZ_ONE')


def clear_top(prog, reg, bits):
    """Clears the top `bits` bits of word 7 of reg."""
    scratch = WORK[2] if bank_of(reg) == 'A' else KEEP[0]
    prog.alu('ALU_CONST', d=scratch, size='SZ_ONE', imm=1 << bits)
    prog.alu('ALU_LMUL', x=reg, xw=7, y=scratch, d=R1, size='SZ_ONE')
    source = R1
    for _ in range(bits):
        target = R2 if source == R1 else R1
        prog.alu('ALU_SHR', x=source, d=target, size='SZ_ONE')
        source = target
    prog.alu('ALU_COPY', x=source, d=reg, dw=7, size='SZ_ONE')


def clamp(prog, reg):
    """RFC 7748 clamping in place: bits 0 to 2 and 255 cleared, bit 254 set."""
    scratch = WORK[2] if bank_of(reg) == 'A' else KEEP[0]
    clear_top(prog, reg, 2)
    prog.alu('ALU_CONST', d=scratch, size='SZ_ONE', imm=1 << 30)
    prog.alu('ALU_LADD', x=reg, xw=7, y=scratch, d=R1, size='SZ_ONE')
    prog.alu('ALU_COPY', x=R1, d=reg, dw=7, size='SZ_ONE')
    prog.alu('ALU_SHR', x=reg, d=R1, size='SZ_ONE')
    prog.alu('ALU_SHR', x=R1, d=R2, size='SZ_ONE')
    prog.alu('ALU_SHR', x=R2, d=R1, size='SZ_ONE')
    prog.alu('ALU_CONST', d=scratch, size='SZ_ONE', imm=8)
    prog.alu('ALU_LMUL', x=R1, y=scratch, d=R2, size='SZ_ONE')
    prog.alu('ALU_COPY', x=R2, d=reg, size='SZ_ONE')


def blind(prog, source, entropy_imm=0, entropy_nonce=0):
    """SCALAR = source + t n with t one entropy word, source in bank A and below n."""
    prog.alu('ALU_ZERO', d=source, dw='M', size='SZ_TWO')
    prog.alu('ALU_ZERO', d=WORK[1], size='SZ_BL')
    prog.xfer('XFER_ENTROPY_IN', WORK[1], size='SZ_TWO', imm=entropy_imm, off_n=entropy_nonce)
    prog.loadc('CC_N', d=WORK[2])
    prog.alu('ALU_LMUL', x=WORK[1], y=WORK[2], d=R0)
    prog.alu('ALU_LADD', x=R0, y=source, d=SCALAR, size='SZ_BL')


def to_plain(prog, src_r, dst, mod=0):
    """dst = canonical value of the Montgomery form in result register src_r."""
    other = R1 if src_r != R1 else R2
    prog.mul(src_r, K_ONE, other, mod=mod)
    prog.alu('ALU_COPY', x=other, d=dst, mod=mod)


# PROGRAMS
def build():
    prog = Program()

    # ENTRY POINTS
    prog.label('ECDSA_SIGN')
    prog.call('SETUP')
    prog.jump('J_ALWAYS', 'SIGN')
    prog.label('ECDSA_VERIFY')
    prog.call('SETUP')
    prog.jump('J_ALWAYS', 'VERIFY')
    prog.label('ECDH')
    prog.call('SETUP')
    prog.jump('J_ALWAYS', 'ECDH_RUN')
    prog.label('ECC_IMPORT')
    prog.jump('J_X25519', 'X_IMPORT')
    prog.call('SETUP')
    prog.xfer('XFER_STAGE_IN', KEEP[0])
    prog.jump('J_ALWAYS', 'PUBLIC')
    prog.label('KG_ECC_PUBLIC')
    prog.jump('J_X25519', 'X_KEYGEN')
    prog.call('SETUP')
    prog.xfer('XFER_KEY_IN', KEEP[0], imm=8)
    prog.jump('J_ALWAYS', 'PUBLIC')
    prog.label('X25519')
    prog.call('X_SETUP')
    prog.jump('J_ALWAYS', 'X_RUN')
    prog.label('UNSUPPORTED')
    prog.end('E_UNSUPPORTED')

    # CURVE SETUP
    # p in modulus slot 0, n in slot 1, and the constants of p
    # The words above m of these registers are compared or transferred, and the RAMs hold
    # anything after power-up, so they are zeroed over a whole coordinate first.
    prog.label('SETUP')
    prog.loadc('CC_P', to_mod=1, mod=0)
    prog.qinit(mod=0)
    prog.loadc('CC_N', to_mod=1, mod=1)
    prog.qinit(mod=1)
    for reg in (K_ZERO, K_P, WORK[0], WORK[1], TABLE[1], TABLE[2]):
        prog.alu('ALU_ZERO', d=reg, size='SZ_H2')
    prog.loadc('CC_P', d=K_P)
    prog.loadc('CC_R2P', d=K_R2)
    prog.alu('ALU_CONST', d=K_ONE, imm=1)
    prog.alu('ALU_COPY', x=K_R2, d=R0)
    prog.mul(R0, K_ONE, R1)
    prog.alu('ALU_COPY', x=R1, d=K_ONEM)
    prog.loadc('CC_B', d=WORK[2])
    prog.mul(R0, WORK[2], R1)
    prog.alu('ALU_COPY', x=R1, d=K_B)
    prog.ret()

    # POINT CHECK
    # x in WORK[0] and y in WORK[1], plain. Sets equal when both lie below p and y^2 =
    # x^3 - 3 x + b, and leaves the point in Montgomery form in PX, PY (PZ is 1).
    prog.label('CHECK')
    prog.alu('ALU_CMP', x=WORK[0], y=K_P, size='SZ_H2')
    prog.jump('J_NOT_LESS', 'CHECK_OUT')
    prog.alu('ALU_CMP', x=WORK[1], y=K_P, size='SZ_H2')
    prog.jump('J_NOT_LESS', 'CHECK_OUT')
    prog.alu('ALU_COPY', x=K_R2, d=R0)
    prog.mul(R0, WORK[0], R1)
    prog.alu('ALU_COPY', x=R1, d=PX)
    prog.mul(R0, WORK[1], R1)
    prog.alu('ALU_COPY', x=R1, d=PY)
    prog.alu('ALU_CONST', d=POOL[0], imm=3)
    prog.mul(R0, POOL[0], R2)
    prog.alu('ALU_COPY', x=R2, d=WORK[2])
    prog.sqr(PY, R2)
    prog.alu('ALU_COPY', x=PX, d=R0)
    prog.sqr(R0, R1)
    prog.alu('ALU_MODSUB', x=R1, y=WORK[2], d=POOL[0])
    prog.mul(R0, POOL[0], R1)
    prog.alu('ALU_MODADD', x=R1, y=K_B, d=WORK[2])
    prog.alu('ALU_CMP', x=R2, y=WORK[2])
    prog.ret()
    prog.label('CHECK_OUT')
    prog.alu('ALU_CMP', x=K_ONE, y=K_ZERO)
    prog.ret()

    # FERMAT INVERSION
    # x^e for x in Montgomery form in R2 and the public exponent e in EXPONENT, from the bit
    # below its top bit. The modulus is the one named by S_INV.
    prog.label('INVERT')
    prog.alu('ALU_COPY', x=R2, d=WORK[2], mod=2)
    prog.setr('S_POS_INV')
    prog.label('INVERT_BIT')
    prog.sqr(R2, R1, mod=2)
    prog.bit(EXPONENT)
    prog.jump('J_BIT_ZERO', 'INVERT_ZERO')
    prog.mul(R1, WORK[2], R2, mod=2)
    prog.jump('J_NEXT_BIT', 'INVERT_BIT')
    prog.ret()
    prog.label('INVERT_ZERO')
    prog.alu('ALU_COPY', x=R1, d=R2, mod=2)
    prog.jump('J_NEXT_BIT', 'INVERT_BIT')
    prog.ret()

    # SCALAR MULTIPLICATION
    # Double and add always over the blinded length. The doubled point stays current, the sum
    # goes to the other slot, and the scalar bit moves the select onto the sum.
    prog.label('SMUL')
    prog.setr('S_SEL', 0)
    prog.alu('ALU_ZERO', d=CX)
    prog.alu('ALU_ZERO', d=CZ)
    prog.alu('ALU_COPY', x=K_ONEM, d=CY)
    prog.setr('S_POS_BLIND')
    prog.label('SMUL_BIT')
    formula_dbl(prog, (CX, CY, CZ))
    formula_add(prog, (OX, OY, OZ), (PX, PY, PZ))
    prog.bit(SCALAR)
    prog.setr('S_SEL_XOR_BIT')
    prog.jump('J_NEXT_BIT', 'SMUL_BIT')
    prog.ret()

    # AFFINE RESULT
    # The current point to plain affine x in WORK[0] and y in WORK[1], then the point check.
    # The point at infinity has Z = 0 and comes out as (0, 0), which the check refuses.
    prog.label('AFFINE')
    prog.setr('S_INV', 0)
    prog.alu('ALU_COPY', x=CZ, d=R2)
    prog.loadc('CC_PM2', d=EXPONENT)
    prog.call('INVERT')
    prog.alu('ALU_COPY', x=R2, d=WORK[2])
    prog.alu('ALU_COPY', x=CX, d=R0)
    prog.mul(R0, WORK[2], R1)
    to_plain(prog, R1, WORK[0])
    prog.alu('ALU_COPY', x=CY, d=R0)
    prog.mul(R0, WORK[2], R1)
    to_plain(prog, R1, WORK[1])
    prog.jump('J_ALWAYS', 'CHECK')

    # ECDSA_SIGN
    # k = E mod n as E_lo R + E_hi R^2 in Montgomery form, E the masked nonce words. B0 keeps
    # k, B1 r, B2 s, B3 e + r d.
    prog.label('SIGN')
    prog.xfer('XFER_ENTROPY_IN', POOL[0], size='SZ_E')
    prog.jump('J_NOT_P521', 'SIGN_NONCE')
    mask_word(prog, POOL[0], 18)
    prog.label('SIGN_NONCE')
    prog.loadc('CC_R2N', d=K_R2)
    prog.alu('ALU_COPY', x=K_R2, d=R0, mod=1)
    prog.mul(R0, POOL[0], R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=WORK[0], mod=1)
    prog.alu('ALU_ZERO', d=WORK[2])
    prog.alu('ALU_COPY', x=POOL[0], xw='M', d=WORK[2], size='SZ_HI')
    prog.mul(R0, WORK[2], R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=WORK[2], mod=1)
    prog.mul(R0, WORK[2], R2, mod=1)
    prog.alu('ALU_MODADD', x=R2, y=WORK[0], d=WORK[2], mod=1)
    prog.alu('ALU_COPY', x=WORK[2], d=R0, mod=1)
    prog.mul(R0, K_ONE, R1, mod=1)
    prog.alu('ALU_CMP', x=R1, y=K_ZERO, mod=1)
    prog.setr('S_RETRY_EQUAL')
    prog.alu('ALU_COPY', x=R1, d=TABLE[0], mod=1)
    prog.alu('ALU_COPY', x=R1, d=WORK[0], mod=1)
    blind(prog, WORK[0], entropy_nonce=1)
    prog.loadc('CC_R2P', d=K_R2)
    prog.loadc('CC_GX', d=WORK[0])
    prog.loadc('CC_GY', d=WORK[1])
    prog.call('CHECK')
    prog.call('SMUL')
    prog.call('AFFINE')
    prog.setr('S_FAULT_NOT_EQUAL')
    # r = x mod n
    prog.loadc('CC_R2N', d=K_R2)
    prog.alu('ALU_COPY', x=K_R2, d=R0, mod=1)
    prog.mul(R0, WORK[0], R1, mod=1)
    prog.mul(R1, K_ONE, R2, mod=1)
    prog.alu('ALU_CMP', x=R2, y=K_ZERO, mod=1)
    prog.setr('S_RETRY_EQUAL')
    prog.alu('ALU_COPY', x=R2, d=TABLE[1], mod=1)
    # s = k^-1 (e + r d) mod n
    prog.xfer('XFER_STAGE_IN', TABLE[4])
    prog.jump('J_NOT_P521', 'SIGN_HASH')
    mask_word(prog, TABLE[4], 16)
    prog.label('SIGN_HASH')
    prog.xfer('XFER_KEY_IN', TABLE[5], imm=8)
    prog.mul(R0, TABLE[4], R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=WORK[0], mod=1)
    prog.mul(R0, TABLE[1], R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=WORK[1], mod=1)
    prog.mul(R0, TABLE[5], R1, mod=1)
    prog.mul(R1, WORK[1], R2, mod=1)
    prog.alu('ALU_MODADD', x=R2, y=WORK[0], d=TABLE[3], mod=1)
    prog.mul(R0, TABLE[0], R2, mod=1)
    prog.setr('S_INV', 1)
    prog.loadc('CC_NM2', d=EXPONENT)
    prog.call('INVERT')
    prog.mul(R2, TABLE[3], R1, mod=1)
    prog.mul(R1, K_ONE, R0, mod=1)
    prog.alu('ALU_CMP', x=R0, y=K_ZERO, mod=1)
    prog.setr('S_RETRY_EQUAL')
    prog.alu('ALU_COPY', x=R0, d=TABLE[2], mod=1)
    prog.jump('J_HELD', 'SIGN_HOLD')
    prog.xfer('XFER_OUT', TABLE[1])
    prog.xfer('XFER_OUT', TABLE[2], off_w=1)
    prog.end('E_CHECKED')
    # A copy of the same length stands in for each result transfer, so a signature that ends
    # with RETRY or FAULT takes the cycles of one that succeeds.
    prog.label('SIGN_HOLD')
    prog.alu('ALU_COPY', x=TABLE[1], d=R1, size='SZ_HOLD')
    prog.alu('ALU_COPY', x=TABLE[2], d=R1, size='SZ_HOLD')
    prog.end('E_CHECKED')

    # ECDH
    prog.label('ECDH_RUN')
    prog.xfer('XFER_STAGE_IN', WORK[0])
    prog.xfer('XFER_STAGE_IN', WORK[1], off_w=1)
    prog.call('CHECK')
    prog.jump('J_NOT_EQUAL', 'END_POINT')
    prog.xfer('XFER_KEY_IN', WORK[0], imm=8)
    blind(prog, WORK[0])
    prog.call('SMUL')
    prog.call('AFFINE')
    prog.setr('S_FAULT_NOT_EQUAL')
    prog.jump('J_HELD', 'END_CHECKED')
    prog.alu('ALU_ZERO', d=TABLE[4], size='SZ_H2')
    prog.alu('ALU_COPY', x=WORK[0], d=TABLE[4])
    prog.xfer('XFER_OUT', TABLE[4])
    prog.end('E_CHECKED')

    # PUBLIC KEY OF A P CURVE
    # d in KEEP[0] from staging or from the record. The scalar goes to the record first, then
    # the public point, then the header. Each field is followed by zeros from K_ZERO up to its
    # last slot, so no word of an earlier key stays in the record.
    prog.label('PUBLIC')
    prog.alu('ALU_CMP', x=KEEP[0], y=K_ZERO, size='SZ_H2')
    prog.jump('J_EQUAL', 'END_KEY')
    prog.alu('ALU_ZERO', d=WORK[2], size='SZ_H2')
    prog.loadc('CC_N', d=WORK[2])
    prog.alu('ALU_CMP', x=KEEP[0], y=WORK[2], size='SZ_H2')
    prog.jump('J_NOT_LESS', 'END_KEY')
    prog.loadc('CC_GX', d=WORK[0])
    prog.loadc('CC_GY', d=WORK[1])
    prog.call('CHECK')
    blind(prog, KEEP[0])
    prog.call('SMUL')
    prog.call('AFFINE')
    prog.setr('S_FAULT_NOT_EQUAL')
    prog.jump('J_HELD', 'END_CHECKED')
    prog.alu('ALU_ZERO', d=TABLE[4], size='SZ_H2')
    prog.alu('ALU_COPY', x=WORK[0], d=TABLE[4])
    prog.alu('ALU_ZERO', d=TABLE[5], size='SZ_H2')
    prog.alu('ALU_COPY', x=WORK[1], d=TABLE[5])
    prog.jump('J_KEYGEN', 'PUBLIC_POINT')
    prog.xfer('XFER_KEY_OUT', KEEP[0], imm=8)
    prog.xfer('XFER_KEY_OUT', K_ZERO, size='SZ_DPAD', imm=8, off_w=1)
    prog.label('PUBLIC_POINT')
    prog.xfer('XFER_KEY_OUT', TABLE[4], off_q=1)
    prog.xfer('XFER_KEY_OUT', TABLE[5], off_q=1, off_w=1)
    prog.jump('J_NO_QPAD', 'PUBLIC_PADDED')
    prog.xfer('XFER_KEY_OUT', K_ZERO, size='SZ_QPAD', off_q=1, off_w=2)
    prog.label('PUBLIC_PADDED')
    prog.jump('J_NOT_KEYGEN', 'HEADER')
    prog.xfer('XFER_OUT', TABLE[4])
    prog.xfer('XFER_OUT', TABLE[5], off_w=1)
    prog.label('HEADER')
    prog.alu('ALU_ZERO', d=WORK[2], size='SZ_SLOT')
    prog.alu('ALU_CONST', d=WORK[2], size='SZ_ONE', csel='C_HEADER')
    prog.alu('ALU_CONST', d=WORK[2], dw=2, size='SZ_ONE', csel='C_LENGTH')
    prog.xfer('XFER_KEY_OUT', WORK[2], size='SZ_SLOT')
    prog.end('E_CHECKED')

    # ECDSA_VERIFY
    # e, Q and (r, s) are staged back to back. KEEP holds e, r, s and w = s^-1 R.
    prog.label('VERIFY')
    prog.xfer('XFER_STAGE_IN', KEEP[1], off_w=3)
    prog.xfer('XFER_STAGE_IN', KEEP[2], off_w=4)
    prog.alu('ALU_ZERO', d=WORK[2], size='SZ_H2')
    prog.loadc('CC_N', d=WORK[2])
    for reg in (KEEP[1], KEEP[2]):
        prog.alu('ALU_CMP', x=reg, y=K_ZERO, size='SZ_H2')
        prog.jump('J_EQUAL', 'END_SIG')
        prog.alu('ALU_CMP', x=reg, y=WORK[2], size='SZ_H2')
        prog.jump('J_NOT_LESS', 'END_SIG')
    prog.xfer('XFER_STAGE_IN', WORK[0], off_w=1)
    prog.xfer('XFER_STAGE_IN', WORK[1], off_w=2)
    prog.call('CHECK')
    prog.jump('J_NOT_EQUAL', 'END_POINT')
    for index, reg in enumerate((PX, PY, PZ)):
        move(prog, reg, TABLE[3 + index])
    prog.loadc('CC_GX', d=WORK[0])
    prog.loadc('CC_GY', d=WORK[1])
    prog.call('CHECK')
    for index, reg in enumerate((PX, PY, PZ)):
        move(prog, reg, TABLE[index])
    for index, reg in enumerate((CX, CY, CZ)):
        move(prog, TABLE[index], reg)
    formula_add(prog, TABLE[6:9], TABLE[3:6])
    # u1 = e w and u2 = r w mod n
    prog.loadc('CC_R2N', d=K_R2)
    prog.alu('ALU_COPY', x=K_R2, d=R0, mod=1)
    prog.mul(R0, KEEP[2], R2, mod=1)
    prog.setr('S_INV', 1)
    prog.loadc('CC_NM2', d=EXPONENT)
    prog.call('INVERT')
    prog.alu('ALU_COPY', x=R2, d=KEEP[3], mod=1)
    prog.xfer('XFER_STAGE_IN', KEEP[0])
    prog.jump('J_NOT_P521', 'VERIFY_HASH')
    mask_word(prog, KEEP[0], 16)
    prog.label('VERIFY_HASH')
    prog.alu('ALU_COPY', x=K_R2, d=R0, mod=1)
    prog.mul(R0, KEEP[0], R1, mod=1)
    prog.mul(R1, KEEP[3], R2, mod=1)
    prog.mul(R2, K_ONE, R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=SCALAR, mod=1)
    prog.mul(R0, KEEP[1], R1, mod=1)
    prog.mul(R1, KEEP[3], R2, mod=1)
    prog.mul(R2, K_ONE, R1, mod=1)
    prog.alu('ALU_COPY', x=R1, d=SCALAR2, mod=1)
    # joint multiplication: a doubling, then the table entry of a nonzero digit, each result
    # written to the other slot, which becomes current
    prog.loadc('CC_R2P', d=K_R2)
    prog.setr('S_SEL', 0)
    prog.alu('ALU_ZERO', d=CX)
    prog.alu('ALU_ZERO', d=CZ)
    prog.alu('ALU_COPY', x=K_ONEM, d=CY)
    prog.setr('S_POS_ORDER')
    prog.label('VERIFY_BIT')
    formula_dbl(prog, (OX, OY, OZ))
    prog.setr('S_SEL_FLIP')
    prog.bit(SCALAR, SCALAR2, mode='B_DIGIT')
    prog.jump('J_DIGIT_ZERO', 'VERIFY_NEXT')
    formula_add(prog, (OX, OY, OZ), (TX, TY, TZ))
    prog.setr('S_SEL_FLIP')
    prog.label('VERIFY_NEXT')
    prog.jump('J_NEXT_BIT', 'VERIFY_BIT')
    prog.alu('ALU_CMP', x=CZ, y=K_ZERO)
    prog.jump('J_EQUAL', 'END_SIG')
    prog.call('AFFINE')
    prog.loadc('CC_R2N', d=K_R2)
    prog.alu('ALU_COPY', x=K_R2, d=R0, mod=1)
    prog.mul(R0, WORK[0], R1, mod=1)
    prog.mul(R1, K_ONE, R2, mod=1)
    prog.alu('ALU_CMP', x=R2, y=KEEP[1], mod=1)
    prog.jump('J_NOT_EQUAL', 'END_SIG')
    prog.end('E_VALID')

    # X25519
    prog.label('X_SETUP')
    prog.loadc('CC_P', to_mod=1, mod=0)
    prog.qinit(mod=0)
    prog.alu('ALU_ZERO', d=K_ZERO)
    prog.loadc('CC_R2P', d=K_R2)
    prog.alu('ALU_CONST', d=K_ONE, imm=1)
    prog.alu('ALU_COPY', x=K_R2, d=R0)
    prog.mul(R0, K_ONE, R1)
    prog.alu('ALU_COPY', x=R1, d=K_ONEM)
    prog.alu('ALU_CONST', d=WORK[0], imm=121665)
    prog.mul(R0, WORK[0], R1)
    prog.alu('ALU_COPY', x=R1, d=LA24)
    prog.ret()

    # u in WORK[0] as staged and the scalar in SCALAR. The ladder starts from (lambda u :
    # lambda) and leaves the plain u of the result in WORK[0], with equal set when it is zero.
    prog.label('LADDER')
    clear_top(prog, WORK[0], 1)
    prog.alu('ALU_COPY', x=K_R2, d=R0)
    prog.mul(R0, WORK[0], R1)
    prog.alu('ALU_COPY', x=R1, d=LX1)
    prog.xfer('XFER_ENTROPY_IN', WORK[1], size='SZ_H2')
    clear_top(prog, WORK[1], 2)
    prog.alu('ALU_SHR', x=WORK[1], d=R1, size='SZ_ONE')
    prog.alu('ALU_CONST', d=WORK[2], size='SZ_ONE', imm=2)
    prog.alu('ALU_LMUL', x=R1, y=WORK[2], d=R2, size='SZ_ONE')
    prog.alu('ALU_CONST', d=WORK[2], size='SZ_ONE', imm=1)
    prog.alu('ALU_LADD', x=R2, y=WORK[2], d=WORK[1], size='SZ_ONE')
    prog.alu('ALU_COPY', x=K_R2, d=R0)
    prog.mul(R0, WORK[1], R2)
    prog.alu('ALU_COPY', x=R2, d=LZ3)
    prog.mul(R2, LX1, R1)
    prog.alu('ALU_COPY', x=R1, d=LX3)
    move(prog, K_ONEM, LX2)
    prog.alu('ALU_ZERO', d=LZ2)
    prog.setr('S_POS_LADDER')
    prog.label('LADDER_BIT')
    prog.bit(SCALAR, mode='B_CLAMP')
    prog.setr('S_SEL_BIT')
    formula_ladder(prog)
    prog.jump('J_NEXT_BIT', 'LADDER_BIT')
    prog.setr('S_SEL', 0)
    prog.setr('S_INV', 0)
    prog.alu('ALU_COPY', x=LZ2, d=R2)
    prog.loadc('CC_PM2', d=EXPONENT)
    prog.call('INVERT')
    prog.mul(R2, LX2, R1)
    to_plain(prog, R1, WORK[0])
    prog.alu('ALU_CMP', x=WORK[0], y=K_ZERO)
    prog.ret()

    prog.label('X_RUN')
    prog.xfer('XFER_KEY_IN', SCALAR, imm=8)
    prog.xfer('XFER_STAGE_IN', WORK[0])
    prog.call('LADDER')
    prog.jump('J_EQUAL', 'END_POINT')
    prog.xfer('XFER_OUT', WORK[0])
    prog.end('E_CHECKED')

    # X25519 import and public key: the clamped scalar and the function at u = 9
    prog.label('X_IMPORT')
    prog.call('X_SETUP')
    prog.xfer('XFER_STAGE_IN', SCALAR)
    prog.jump('J_ALWAYS', 'X_PUBLIC')
    prog.label('X_KEYGEN')
    prog.call('X_SETUP')
    prog.xfer('XFER_KEY_IN', SCALAR, imm=8)
    prog.label('X_PUBLIC')
    clamp(prog, SCALAR)
    prog.alu('ALU_CONST', d=WORK[0], imm=9)
    prog.call('LADDER')
    prog.jump('J_EQUAL', 'END_FAULT')
    prog.jump('J_KEYGEN', 'X_PUBLIC_POINT')
    prog.xfer('XFER_KEY_OUT', SCALAR, imm=8)
    prog.xfer('XFER_KEY_OUT', K_ZERO, size='SZ_DPAD', imm=8, off_w=1)
    prog.label('X_PUBLIC_POINT')
    prog.xfer('XFER_KEY_OUT', WORK[0], off_q=1)
    prog.xfer('XFER_KEY_OUT', K_ZERO, size='SZ_QPAD', off_q=1, off_w=1)
    prog.jump('J_NOT_KEYGEN', 'HEADER')
    prog.xfer('XFER_OUT', WORK[0])
    prog.jump('J_ALWAYS', 'HEADER')

    # ENDS
    prog.label('END_CHECKED')
    prog.end('E_CHECKED')
    prog.label('END_POINT')
    prog.end('E_POINT_INVALID')
    prog.label('END_KEY')
    prog.end('E_KEY_INVALID')
    prog.label('END_SIG')
    prog.end('E_SIG_INVALID')
    prog.label('END_FAULT')
    prog.end('E_FAULT')

    prog.resolve()
    return prog


ENTRIES = [('OP_ECDSA_SIGN', 'ECDSA_SIGN'), ('OP_ECDSA_VERIFY', 'ECDSA_VERIFY'),
           ('OP_ECDH', 'ECDH'), ('OP_X25519', 'X25519'), ('OP_ECC_IMPORT', 'ECC_IMPORT'),
           ('OP_KG_ECC_PUBLIC', 'KG_ECC_PUBLIC')]


# TABLE
def field(value, prefix):
    if isinstance(value, str):
        for old, new in (('SZ_', 'EZ_'), ('J_', 'EJ_'), ('S_', 'ES_'), ('B_', 'EB_'),
                         ('E_', 'EE_'), ('C_', 'EC_')):
            if value.startswith(old) and prefix == old:
                return new + value[len(old):]
        return value
    return str(value)


def op_text(word):
    kind = word['kind']
    if kind == 'K_MMUL':
        return f"4'({word['op']})"
    if kind == 'K_ALU':
        return f"4'({word['op']})"
    if kind == 'K_XFER':
        return f"4'({word['op']})"
    if kind == 'K_BIT':
        return f"4'({field(word['op'], 'B_')})"
    if kind == 'K_SET':
        return f"4'({field(word['op'], 'S_')})"
    if kind == 'K_JUMP':
        return f"4'({field(word['op'], 'J_')})"
    if kind == 'K_END':
        return f"4'({field(word['op'], 'E_')})"
    return "4'd0"


def word_text(word, labels_at):
    xw, xm = (0, 1) if word['xw'] == 'M' else (word['xw'], 0)
    dw, dm = (0, 1) if word['dw'] == 'M' else (word['dw'], 0)
    imm = word['imm']
    imm_text = f"32'(PC_{word['target']})" if word['target'] else f"32'd{imm}"
    return ("'{kind: E" + word['kind'] + f", op: {op_text(word)}, x: 6'd{word['x']}, "
            f"y: 6'd{word['y']}, d: 6'd{word['d']}, xw: 5'd{xw}, xw_m: 1'b{xm}, "
            f"dw: 5'd{dw}, dw_m: 1'b{dm}, size: {field(word['size'], 'SZ_')}, "
            f"mod: 2'd{word['mod']}, to_mod: 1'b{word['to_mod']}, imm: {imm_text}, "
            f"off_w: 3'd{word['off_w']}, off_q: 1'b{word['off_q']}, "
            f"off_n: 1'b{word['off_n']}, cid: {word['cid']}, csel: {field(word['csel'], 'C_')}}}")


def describe(word):
    kind = word['kind'][2:].lower()
    parts = [kind, word['op'] if isinstance(word['op'], str) else '']
    for key in ('x', 'y', 'd'):
        if word[key] != NONE:
            parts.append(f"{key}={reg_name(word[key])}")
    if word['target']:
        parts.append(word['target'])
    return ' '.join(p for p in parts if p)


def emit(prog):
    labels_at = {}
    for name, pc in prog.labels.items():
        labels_at.setdefault(pc, []).append(name)
    out = ['// Program table of the ECC sequencer, generated by rtl/core/gen/eccseq_asm.py.',
           'module srg_eccseq_rom',
           '  import srg_pkg::*;',
           '  import srg_core_pkg::*;',
           '  import srg_ecc_curves_pkg::*;',
           '  import srg_eccseq_pkg::*;',
           '(',
           '    input  opcode_e opcode_i,',
           '    output epc_t    entry_o,',
           '    input  epc_t    pc_i,',
           '    output einst_t  word_o',
           ');',
           '',
           '  // ENTRY POINTS AND BRANCH TARGETS']
    for name, pc in sorted(prog.labels.items(), key=lambda item: (item[1], item[0])):
        out.append(f"  localparam epc_t PC_{name} = {EPC_BITS}'d{pc};")
    out += ['', '  always_comb begin', '    case (opcode_i)']
    for opcode, label in ENTRIES:
        out.append(f'      {opcode}: entry_o = PC_{label};')
    out += ['      default: entry_o = PC_UNSUPPORTED;', '    endcase', '  end', '',
            '  // PROGRAMS', '  always_comb begin', '    word_o = \'0;',
            '    word_o.kind = EK_END;', '    word_o.op = 4\'(EE_UNSUPPORTED);',
            '    case (pc_i)']
    for pc, word in enumerate(prog.code):
        for name in labels_at.get(pc, []):
            out.append(f'      // {name}')
        out.append(f"      {EPC_BITS}'d{pc}: word_o = {word_text(word, labels_at)};  // {describe(word)}")
    out += ['      default: ;', '    endcase', '  end', '', 'endmodule']
    return '\n'.join(out) + '\n'


EPC_BITS = 10

if __name__ == '__main__':
    sys.stdout.write(emit(build()))
