#!/usr/bin/env python3
"""Assemble the sequencer programs into the constant table of srg_expseq_rom.sv.

Usage: expseq_asm.py > rtl/core/srg_expseq_rom.sv, then format with Verible (make rom).
"""
import sys
from pathlib import Path

prog = []      # (label or None, comment, text)
labels = {}
key_writes = {}  # offset and held flag of each key write, by address

def lab(name):
    labels[name] = len(prog)

def emit(text, note=None):
    prog.append((text, note))

def b(v): return "1'b1" if v else "1'b0"

def mmul(op, a='RG_NONE', bb='RG_NONE', d='RG_NONE', size='SZ_M', mod=0, swap=1):
    emit(f"op_mmul({op}, {a}, {bb}, {d}, {size}, {b(mod)}, {b(swap)})")

def alu(op, x='RG_NONE', y='RG_NONE', d='RG_NONE', size='SZ_M', mod=0, swap=0, const=0):
    emit(f"op_alu({op}, {x}, {y}, {d}, {size}, {b(mod)}, {b(swap)}, 8'd{const})")

# A held transfer runs even when an abort is pending at its boundary. It is the second write of
# an update to a valid record, which must not stop between its writes.
def xfer(op, r='RG_NONE', size='SZ_M', to_mod=0, mod=0, off=(0, 0, 0, 0, 0, 0), blob=0, blob_second=0,
         held=0):
    imm, w, e, h, hs, f = off
    text = f"op_xfer({op}, {r}, {size}, {b(to_mod)}, {b(mod)}, 8'd{imm}, 2'd{w}, {b(e)}, 4'd{h}, 2'd{hs}, 2'd{f}, 3'd{blob}, {b(blob_second)})"
    if op == 'XFER_KEY_OUT':
        key_writes[len(prog)] = (off, held)
    emit(f"op_held({text})" if held else text)

def const(d, size, source):
    emit(f"op_const({d}, {size}, {source})")

def check(mode, reg, size):
    emit(f"op_check({mode}, {reg}, {size})")

def jump(cond, target):
    emit(("jump", cond, target))

def call(target):
    emit(("call", target))

def ret():
    emit("op_ret()")

def setr(what, imm=0, x='RG_NONE'):
    emit(f"op_set({what}, {x}, 8'd{imm})")

def digit(mode, width, reg_size):
    emit(f"op_digit({mode}, 8'd{width}, {reg_size})")

def scan(reg, mode='SC_ZEROS'):
    emit(f"op_scan({mode}, {reg})")

def flag(which):
    emit(f"op_flag({which})")

def end(code):
    emit(f"op_end({code})")

TAIL_BITS = 64  # Miller-Rabin bits taken one at a time


def koff(a=1, h=0, hs=0, f=0):
    return (8 * a, 0, 0, h, hs, f)

# RSA_MODEXP
lab('MODEXP')
jump('J_NOT_PUBLIC', 'END_BAD_FIELD')
jump('J_LONG_EXP', 'END_BAD_SIZE')
xfer('XFER_STAGE_IN', size='SZ_M', to_mod=1, off=(0, 1, 1, 0, 0, 0))
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_STAGE_IN', 'RG_B7', 'SZ_M', off=(0, 1, 1, 0, 0, 0))
xfer('XFER_STAGE_IN', 'RG_SLOT0', 'SZ_E', off=(0, 1, 0, 0, 0, 0))
xfer('XFER_STAGE_IN', 'RG_SLOT1', 'SZ_M')
alu('ALU_ZERO', d='RG_A7')
alu('ALU_LSUB', 'RG_A7', 'RG_B7', 'RG_R2')
alu('ALU_CMP', 'RG_R2', 'RG_B7')
jump('J_NOT_LESS', 'MODEXP_SHORT')
lab('MODEXP_SQUARE_R')
call('SQUARE_R')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 0)
jump('J_TABLE_DONE', 'MODEXP_RUN')
lab('MODEXP_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'MODEXP_TABLE')
lab('MODEXP_RUN')
alu('ALU_COPY', 'RG_R2', d='RG_ACC')
setr('S_EXP_REG', x='RG_SLOT0')
setr('S_POS_EXP')
jump('J_POS_ZERO', 'MODEXP_LEAVE')
lab('MODEXP_DIGIT')
digit('DG_FIXED', 0, 'SZ_M')
lab('MODEXP_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_LOOP', 'MODEXP_SQUARE')
jump('J_DIGIT_ZERO', 'MODEXP_NEXT')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
lab('MODEXP_NEXT')
jump('J_POS_NZ', 'MODEXP_DIGIT')
lab('MODEXP_LEAVE')
alu('ALU_CONST', d='RG_SLOT1', const=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
xfer('XFER_OUT', 'RG_ACC', 'SZ_M')
end('E_OK')
# A modulus of 2^(32m - 1) or less: R mod N = 2^(32m) mod N is built in Montgomery form over the
# words the modulus fills, starting from its top bit.
lab('MODEXP_SHORT')
scan('RG_B7', 'SC_LENGTH')
setr('S_WORDS', 2)
alu('ALU_ZERO', d='RG_B6')
const('RG_B6_TOP', 'SZ_ONE', 'C_TOP')
alu('ALU_COPY', 'RG_B6', d='RG_ACC')
setr('S_COUNT_FILL')
lab('MODEXP_FILL')
alu('ALU_MODDBL', 'RG_ACC', d='RG_TMP', swap=1)
jump('J_LOOP', 'MODEXP_FILL')
alu('ALU_MODDBL', 'RG_ACC', d='RG_TMP', swap=1)
alu('ALU_COPY', 'RG_ACC', d='RG_B6')
const('RG_A6', 'SZ_ONE', 'C_BITS')
setr('S_EXP_REG', x='RG_A6')
setr('S_POS_HALF', 1)
lab('MODEXP_POWER')
digit('DG_FIXED', 1, 'SZ_M')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_DIGIT_ZERO', 'MODEXP_POWER_NEXT')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP')
lab('MODEXP_POWER_NEXT')
jump('J_POS_NZ', 'MODEXP_POWER')
alu('ALU_CONST', d='RG_B6', const=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_A7')
setr('S_WORDS', 0)
alu('ALU_COPY', 'RG_A7', d='RG_R2')
jump('J_ALWAYS', 'MODEXP_SQUARE_R')

# RSA_MR_ROUND
lab('WITNESS')
xfer('XFER_STAGE_IN', size='SZ_M', to_mod=1)
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_STAGE_IN', 'RG_R1', 'SZ_M')
xfer('XFER_STAGE_IN', 'RG_A2', 'SZ_M', off=(0, 1, 0, 0, 0, 0))
call('ROUND')
end('E_WITNESS')

# RSA_CRT_SIGN
N_OFF = koff(h=5, f=1)
OWN_P = koff(hs=1)
OWN_RE = koff(h=7, hs=2, f=2)
OWN_RINV = koff(h=8, hs=2, f=2)
OWN_R2 = koff(h=5, hs=1, f=2)
OWN_D = koff(h=2, hs=1)
lab('SIGN')
jump('J_NOT_HALF', 'END_BAD_FIELD')
# N goes to R2, which the R^2 field overwrites before use. R1 takes the r^-1 square at h words,
# and the word above them is written back as padding when h is odd.
xfer('XFER_KEY_IN', 'RG_R2', 'SZ_M', off=N_OFF)
xfer('XFER_STAGE_IN', 'RG_A4', 'SZ_M')
alu('ALU_CMP', 'RG_A4', 'RG_R2')
jump('J_NOT_LESS', 'END_RANGE')
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, off=OWN_P)
mmul('MMUL_QINIT', size='SZ_H', swap=0)
xfer('XFER_KEY_IN', 'RG_B4', 'SZ_HE', off=OWN_RE)
xfer('XFER_KEY_IN', 'RG_B5', 'SZ_HE', off=OWN_RINV)
mmul('MMUL_SQR', bb='RG_B4', d='RG_R0', size='SZ_H', swap=0)
mmul('MMUL_SQR', bb='RG_B5', d='RG_R1', size='SZ_H', swap=0)
# The pair is written back as one update, so an abort after the r^e write waits for r^-1.
xfer('XFER_KEY_OUT', 'RG_R0', 'SZ_HE', off=OWN_RE)
xfer('XFER_KEY_OUT', 'RG_R1', 'SZ_HE', off=OWN_RINV, held=1)
alu('ALU_COPY', 'RG_R0', d='RG_B4', size='SZ_H')
alu('ALU_COPY', 'RG_R1', d='RG_B5', size='SZ_H')
xfer('XFER_KEY_IN', 'RG_R2', 'SZ_HE', off=OWN_R2)
alu('ALU_CONST', d='RG_B6', size='SZ_H', const=1)
mmul('MMUL_MUL', 'RG_R2', 'RG_B6', 'RG_TMP', size='SZ_H')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT0', size='SZ_H')
mmul('MMUL_SQR', bb='RG_R2', d='RG_TMP', size='SZ_H')
mmul('MMUL_MUL', 'RG_ACC', 'RG_A4_HI', 'RG_TMP', size='SZ_H')
alu('ALU_COPY', 'RG_ACC', d='RG_B7', size='SZ_H')
mmul('MMUL_MUL', 'RG_R2', 'RG_A4', 'RG_TMP', size='SZ_H')
alu('ALU_MODADD', 'RG_ACC', 'RG_B7', 'RG_TMP', size='SZ_H', swap=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_B4', 'RG_TMP', size='SZ_H')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1', size='SZ_H')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 15)
lab('SIGN_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP', size='SZ_H')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT', size='SZ_H')
jump('J_TABLE', 'SIGN_TABLE')
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_HE', off=OWN_P)
alu('ALU_LSUB', 'RG_R1', 'RG_B6', 'RG_A6', size='SZ_H')
alu('ALU_ZERO', d='RG_B7', size='SZ_H')
xfer('XFER_ENTROPY_IN', 'RG_B7', 'SZ_TWO')
alu('ALU_LMUL', 'RG_A6', 'RG_B7', 'RG_R1', size='SZ_H')
alu('ALU_ZERO', d='RG_B4', size='SZ_M')
xfer('XFER_KEY_IN', 'RG_B4', 'SZ_HE', off=OWN_D)
alu('ALU_LADD', 'RG_B4', 'RG_R1', 'RG_A7', size='SZ_M')
alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC', size='SZ_H')
setr('S_EXP_REG', x='RG_A7')
setr('S_POS_BLIND')
lab('SIGN_DIGIT')
digit('DG_FIXED', 4, 'SZ_H')
lab('SIGN_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP', size='SZ_H')
jump('J_LOOP', 'SIGN_SQUARE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP', size='SZ_H')
jump('J_POS_NZ', 'SIGN_DIGIT')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B5', 'RG_TMP', size='SZ_H')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP', size='SZ_H')
jump('J_FIRST_HALF', 'SIGN_PARK')
alu('ALU_ZERO', d='RG_A5', size='SZ_M')
alu('ALU_COPY', 'RG_ACC', d='RG_A5', size='SZ_H')
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, mod=1, off=koff())
mmul('MMUL_QINIT', size='SZ_H', mod=1, swap=0)
xfer('XFER_KEY_IN', 'RG_R2', 'SZ_HE', off=koff(h=5, f=2))
mmul('MMUL_MUL', 'RG_R2', 'RG_A5', 'RG_TMP', size='SZ_H', mod=1)
alu('ALU_COPY', 'RG_ACC', d='RG_B4', size='SZ_H')
xfer('XFER_HO_IN', 'RG_B7', 'SZ_HE')
mmul('MMUL_MUL', 'RG_R2', 'RG_B7', 'RG_TMP', size='SZ_H', mod=1)
alu('ALU_MODSUB', 'RG_ACC', 'RG_B4', 'RG_TMP', size='SZ_H', mod=1, swap=1)
xfer('XFER_KEY_IN', 'RG_A6', 'SZ_HE', off=koff(h=4))
mmul('MMUL_MUL', 'RG_ACC', 'RG_A6', 'RG_TMP', size='SZ_H', mod=1)
alu('ALU_COPY', 'RG_ACC', d='RG_B4', size='SZ_H')
xfer('XFER_KEY_IN', 'RG_A6', 'SZ_HE', off=koff(h=1))
alu('ALU_LMUL', 'RG_A6', 'RG_B4', 'RG_R1', size='SZ_H')
alu('ALU_LADD', 'RG_A5', 'RG_R1', 'RG_B7', size='SZ_M')
xfer('XFER_KEY_IN', size='SZ_M', to_mod=1, off=N_OFF)
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_M', off=N_OFF)
call('REDUCE_R')
call('SQUARE_R')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B7', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
alu('ALU_COPY', 'RG_R2', d='RG_SLOT0')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 3)
lab('VERIFY_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'VERIFY_TABLE')
xfer('XFER_KEY_IN', 'RG_A6', 'SZ_TWO')
alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC')
setr('S_EXP_REG', x='RG_A6_W1')
setr('S_POS_IMM', 32)
lab('VERIFY_DIGIT')
digit('DG_FIXED', 2, 'SZ_M')
lab('VERIFY_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_LOOP', 'VERIFY_SQUARE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
jump('J_POS_NZ', 'VERIFY_DIGIT')
alu('ALU_CONST', d='RG_B6', const=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP')
alu('ALU_CMP', 'RG_ACC', 'RG_A4')
jump('J_NOT_EQUAL', 'END_VERIFY')
xfer('XFER_OUT', 'RG_B7', 'SZ_M')
end('E_OK')
lab('SIGN_PARK')
xfer('XFER_HO_OUT', 'RG_ACC', 'SZ_HE')
end('E_OK')

# SUBROUTINES
# One Miller-Rabin round on the candidate in R1 and the modulus RAM, witness in A2. The window
# covers w - 1 down to bit 64, and the last 64 bits take one squaring and one masked product each,
# so every candidate of a size runs the same steps. Only a public job leaves early.
lab('ROUND')
alu('ALU_CONST', d='RG_B7', const=1)
alu('ALU_LSUB', 'RG_R1', 'RG_B7', 'RG_A5')
scan('RG_A5')
# R mod N in line, so that a short candidate ends soon after the scan
alu('ALU_ZERO', d='RG_B3')
alu('ALU_LSUB', 'RG_B3', 'RG_R1', 'RG_R2')
alu('ALU_CMP', 'RG_R2', 'RG_R1')
jump('J_NOT_LESS', 'END_RANGE')
alu('ALU_MODSUB', 'RG_B3', 'RG_R2', 'RG_A4')
call('SQUARE_R')
mmul('MMUL_MUL', 'RG_ACC', 'RG_A2', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
alu('ALU_COPY', 'RG_R2', d='RG_SLOT0')
mmul('MMUL_SQR', bb='RG_SLOT1', d='RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_A6')
alu('ALU_COPY', 'RG_SLOT1', d='RG_ACC')
setr('S_TABLE_ODD', 3)
setr('S_TABLE_MAX', 15)
lab('ROUND_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_A6', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'ROUND_TABLE')
alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC')
setr('S_WITNESS')
setr('S_EXP_REG', x='RG_A5_W2')
setr('S_POS_SIZE', TAIL_BITS)
lab('ROUND_DIGIT')
digit('DG_ODD', 4, 'SZ_M')
lab('ROUND_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_NO_MUL', 'ROUND_NEXT')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
lab('ROUND_NEXT')
jump('J_LOOP', 'ROUND_SQUARE')
jump('J_POS_NZ', 'ROUND_DIGIT')
setr('S_EXP_REG', x='RG_A5')
setr('S_POS_IMM', TAIL_BITS)
lab('ROUND_TAIL')
alu('ALU_CMP', 'RG_ACC', 'RG_SLOT0')
flag('FL_ONE')
alu('ALU_CMP', 'RG_ACC', 'RG_A4')
flag('FL_MINUS_ONE')
jump('J_EXIT_EARLY', 'ROUND_END')
digit('DG_FIXED', 1, 'SZ_M')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
jump('J_POS_NZ', 'ROUND_TAIL')
lab('ROUND_END')
ret()

lab('REDUCE_R')
alu('ALU_ZERO', d='RG_B3')
alu('ALU_LSUB', 'RG_B3', 'RG_R1', 'RG_R2')
alu('ALU_CMP', 'RG_R2', 'RG_R1')
jump('J_NOT_LESS', 'END_RANGE')
ret()

# ACC = R^2 mod N from R2 = R mod N
lab('SQUARE_R')
alu('ALU_COPY', 'RG_R2', d='RG_ACC')
setr('S_COUNT_M')
lab('SQUARE_R_DOUBLE')
alu('ALU_MODDBL', 'RG_ACC', d='RG_TMP', swap=1)
jump('J_LOOP', 'SQUARE_R_DOUBLE')
setr('S_COUNT', 5)
lab('SQUARE_R_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_LOOP', 'SQUARE_R_SQUARE')
ret()

# R^2 and the blinding pair of the prime in R1 and the modulus RAM, written to the record. The
# exponent e is in B5, and r is entropy word 0 for p and 1 for q.
lab('PREPARE')
alu('ALU_CONST', d='RG_B6', const=2)
alu('ALU_LSUB', 'RG_R1', 'RG_B6', 'RG_A7')
call('REDUCE_R')
call('SQUARE_R')
alu('ALU_ZERO', d='RG_A6', size='SZ_HS')
alu('ALU_COPY', 'RG_ACC', d='RG_A6')
xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_HS', off=koff(h=5, hs=1, f=2))
alu('ALU_ZERO', d='RG_B7')
xfer('XFER_ENTROPY_IN', 'RG_B7', 'SZ_TWO')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B7', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
alu('ALU_COPY', 'RG_R2', d='RG_SLOT0')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 15)
lab('PREPARE_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'PREPARE_TABLE')
for name, reg, pos, field in (('PUBLIC', 'RG_B5', ('S_POS_IMM', 32), 7), ('INVERSE', 'RG_A7', ('S_POS_HALF', 0), 8)):
    alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC')
    setr('S_EXP_REG', x=reg)
    setr(pos[0], pos[1])
    lab(f'PREPARE_{name}_DIGIT')
    digit('DG_FIXED', 4, 'SZ_M')
    lab(f'PREPARE_{name}_SQUARE')
    mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
    jump('J_LOOP', f'PREPARE_{name}_SQUARE')
    mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
    jump('J_POS_NZ', f'PREPARE_{name}_DIGIT')
    alu('ALU_ZERO', d='RG_A6', size='SZ_HS')
    alu('ALU_COPY', 'RG_ACC', d='RG_A6')
    xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_HS', off=koff(h=field, hs=2, f=2))
ret()

# Consistency test of the fields p to N of a record: qinv q = 1 mod p, then a CRT signature of
# x = r + 2, with r entropy word 2, checked against N with e from B5. It runs before R^2 and the
# pairs are written, so a key that fails ends sooner than a good one with its record zeroized.
lab('CONSISTENCY')
setr('S_WORDS', 1)
setr('S_PASS', 0)
alu('ALU_ZERO', d='RG_A4', size='SZ_FS')
alu('ALU_ZERO', d='RG_A6', size='SZ_FS')
xfer('XFER_ENTROPY_IN', 'RG_A4', 'SZ_TWO', off=(2, 0, 0, 0, 0, 0))
alu('ALU_CONST', d='RG_B6', const=2)
alu('ALU_LADD', 'RG_A4', 'RG_B6', 'RG_R1')
alu('ALU_COPY', 'RG_R1', d='RG_A4')
alu('ALU_CONST', d='RG_B6', const=1)
lab('CONSISTENCY_PRIME')
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, off=koff(hs=1))
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_HE', off=koff(hs=1))
call('REDUCE_R')
call('SQUARE_R')
alu('ALU_COPY', 'RG_R2', d='RG_SLOT0')
mmul('MMUL_MUL', 'RG_ACC', 'RG_A4', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 15)
lab('CONSISTENCY_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'CONSISTENCY_TABLE')
xfer('XFER_KEY_IN', 'RG_A7', 'SZ_HE', off=koff(h=2, hs=1))
alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC')
setr('S_EXP_REG', x='RG_A7')
setr('S_POS_HALF', 0)
lab('CONSISTENCY_DIGIT')
digit('DG_FIXED', 4, 'SZ_M')
lab('CONSISTENCY_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_LOOP', 'CONSISTENCY_SQUARE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
jump('J_POS_NZ', 'CONSISTENCY_DIGIT')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP')
alu('ALU_COPY', 'RG_A6', d='RG_B4')
alu('ALU_COPY', 'RG_ACC', d='RG_A6')
jump('J_NEXT_PASS', 'CONSISTENCY_PRIME')
# s_p is in B4 and s_q in A6
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, off=koff())
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_HE', off=koff())
call('REDUCE_R')
call('SQUARE_R')
alu('ALU_COPY', 'RG_ACC', d='RG_R2')
xfer('XFER_KEY_IN', 'RG_A7', 'SZ_HE', off=koff(h=1))
xfer('XFER_KEY_IN', 'RG_A5', 'SZ_HE', off=koff(h=4))
mmul('MMUL_MUL', 'RG_R2', 'RG_A7', 'RG_TMP')
mmul('MMUL_MUL', 'RG_ACC', 'RG_A5', 'RG_TMP')
alu('ALU_CMP', 'RG_ACC', 'RG_B6')
jump('J_NOT_EQUAL', 'DISCARD')
mmul('MMUL_MUL', 'RG_R2', 'RG_A6', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_B7')
mmul('MMUL_MUL', 'RG_R2', 'RG_B4', 'RG_TMP')
alu('ALU_MODSUB', 'RG_ACC', 'RG_B7', 'RG_TMP', swap=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_A5', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_B7')
alu('ALU_LMUL', 'RG_A7', 'RG_B7', 'RG_R1')
setr('S_WORDS', 0)
alu('ALU_LADD', 'RG_A6', 'RG_R1', 'RG_B7')
xfer('XFER_KEY_IN', size='SZ_M', to_mod=1, off=N_OFF)
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_M', off=N_OFF)
call('REDUCE_R')
call('SQUARE_R')
mmul('MMUL_MUL', 'RG_ACC', 'RG_B7', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_SLOT1')
alu('ALU_COPY', 'RG_R2', d='RG_SLOT0')
setr('S_TABLE', 2)
setr('S_TABLE_MAX', 3)
lab('CONSISTENCY_VERIFY_TABLE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_SLOT1', 'RG_TMP')
alu('ALU_COPY', 'RG_ACC', d='RG_TCOUNT')
jump('J_TABLE', 'CONSISTENCY_VERIFY_TABLE')
alu('ALU_COPY', 'RG_SLOT0', d='RG_ACC')
setr('S_EXP_REG', x='RG_B5')
setr('S_POS_IMM', 32)
lab('CONSISTENCY_VERIFY_DIGIT')
digit('DG_FIXED', 2, 'SZ_M')
lab('CONSISTENCY_VERIFY_SQUARE')
mmul('MMUL_SQR', bb='RG_ACC', d='RG_TMP')
jump('J_LOOP', 'CONSISTENCY_VERIFY_SQUARE')
mmul('MMUL_MUL', 'RG_ACC', 'RG_TDIGIT', 'RG_TMP')
jump('J_POS_NZ', 'CONSISTENCY_VERIFY_DIGIT')
alu('ALU_CONST', d='RG_B6', const=1)
mmul('MMUL_MUL', 'RG_ACC', 'RG_B6', 'RG_TMP')
alu('ALU_CMP', 'RG_ACC', 'RG_A4')
jump('J_NOT_EQUAL', 'DISCARD')
ret()

# RSA_IMPORT
# The blob holds p, q, dp, dq, qinv and e. N = p q is formed here and d is written as zero.
lab('IMPORT')
alu('ALU_ZERO', d='RG_A4')
xfer('XFER_STAGE_IN', 'RG_A4', 'SZ_HE')
alu('ALU_ZERO', d='RG_B4')
xfer('XFER_STAGE_IN', 'RG_B4', 'SZ_HE', blob=1)
alu('ALU_LMUL', 'RG_A4', 'RG_B4', 'RG_R1', size='SZ_H')
alu('ALU_ZERO', d='RG_A5', size='SZ_FS')
alu('ALU_COPY', 'RG_R1', d='RG_A5')
check('CK_TOP', 'RG_A4', 'SZ_H')
jump('J_NOT_EQUAL', 'END_KEY_INVALID')
check('CK_TOP', 'RG_B4', 'SZ_H')
jump('J_NOT_EQUAL', 'END_KEY_INVALID')
check('CK_TOP', 'RG_A5', 'SZ_M')
jump('J_NOT_EQUAL', 'END_KEY_INVALID')
xfer('XFER_STAGE_IN', 'RG_B5', 'SZ_TWO', blob=5)
check('CK_EXPONENT', 'RG_B5', 'SZ_ONE')
jump('J_NOT_EQUAL', 'END_KEY_INVALID')
xfer('XFER_KEY_OUT', 'RG_A4', 'SZ_HS', off=koff())
xfer('XFER_KEY_OUT', 'RG_B4', 'SZ_HS', off=koff(h=1))
for field in (2, 3, 4):
    alu('ALU_ZERO', d='RG_A6', size='SZ_HS')
    xfer('XFER_STAGE_IN', 'RG_A6', 'SZ_HE', blob=field)
    xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_HS', off=koff(h=field))
alu('ALU_ZERO', d='RG_A6', size='SZ_FS')
xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_FS', off=koff(h=5))
xfer('XFER_KEY_OUT', 'RG_A5', 'SZ_FS', off=N_OFF)
setr('S_PASS', 0)
setr('S_WORDS', 1)
lab('IMPORT_ROUND')
xfer('XFER_STAGE_IN', size='SZ_HE', to_mod=1, blob_second=1)
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_STAGE_IN', 'RG_R1', 'SZ_HE', blob_second=1)
alu('ALU_ZERO', d='RG_A2')
xfer('XFER_ENTROPY_IN', 'RG_A2', 'SZ_TWO')
call('ROUND')
flag('FL_RESULT')
jump('J_NOT_EQUAL', 'DISCARD')
jump('J_NEXT_PASS', 'IMPORT_ROUND')
call('CONSISTENCY')
setr('S_PASS', 0)
setr('S_WORDS', 1)
lab('IMPORT_PRIME')
xfer('XFER_STAGE_IN', size='SZ_HE', to_mod=1, blob_second=1)
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_STAGE_IN', 'RG_R1', 'SZ_HE', blob_second=1)
call('PREPARE')
jump('J_NEXT_PASS', 'IMPORT_PRIME')
lab('HEADER')
alu('ALU_ZERO', d='RG_A5', size='SZ_SLOT')
const('RG_A5', 'SZ_ONE', 'C_HEADER')
alu('ALU_COPY', 'RG_B5', d='RG_A5_W1', size='SZ_ONE')
const('RG_A5_W2', 'SZ_ONE', 'C_LENGTH')
xfer('XFER_KEY_OUT', 'RG_A5', 'SZ_SLOT')
end('E_OK')

# Every slot of the record is written with zero, the header first.
lab('DISCARD')
alu('ALU_ZERO', d='RG_A6', size='SZ_FS')
xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_SLOT')
for field in range(5):
    xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_HS', off=koff(h=field))
for full in (0, 1):
    xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_FS', off=koff(h=5, f=full))
for field in range(5, 11):
    xfer('XFER_KEY_OUT', 'RG_A6', 'SZ_HS', off=koff(h=field, f=2))
end('E_KEY_INVALID')

# OP_KG_MR_ROUND
# The witness is (b >> 1) + 2, with b the first min(h, 32) words of entropy, so it lies in
# [2, 2^(32 h - 1) + 1].
lab('KG_ROUND')
setr('S_PASS', 2)
setr('S_WORDS', 1)
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, off=koff(hs=1))
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_HE', off=koff(hs=1))
setr('S_PASS', 0)
alu('ALU_ZERO', d='RG_B2', size='SZ_HE')
xfer('XFER_ENTROPY_IN', 'RG_B2', 'SZ_WITNESS')
alu('ALU_SHR', 'RG_B2', d='RG_A2')
alu('ALU_CONST', d='RG_B6', const=2)
alu('ALU_LADD', 'RG_A2', 'RG_B6', 'RG_R2')
alu('ALU_COPY', 'RG_R2', d='RG_A2')
call('ROUND')
end('E_WITNESS')

# OP_KG_RSA_PREP
lab('KG_PREP')
alu('ALU_ZERO', d='RG_A4')
xfer('XFER_KEY_IN', 'RG_A4', 'SZ_HE', off=koff())
alu('ALU_ZERO', d='RG_B4')
xfer('XFER_KEY_IN', 'RG_B4', 'SZ_HE', off=koff(h=1))
alu('ALU_LMUL', 'RG_A4', 'RG_B4', 'RG_R1', size='SZ_H')
alu('ALU_ZERO', d='RG_A5', size='SZ_FS')
alu('ALU_COPY', 'RG_R1', d='RG_A5')
xfer('XFER_KEY_OUT', 'RG_A5', 'SZ_FS', off=N_OFF)
alu('ALU_ZERO', d='RG_B5')
xfer('XFER_KEY_IN', 'RG_A6', 'SZ_TWO')
alu('ALU_COPY', 'RG_A6_W1', d='RG_B5', size='SZ_ONE')
call('CONSISTENCY')
setr('S_PASS', 0)
setr('S_WORDS', 1)
lab('KG_PREP_PRIME')
xfer('XFER_KEY_IN', size='SZ_HE', to_mod=1, off=koff(hs=1))
mmul('MMUL_QINIT', size='SZ_M', swap=0)
xfer('XFER_KEY_IN', 'RG_R1', 'SZ_HE', off=koff(hs=1))
call('PREPARE')
jump('J_NEXT_PASS', 'KG_PREP_PRIME')
setr('S_WORDS', 0)
xfer('XFER_KEY_IN', 'RG_A5', 'SZ_M', off=N_OFF)
xfer('XFER_OUT', 'RG_A5', 'SZ_M')
jump('J_ALWAYS', 'HEADER')

# ENDINGS
lab('UNSUPPORTED')
end('E_UNSUPPORTED')
lab('END_BAD_FIELD')
end('E_BAD_FIELD')
lab('END_BAD_SIZE')
end('E_BAD_SIZE')
lab('END_RANGE')
end('E_OUT_OF_RANGE')
lab('END_VERIFY')
end('E_VERIFY_FAIL')
lab('END_KEY_INVALID')
end('E_KEY_INVALID')

ENTRIES = [
    ('OP_RSA_MODEXP', 'MODEXP'),
    ('OP_RSA_MR_ROUND', 'WITNESS'),
    ('OP_RSA_CRT_SIGN', 'SIGN'),
    ('OP_RSA_IMPORT', 'IMPORT'),
    ('OP_KG_MR_ROUND', 'KG_ROUND'),
    ('OP_KG_RSA_PREP', 'KG_PREP'),
]
PC_LIMIT = 1 << 9


def address_name(label):
    return 'PC_' + label


# Every entry, jump and call target gets a name, and the table reads only names.
targets = {entry for _, entry in ENTRIES} | {'UNSUPPORTED'}
for text, _ in prog:
    if isinstance(text, tuple):
        targets.add(text[-1])
missing = sorted(target for target in targets if target not in labels)
if missing:
    sys.exit('expseq_asm: undefined labels ' + ', '.join(missing))
if len(prog) > PC_LIMIT:
    sys.exit(f'expseq_asm: {len(prog)} instructions do not fit {PC_LIMIT}')

# HELD WORDS
# The sequencer takes no abort at a held word's boundary. A held word must therefore be the r^-1 R
# write that ends a pair update, right after the plain r^e R write of the same pair, or an abort
# could be held off past another step. A jump or entry onto it would write r^-1 R alone.
label_at = {where: name for name, where in labels.items()}
for index, (text, _) in enumerate(prog):
    if not (isinstance(text, str) and text.startswith('op_held(')):
        continue
    before = key_writes.get(index - 1)
    if key_writes.get(index) != (OWN_RINV, 1):
        problem = 'is not a key write of r^-1 R'
    elif before != (OWN_RE, 0):
        problem = 'does not follow a plain key write of r^e R of the same key'
    elif index in label_at:
        problem = f'is at label {label_at[index]}'
    else:
        continue
    sys.exit(f'expseq_asm: held word {index} {problem}')


def render(item):
    text, _ = item
    if isinstance(text, tuple):
        if text[0] == 'jump':
            return f"op_jump({text[1]}, {address_name(text[2])})"
        if text[0] == 'call':
            return f"op_call({address_name(text[1])})"
    return text


names_at = {}
for name, where in labels.items():
    if name in targets:
        names_at.setdefault(where, []).append(name)

out = []
out.append("  // PROGRAM ADDRESSES")
out.append(f"  localparam int unsigned PROGRAM_WORDS = {len(prog)};")
for name, where in sorted(labels.items(), key=lambda item: (item[1], item[0])):
    if name in targets:
        out.append(f"  localparam pc_t {address_name(name)} = PC_W'({where});")
out.append("")
out.append("  // ENTRY POINTS")
out.append("  always_comb begin")
out.append("    case (opcode_i)")
for opcode, entry in ENTRIES:
    out.append(f"      {opcode}: entry_o = {address_name(entry)};")
out.append(f"      default: entry_o = {address_name('UNSUPPORTED')};")
out.append("    endcase")
out.append("  end")
out.append("")
out.append("  // PROGRAMS")
out.append("  always_comb begin")
out.append("    case (pc_i)")
for index, item in enumerate(prog):
    named = names_at.get(index, [])
    for name in sorted(labels):
        if labels[name] == index and name not in targets:
            out.append(f"      // {name.lower().replace('_', ' ')}")
    where = address_name(named[0]) if named else f"PC_W'({index})"
    out.append(f"      {where}: word_o = {render(item)};")
out.append("      default: word_o = op_end(E_UNSUPPORTED);")
out.append("    endcase")
out.append("  end")
head = (Path(__file__).parent / "expseq_rom_head.sv.in").read_text()
foot = (Path(__file__).parent / "expseq_rom_tail.sv.in").read_text()
sys.stdout.write(head + "\n".join(out) + "\n\n" + foot)
sys.stderr.write(f"{len(prog)} instructions\n")
