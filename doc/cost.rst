RSA operation costs
===================

Every RSA job runs on one core under its exponentiation sequencer (``srg_expseq``). The sequencer
steps through a fixed program for the operation, held as a constant table. A step either issues one
request to the multiplier, the ALU or the transfer engine and waits for its done, or it is a short
control step (jump, counter load, exponent digit). Only one request is in flight at a time, so a
job's time is the sum of its steps, and each step has a fixed duration for its operand size. The
private programs (``RSA_CRT_SIGN`` halves, ``RSA_IMPORT``, ``RSA_MR_ROUND`` without ``PUBLIC`` and
the key-generation sub-jobs) take no branch on data, so their cost is exact. ``RSA_MODEXP`` and a
public ``RSA_MR_ROUND`` branch on data and are charged an upper bound.

This note gives the programs as far as the cost and the results depend on them, and the cost of
every operation in closed form. ``srg_core_pkg::op_cost`` computes the charge from the same
formulas.

Sequencer
---------

The sequencer works on register references. Operand registers (banks A and B) are M = n_max / 32
words apart, and a window table is packed at a stride of the product size from word 0 of both
banks, entry ``d`` in bank A for even ``d`` and bank B for odd ``d``. A result register lives in
bank C or D, and the sequencer records which bank holds it from the multiplier's ``sel_d`` and from
the bank it gives the ALU. Result register 3 is kept free for the multiplier's pass feedback, in the
result bank that the product does not read.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``start_i``, ``dispatch_i``
     - in
     - start of a job, in the dispatch cycle
   * - ``abort_i``
     - in
     - the job ends with ``FAULT`` at a step boundary ("Exponentiation core", Job timing and
       scrub)
   * - ``busy_o``, ``done_o``, ``status_o``, ``result_o``
     - out
     - ``done_o`` is one cycle, with the status and result code
   * - ``mmul_*``, ``alu_*``, ``xfer_*``
     - out, in
     - valid/ready requests and their done responses
   * - ``exp_rd_o``, ``exp_bank_o``, ``exp_rdata_i``
     - out, in
     - operand bank read for exponent words and key checks, data on the next cycle, only while no
       request is in flight

Every unit must accept a request in the cycle it is offered, which the sequencer asserts.

Window widths
~~~~~~~~~~~~~

``RSA_MODEXP`` uses a k-ary window whose width follows the exponent length ``l`` by the table of
optimal window sizes of "Modular Exponentiation by 2^k-Numeral System" (Table 3):

.. list-table::
   :header-rows: 1

   * - l
     - 2 to 6
     - 7 to 34
     - 35 to 121
     - 122 to 368
     - 369 to 1,043
     - 1,044 and above
   * - k
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6

The 2^k - 1 table entries and the exponent share 16 operand registers, so k is capped at 5 when
m > M / 4 and at 4 when m > M / 2. The exponent is cut into digits from its top bit down, and the
lowest digit holds the remaining l - (D - 1) k bits, with D = ceil(l / k). Each digit costs its
width in squarings and, unless it is zero, one multiplication. The first digit squares the
Montgomery form of 1.

``RSA_CRT_SIGN`` uses a fixed 4-bit window with a 16-entry table, and every window does four
squarings and one multiplication, digit 0 included. The verify step and the import use the same
form of window over 32 exponent bits (2-bit in the verify, 4-bit in the import).

Miller-Rabin
~~~~~~~~~~~~

Every round runs one schedule for all candidates of a size. With w - 1 = 2^s d, the round first
takes a fixed 4-bit window over the bits of w - 1 above bit 64, with a table of the odd powers of
a. The multiplication of a window with digit ``d`` follows its (4 - t)th squaring, where t is the
number of trailing zeros of ``d``, and a zero digit multiplies by the Montgomery form of 1 after its
fourth squaring. The last 64 bits then take one step each, from bit 63 down: the value is compared
with 1 and with w - 1, then squared and multiplied by a or by 1 as the bit selects. The compares
before the step of bit j test the value at position j + 1, so positions 64 down to 1 are all seen.

The round passes (result code 1) when x = 1 at position s, or x = w - 1 at some position from s down
to 1. A candidate with s above 64 never passes, so its round gives result code 0 at the same cost.
The flags only record the outcome, and a private round (without ``PUBLIC``, and every round of an
import or a key generation) decides it at the end. On a ``PUBLIC`` job the round ends at the first
compare that passes it.

A candidate below 2^(n-1) completes with ``OUT_OF_RANGE``, on public and private jobs alike. The
round is a subroutine, which the import and the key-generation round also run.

RSA-CRT halves
~~~~~~~~~~~~~~

The first half works modulo p and the second modulo q. Each half runs in this order:

- compares the message x with N and ends with ``OUT_OF_RANGE`` when x >= N,
- squares its blinding pair (r^e R, r^-1 R) in Montgomery form and writes both values back to the
  key record,
- reduces x into Montgomery form from its two halves, with R^3 = R^2 R^2 / R from the stored R^2,
- multiplies by the pair's r^e, builds the table and runs the window over d' = dp + r (p - 1), with
  r the first entropy word of the half (n/2 + 64 exponent bits),
- multiplies by r^-1 and leaves Montgomery form.

The first half writes s_p to its CRT hand-over entry as ceil(n / 128) 64-bit words. The second half
then reduces s_q modulo p with one product, computes s = s_q + q ((s_p - s_q) qinv mod p), computes
R^2 mod N, raises s to the 32-bit e from the key header with the fixed window and compares the
result with x. A mismatch ends the job with ``VERIFY_FAIL`` and nothing is written to the output
slot. Result code 0.

Key import and key preparation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The import blob holds p, q, dp, dq and qinv (ceil(n / 128) 64-bit words each) and e (one word).
The import runs in this order:

- computes N = p q with the long multiply and checks that p, q and N fill exactly n/2, n/2 and n
  bits and that e is odd, at least 3 and below 2^32. A failed check ends the job with
  ``KEY_INVALID`` before the key store is written,
- writes p, q, dp, dq and qinv, the d field as zero, and N, with every slot filled (padding words
  are zero),
- runs one Miller-Rabin round on each prime, p first, with entropy word 0 (p) or 1 (q) as the
  witness,
- runs the consistency test (below),
- writes R^2 and the blinding pair of each prime. The pair uses the same entropy word as the round
  as r, with r^-1 = r^(p-2) by the 4-bit window,
- writes the header last.

The consistency test first checks qinv q = 1 mod p. It then signs x = r + 2, with r entropy word 2,
by CRT without blinding (a fixed 4-bit window over n/2 bits of dp and of dq, then Garner
recombination) and checks s^e mod N = x with the 2-bit window over 32 bits of e. We add 2 so that x
is never 0 or 1. Because 2 <= x < 2^65 < p - 1, x^2 is never 1 mod p, so dp + 2 or dq + 2 always
changes s. A wrong qinv fails the first check, and p = q fails it too (q mod p = 0).
The value x is never released, so the unblinded window does not expose dp to a chosen input.

A prime that fails its round and a key that fails the consistency test end the job through the
discard step, which writes zero to every slot of the record, header first, and then completes with
``KEY_INVALID``. No alarm is raised. The test runs before the R^2 and pair work, so a failing key
always ends before a good one would.

The key preparation sub-job (``OP_KG_RSA_PREP``) runs the same steps on a record whose p, q, dp, dq,
qinv and header e the key generator has written, with its d field left zero. It computes N = p q
into the N field, runs the consistency test, writes R^2 and the pairs (r from entropy words 0 and
1), copies N to the output slot and writes the header last. A key that fails the test is discarded the same way.

Cost
----

A job holds its core from the dispatch cycle to the core's done report, both counted:

  cost = L + S + 1

where L counts the cycles from the dispatch cycle, in which the sequencer starts, to the cycle of
its ``done_o``, and S = ``scrub_cycles(cfg)`` = 8 M + 1. L is two cycles (start and end step) plus
the durations of the steps run:

.. list-table:: Step durations
   :header-rows: 1

   * - Step
     - Cycles
   * - product of w words (``MMUL_MUL``, ``MMUL_SQR``)
     - p(w) = ``mmul_cycles(w, P)`` + 1
   * - quotient setup (``MMUL_QINIT``)
     - q = ``QINIT_CYCLES`` + 1 = 13
   * - ALU operation ``op`` on w words
     - a(op, w) = ``alu_cycles(op, w)`` + 1
   * - transfer ``op`` of w 32-bit words
     - x(op, w) = ``xfer_cycles(op, w)`` + 1
   * - jump, counter or register load, call, return, witness flag
     - 1
   * - exponent digit, key field check
     - 4
   * - exponent scan over w words (trailing zeros or bit length)
     - w + 2

The unit functions count from the accepting cycle to the done cycle, both included, and the step
adds the cycle that starts it. The transfer counts do not depend on the frame phase.

We write n for ``size_bits``, m = n / 32, h = m / 2, e_h for h rounded up to even, l for
``exp_bits``, P for the processing elements per core, f_h = 16 ceil(n / 1024) and f_f = 16 ceil(n /
512). Two blocks recur:

  R(w) = a(ZERO, w) + a(LSUB, w) + a(CMP, w) + 2

  Q(w) = a(COPY, w) + 3 + w (a(MODDBL, w) + 1) + 5 (p(w) + 1)

R(w) forms R mod N = 2^(32 w) - N for a modulus of at least 2^(32 w - 1), and Q(w) gets R^2 mod N
from it with w doublings and five squarings. One Miller-Rabin round on w words, from its first step
to its return, takes

  M(w) = a(CONST, w) + 2 a(LSUB, w) + w + 3 + a(ZERO, w) + a(CMP, w) + a(MODSUB, w) + 1 + Q(w) +
  2 p(w) + 5 a(COPY, w) + 7 + 7 (p(w) + a(COPY, w) + 1) + (8 w - 16) (5 p(w) + 13) +
  64 (2 a(CMP, w) + 2 p(w) + 8) + 1

The round forms R mod N in line, with the jump after its compare but without the call and return
of the subroutine. A window takes its digit step, four squarings with two jumps each, one
multiplication and the loop jump. A tail step takes two compares with their flags, the exit jump,
the digit step, a squaring, a multiplication and the loop jump.

RSA_MODEXP
~~~~~~~~~~

  L = 2 + A + F + B + C + E

  A = 4 + 3 x(STAGE_IN, m) + x(STAGE_IN, e) + q + a(ZERO, m) + a(LSUB, m) + a(CMP, m) + Q(m)

  B = p(m) + a(COPY, m) + 3 + (2^k - 2) (p(m) + a(COPY, m) + 1)

  C = a(COPY, m) + 3 + 6 D + l (p(m) + 1) + (D - Z) p(m)

  E = a(CONST, m) + p(m) + x(OUT, m)

with e = 2 max(1, ceil(l / 64)) and Z the number of zero digits. F is zero for a modulus N of at
least 2^(n-1). A shorter modulus of ``len`` bits gets R mod N in Montgomery form over its own
w = ceil(len / 32) words, starting from 2^(len-1):

  F = m + 8 + a(ZERO, w) + 3 a(COPY, w) + a(COPY, m) + 2 a(CONST, 1) + c (a(MODDBL, w) + 1) +
  a(MODDBL, w) + t (p(w) + 6) + u p(w) + a(CONST, w)

with c = 32 w - len + 1, t = floor(log2 m) + 5 and u the number of one bits of m. The charge takes
Z = 0 and F at w = m and c = 32, and the unused part is refunded.

RSA_MR_ROUND
~~~~~~~~~~~~

  L = 3 + 3 x(STAGE_IN, m) + q + M(m)

This is exact without ``PUBLIC`` and is the charge with it. A public round that passes ends at the
exit jump after the passing flag, which is then followed by the return (1) and the end step.

RSA_CRT_SIGN
~~~~~~~~~~~~

Both halves share H, the part up to leaving Montgomery form:

  H = 7 + x(KEY_IN, m) + x(STAGE_IN, m) + a(CMP, m) + 6 x(KEY_IN, e_h) + q + 9 p(h) +
  2 x(KEY_OUT, e_h) + 6 a(COPY, h) + a(CONST, h) + a(MODADD, h) + 14 (p(h) + a(COPY, h) + 1) +
  a(LSUB, h) + a(ZERO, h) + x(ENTROPY_IN, 2) + a(LMUL, h) + a(ZERO, m) + a(LADD, m) +
  (8 h + 16) (5 p(h) + 9)

  L_first = 2 + H + x(HO_OUT, e_h)

  L_second = 2 + H + G + V

  G = a(ZERO, m) + 3 a(COPY, h) + 4 x(KEY_IN, e_h) + q + 3 p(h) + x(HO_IN, e_h) + a(MODSUB, h) +
  a(LMUL, h) + a(LADD, m)

  V = 2 x(KEY_IN, m) + q + 2 + R(m) + Q(m) + p(m) + 3 a(COPY, m) + 4 + 2 (p(m) + a(COPY, m) + 1) +
  x(KEY_IN, 2) + 16 (3 p(m) + 7) + a(CONST, m) + p(m) + a(CMP, m) + 1 + x(OUT, m)

G is the Garner step and V the verify. Both are exact, and the job's charge is their sum.

Key preparation blocks
~~~~~~~~~~~~~~~~~~~~~~

The import and the key-generation sub-jobs share three blocks. P(h) writes R^2 and the blinding
pair of one prime and C is the consistency test, both counted with their call and return. T writes
the header:

  P(h) = a(CONST, h) + a(LSUB, h) + R(h) + Q(h) + 3 U + a(ZERO, h) + x(ENTROPY_IN, 2) + p(h) +
  4 a(COPY, h) + 10 + 14 (p(h) + a(COPY, h) + 1) + (8 h + 8) (5 p(h) + 9)

  U = a(ZERO, f_h) + a(COPY, h) + x(KEY_OUT, f_h)

  C = 3 + 2 a(ZERO, f_f) + x(ENTROPY_IN, 2) + 2 a(CONST, h) + a(LADD, h) + a(COPY, h) +
  2 (3 x(KEY_IN, e_h) + G + 2 p(h) + 5 a(COPY, h) + 5 + 14 (p(h) + a(COPY, h) + 1) +
  8 h (5 p(h) + 9)) + 4 x(KEY_IN, e_h) + G + 5 p(h) + 3 a(COPY, h) + a(CMP, h) + a(MODSUB, h) +
  a(LMUL, h) + a(LADD, m) + 2 + 2 x(KEY_IN, m) + q + 2 + R(m) + Q(m) + 4 p(m) + 5 a(COPY, m) + 6 +
  16 (3 p(m) + 7) + a(CONST, m) + a(CMP, m) + 2

  G = q + 2 + R(h) + Q(h)

  T = a(ZERO, 16) + 2 a(CONST, 1) + a(COPY, 1) + x(KEY_OUT, 16)

G loads a prime and forms its R^2 inside the test. The three lines of C are the random value, the
two half exponentiations, the qinv check with Garner recombination, and the check against N.

A key that fails the test leaves C at the jump after the failing compare. When qinv q = 1 mod p
fails, the test has taken

  C_1 = 3 + 2 a(ZERO, f_f) + x(ENTROPY_IN, 2) + 2 a(CONST, h) + a(LADD, h) + a(COPY, h) +
  2 (3 x(KEY_IN, e_h) + G + 2 p(h) + 5 a(COPY, h) + 5 + 14 (p(h) + a(COPY, h) + 1) +
  8 h (5 p(h) + 9)) + 4 x(KEY_IN, e_h) + G + 2 p(h) + a(COPY, h) + a(CMP, h) + 1

and when s^e = x fails, C - 1 (all of C but the return).

RSA_IMPORT
~~~~~~~~~~

  L = 2 + V + F + 2 (I + 1) + C + 2 + 2 (2 x(STAGE_IN, e_h) + q + P(h) + 1) + T

  V = 2 a(ZERO, m) + 2 x(STAGE_IN, e_h) + a(LMUL, h) + a(ZERO, f_f) + a(COPY, m) +
  x(STAGE_IN, 2) + 20

  F = 2 x(KEY_OUT, f_h) + 3 (a(ZERO, f_h) + x(STAGE_IN, e_h) + x(KEY_OUT, f_h)) + a(ZERO, f_f) +
  2 x(KEY_OUT, f_f) + 2

  I = 2 x(STAGE_IN, e_h) + q + a(ZERO, h) + x(ENTROPY_IN, 2) + 1 + M(h) + 2

V holds the checks, F the fields from the blob with d and N, and I the round of one prime up to the
jump after it. The import takes the same cycles for every valid key of a size.

Key-generation sub-jobs
~~~~~~~~~~~~~~~~~~~~~~~

  L_round = 5 + 2 x(KEY_IN, e_h) + q + a(ZERO, e_h) + x(ENTROPY_IN, b) + a(SHR, h) +
  a(CONST, h) + a(LADD, h) + a(COPY, h) + 1 + M(h)

  L_prep = 2 + K + C + 2 + 2 (2 x(KEY_IN, e_h) + q + P(h) + 1) + x(KEY_IN, m) + x(OUT, m) + 2 + T

  K = 3 a(ZERO, m) + 2 x(KEY_IN, e_h) + a(LMUL, h) + a(ZERO, f_f) + a(COPY, m) + x(KEY_OUT, f_f) +
  x(KEY_IN, 2) + a(COPY, 1)

with b = min(e_h, 32), the words of the witness. K forms N and loads e ahead of the test. Both are
exact.

Early ends
~~~~~~~~~~

A job that ends early is refunded to the cycles it used. L then is:

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - L
   * - opcode other than the four RSA operations
     - ``UNSUPPORTED``
     - 2
   * - ``RSA_MODEXP`` without ``PUBLIC``, ``RSA_CRT_SIGN`` without a half
     - ``BAD_FIELD``
     - 3
   * - ``RSA_MODEXP`` with l > n
     - ``BAD_SIZE``
     - 4
   * - message at or above N
     - ``OUT_OF_RANGE``
     - 4 + x(KEY_IN, m) + x(STAGE_IN, m) + a(CMP, m)
   * - Miller-Rabin candidate below 2^(n-1)
     - ``OUT_OF_RANGE``
     - 6 + 3 x(STAGE_IN, m) + q + a(CONST, m) + 2 a(LSUB, m) + a(ZERO, m) + a(CMP, m) + m
   * - verify mismatch
     - ``VERIFY_FAIL``
     - L_second - x(OUT, m)
   * - import check failed
     - ``KEY_INVALID``
     - 2 plus the steps of V run, up to the jump after the failing check
   * - import prime failed its round
     - ``KEY_INVALID``
     - 2 + V + F + I + Z for p, 2 + V + F + 2 I + 1 + Z for q
   * - ``RSA_IMPORT``, qinv q = 1 mod p failed
     - ``KEY_INVALID``
     - 2 + V + F + 2 (I + 1) + C_1 + Z
   * - ``RSA_IMPORT``, s^e = x failed
     - ``KEY_INVALID``
     - 2 + V + F + 2 (I + 1) + C - 1 + Z
   * - key preparation, qinv q = 1 mod p failed
     - ``KEY_INVALID``
     - 2 + K + C_1 + Z
   * - key preparation, s^e = x failed
     - ``KEY_INVALID``
     - 2 + K + C - 1 + Z
   * - transfer refused by the key port
     - ``KEY_SLOT``
     - 1 plus the steps run, up to the refused transfer
   * - ``abort_i`` seen
     - ``FAULT``
     - 2 plus the steps started up to and including the cycle it was seen, and x(KEY_OUT, e_h)
       more when the last of them is the r^e write-back of a CRT half

The import checks in V run in this order, each followed by its jump (1 cycle): the top-bit checks
of p, q and N (4 each), then the load of e (x(STAGE_IN, 2)) and its check (4). The discard step
takes

  Z = a(ZERO, f_f) + x(KEY_OUT, 16) + 11 x(KEY_OUT, f_h) + 2 x(KEY_OUT, f_f)

and ends the job. A failing key therefore costs less than a valid one of its size.

Figures
~~~~~~~

Costs of the default build (P = 8, M = 128, S = 1,025), computed from the formulas above:

.. list-table::
   :header-rows: 1

   * - n
     - first half
     - second half
     - Miller-Rabin
     - import
     - key-generation round
     - key preparation
     - modexp, e = 65537, used
     - modexp, l = 17, charged
     - modexp, l = n, charged
   * - 512
     - 20,363
     - 26,303
     - 60,968
     - 113,223
     - 20,492
     - 74,008
     - 4,270
     - 7,048
     - 56,267
   * - 1,024
     - 61,072
     - 74,381
     - 234,144
     - 356,899
     - 61,046
     - 236,612
     - 8,646
     - 14,259
     - 220,696
   * - 2,048
     - 234,968
     - 278,609
     - 1,477,352
     - 1,412,903
     - 234,278
     - 945,976
     - 26,406
     - 41,898
     - 1,408,830
   * - 4,096
     - 1,486,772
     - 1,649,313
     - 10,935,672
     - 8,952,143
     - 1,477,566
     - 5,998,224
     - 95,718
     - 147,321
     - 10,866,695

An RSA-2048 signature holds cores for 513,577 cycles, which gives 747 signatures per second on four
cores at 96 MHz.

The core testbench checks every job against ``srg_core_pkg::op_cost``, cycle for cycle for private
jobs and as a bound for public ones. ``make test-core`` covers 512, 576 and 1,024 bits, including
the key-generation sub-jobs and an import whose p fails its round. ``make test-core-full`` covers
2,048 and 4,096 bits, where the Miller-Rabin rounds, the imports and both CRT halves took exactly
the figures above and the public jobs stayed within their charge. The key-generation sub-jobs are
not simulated above 1,024 bits.

ECC operations
--------------

Every ECC job runs under the ECC sequencer (``srg_eccseq``), which issues one request at a time
like the RSA sequencer, so the cost is a sum of step cycles. The programs branch only on public
values (the curve, range checks of inputs, the bits of p - 2 and n - 2, and the digits of a
verify), so every private operation of a curve has exactly one cost. A signature that ends with
``RETRY`` or ``FAULT`` replaces each result transfer by an ALU copy of the same length and keeps
the cost of a successful one.

Let ``m`` be the curve words (8, 12, 17, and 8 for X25519), ``c`` the 32-bit words of a host
coordinate (8, 12, 18, 8), ``L`` the bit length of n (256, 384, 521) and ``b`` the field size
(256, 384, 521, 255). With the unit functions of ``srg_core_pkg``:

.. code-block:: text

   product    = mmul_cycles(m, P) + 1
   modular    = alu_cycles(ALU_MODADD, m) + 1          (2 m + 5)
   lin(s)     = alu_cycles(ALU_COPY, s) + 1             (s + 5)
   lmul(s)    = alu_cycles(ALU_LMUL, s) + 1             (s^2 + 8)
   in(s)      = xfer_cycles(XFER_KEY_IN, s) + 1         (staging and key reads alike)
   keyout(s)  = xfer_cycles(XFER_KEY_OUT, s) + 1
   out(s)     = xfer_cycles(XFER_OUT, s) + 1            (entropy reads alike)
   constant   = 6 m                                     (one ALU_CONST a word)
   bit read   = 4, control step = 1

   invert(bits, ones) = lin(m) + 2 + (bits - 1) (product + 6) + ones product
                        + (bits - 1 - ones) lin(m)
   scalar_mult        = 3 + 3 lin(m) + (L + 64) (27 product + 50 modular + 35 lin(m) + 6)
   ladder             = 255 (10 product + 8 modular + 11 lin(m) + 6) + invert(255, 252)
   mask               = 4 lin(1) + 2 lmul(1) for P-521, else 0

``ones`` counts the set bits of the exponent below its top bit: 127, 317 and 519 for p - 2 and
168, 287 and 394 for n - 2 of P-256, P-384 and P-521, and 252 for p - 2 of X25519. Every P-curve
private operation includes

.. code-block:: text

   common = 2 (QINIT_CYCLES + 1) + out(2) + lmul(m) + 2 lin(m + 2) + lin(2) + 6 lin(c)
            + scalar_mult + invert(b, ones_p)

and the programs add

.. code-block:: text

   ECDSA_SIGN    31 product + out(2 w') + 2 in(c) + 2 out(c) + 25 + 4 lin(c) + lin(2 w' - m)
                 + 39 lin(m) + 13 constant + 6 modular + 2 mask + invert(L, ones_n) + common
   ECDH          18 product + 3 in(c) + out(c) + 19 + 5 lin(c) + 25 lin(m) + 7 constant
                 + 4 modular + common
   ECC_IMPORT    18 product + in(c) + keyout(16) + 3 keyout(c) + 24 + 9 lin(c) + 26 lin(m)
                 + 2 lin(1) + lin(16) + 10 constant + 4 modular + keyout(pad(c))
                 + keyout(pad(2 c)) + common
   OP_KG_ECC_PUBLIC  as ECC_IMPORT with 2 keyout(c) + 2 out(c) in place of
                 3 keyout(c) + keyout(pad(c))

with ``w'`` = ceil((L + 64) / 64) and pad(s) = 16 ceil(s / 16) - s, the zeros written after a
record field of s words up to the end of its last slot. The zeros come from a register that the
setup cleared, in one transfer after d and one after the public point. The point of P-256 fills
its slot, so its padding transfer is skipped and keyout(pad(2 c)) counts as zero there. For X25519,
with all sizes at m = 8:

.. code-block:: text

   base          7 product + QINIT_CYCLES + 1 + out(8) + in(8) + 17 lin(8) + 3 constant + ladder
   X25519        base + in(8) + out(8) + 11 + 11 lin(1) + 3 lmul(1)
   ECC_IMPORT    base + 14 + lin(8) + 25 lin(1) + 5 lmul(1) + lin(16) + keyout(16) + 4 keyout(8)
   OP_KG_ECC_PUBLIC  as ECC_IMPORT with out(8) in place of two keyout(8)

The four transfers of eight words are d, its padding, u and its padding.

``ECDSA_VERIFY`` with ``z`` nonzero digits of (u1, u2) over its L bits uses

.. code-block:: text

   47 product + 2 (QINIT_CYCLES + 1) + 5 in(c) + 31 + 17 lin(c) + 75 lin(m) + 13 constant
   + 35 modular + mask + invert(b, ones_p) + invert(L, ones_n)
   + L (13 product + 21 modular + 10 lin(m) + 7) + z (14 product + 29 modular + 22 lin(m) + 1)

and is charged the bound z = L. The job's cost adds 2 and the scrub (8 M + 1) to each program, as
for RSA. ``op_cost`` computes these formulas from ``size_bits``.

ECC early ends
~~~~~~~~~~~~~~

A job that ends on a public check ends at once and is refunded the rest of its charge. A ``FAULT``
of an ECDH or of a public-key computation also ends at once, while the alarm is raised. The cycles
used up to each end follow from the programs as below. Every P-curve program first runs the curve
setup

.. code-block:: text

   setup = 2 (QINIT_CYCLES + 1) + 2 product + 5 constant + 6 lin(c) + 4 lin(m) + 2

The point check compares x with p, then y with p, and only then evaluates the curve equation. The
compares take the whole host coordinate (``c`` words), so a coordinate at or above p ends the job
at its compare whatever its value (y + p on P-521, for example, whose coordinate field has 576
bits). ``ECDSA_VERIFY`` checks r and s before it reads Q, in the order r = 0, r >= n, s = 0,
s >= n, and the first failing check ends the job.

.. code-block:: text

   ECDH, x >= p           setup + 2 in(c) + lin(c) + lin(m) + 6
   ECDH, y >= p           setup + 2 in(c) + 2 lin(c) + lin(m) + 7
   ECDH, off the curve    setup + 2 in(c) + 2 lin(c) + 7 lin(m) + 6 product + 2 modular + 7

   verify, range check k  setup + 2 in(c) + (k + 1) lin(c) + constant + k + 2
                          (k = 1 to 4 for r = 0, r >= n, s = 0, s >= n)
   verify, Q with x >= p  setup + 4 in(c) + 6 lin(c) + lin(m) + constant + 10
   verify, Q with y >= p  setup + 4 in(c) + 7 lin(c) + lin(m) + constant + 11
   verify, Q off curve    setup + 4 in(c) + 7 lin(c) + 7 lin(m) + 6 product + 2 modular
                          + constant + 11

   public key, d = 0      setup + in(c) + lin(c) + 4
   public key, d >= n     setup + in(c) + 3 lin(c) + constant + 5

The public-key lines hold for ``ECC_IMPORT`` (d from staging) and ``OP_KG_ECC_PUBLIC`` (d from
the record) alike.

When u1 G + u2 Q is the point at infinity (for example Q = G and e = n - r), the joint
multiplication runs over all L bits as usual, and the program then finds Z = 0 and ends with
``SIG_INVALID`` before the affine conversion:

.. code-block:: text

   verify, sum at infinity
       35 product + 2 (QINIT_CYCLES + 1) + 5 in(c) + 23 + 15 lin(c) + 60 lin(m) + 11 constant
       + 33 modular + mask + invert(L, ones_n)
       + L (13 product + 21 modular + 10 lin(m) + 7) + z (14 product + 29 modular + 22 lin(m) + 1)

This is the verify formula less 12 product + 2 modular + 15 lin(m) + 2 lin(c) + 2 constant +
invert(b, ones_p) + 8 for the conversion, its point check and the compare with r. ``z`` counts the
nonzero digits of (u1, u2) as for a full verify, so a model must compute u1 = e s^-1 and
u2 = r s^-1 mod n to predict this end. A verify whose finite sum does not match r also ends with
``SIG_INVALID``, but only after the compare, and uses the full verify formula.

The last point check of ECDH and of a P-curve public key sets ``FAULT``, and the job then ends
without writing its result:

.. code-block:: text

   ECDH, FAULT            18 product + 3 in(c) + 19 + 4 lin(c) + 24 lin(m) + 7 constant
                          + 4 modular + common
   public key, FAULT      18 product + in(c) + 21 + 7 lin(c) + 24 lin(m) + 10 constant
                          + 4 modular + common

The second line holds for ``ECC_IMPORT`` and ``OP_KG_ECC_PUBLIC`` alike. For X25519 (with ``base``
as above):

.. code-block:: text

   X25519, all-zero result          base + in(8) + 11 + 11 lin(1) + 3 lmul(1)
   ECC_IMPORT, FAULT                base + 12 + lin(8) + 23 lin(1) + 5 lmul(1)
   OP_KG_ECC_PUBLIC, FAULT          base + 11 + lin(8) + 23 lin(1) + 5 lmul(1)

The all-zero result ends with ``POINT_INVALID`` before the result transfer. The public-key
``FAULT`` is the result u = 0 of the ladder at u = 9, which only a datapath fault can give.
``ECDSA_SIGN`` has no early end. The job's cost adds 2 and the scrub (8 M + 1) to every line, as
for a full program, so the scrub is the only term that depends on M.

ECC figures
~~~~~~~~~~~

Core-busy cycles at the default build (eight PEs, M = 128), scrub included. The private figures
were measured by ``make test-core-ecc`` (P-256, X25519) and ``make test-core-ecc-full`` (P-384,
P-521), each over fifty random keys, and equal ``op_cost``. The P-384 and P-521 figures of
``ECC_IMPORT`` and ``OP_KG_ECC_PUBLIC`` include the zero padding of the record fields and come from
``op_cost`` and the program model, because ``make test-core-ecc-full`` has not been run since.
The verify figures are the formula above, which the word-level program model of ``make
check-programs`` reproduces cycle for cycle.

.. list-table:: Private operations
   :header-rows: 1

   * - Curve
     - ``ECDSA_SIGN``
     - ``ECDH``
     - ``ECC_IMPORT``
     - ``OP_KG_ECC_PUBLIC``
     - ``X25519``
   * - P-256
     - 890,124
     - 868,628
     - 868,978
     - 868,940
     -
   * - P-384
     - 1,752,968
     - 1,706,638
     - 1,707,107
     - 1,707,077
     -
   * - P-521
     - 3,314,999
     - 3,219,027
     - 3,219,659
     - 3,219,601
     -
   * - X25519
     -
     -
     - 212,911
     - 212,861
     - 212,639

.. list-table:: ``ECDSA_VERIFY``
   :header-rows: 1

   * - Curve
     - used (z nonzero digits)
     - charged bound
   * - P-256
     - 333,202 + 1,484 z
     - 713,106
   * - P-384
     - 704,960 + 2,070 z
     - 1,499,840
   * - P-521
     - 1,402,389 + 2,960 z
     - 2,944,549

The early ends of the P curves are given below. Those that inputs can reach were measured by
``make test-core-ecc`` (P-256) and ``make test-core-ecc-full`` (P-384, P-521), which check the
used cycles of every job against the program model. The ``FAULT`` ends cannot be reached with
valid inputs. The same targets provoke them on the core by forcing the sequencer's compare flag
low as the step after the last point check reads it, for ``ECDH``, ``ECDSA_SIGN``,
``ECC_IMPORT`` and ``OP_KG_ECC_PUBLIC``, and the program model fails the check in the same way.
``make check-early-ends`` checks every formula of the previous section against the program model
at two to eight PEs, with the final check forced to fail for the ``FAULT`` ends.

.. list-table:: Early ends
   :header-rows: 1

   * - End
     - P-256
     - P-384
     - P-521
   * - ``ECDH``, x >= p
     - 1,601
     - 1,827
     - 2,144
   * - ``ECDH``, y >= p
     - 1,615
     - 1,845
     - 2,168
   * - ``ECDH``, off the curve
     - 1,987
     - 2,371
     - 2,954
   * - ``ECDH``, ``FAULT``
     - 868,590
     - 1,706,588
     - 3,218,960
   * - verify, r = 0
     - 1,646
     - 1,896
     - 2,244
   * - verify, r >= n
     - 1,660
     - 1,914
     - 2,268
   * - verify, s = 0
     - 1,674
     - 1,932
     - 2,292
   * - verify, s >= n
     - 1,688
     - 1,950
     - 2,316
   * - verify, Q with x >= p
     - 1,778
     - 2,068
     - 2,475
   * - verify, Q with y >= p
     - 1,792
     - 2,086
     - 2,499
   * - verify, Q off the curve
     - 2,164
     - 2,612
     - 3,285
   * - verify, sum at infinity
     - 313,078 + 1,484 z
     - 657,590 + 2,070 z
     - 1,297,661 + 2,960 z
   * - public key, d = 0
     - 1,556
     - 1,768
     - 2,065
   * - public key, d >= n
     - 1,631
     - 1,875
     - 2,214
   * - public key, ``FAULT``
     - 868,715
     - 1,706,777
     - 3,219,227

A P-256 ``ECDSA_SIGN`` whose point check fails uses 890,124 cycles, the cost of a successful
one (``make test-core-ecc``). At the top level, ``make test-top`` (test ``ecc_fault``) forces the
check of one P-256 ``ECDH`` to fail on the two-core build (M = 64) and checks its charge of
868,078 cycles, the ``ECDH`` ``FAULT`` line.

An X25519 job with an all-zero result uses 212,627 cycles (measured by ``make test-core-ecc``). An
X25519 ``ECC_IMPORT`` that ends with ``FAULT`` uses 212,701 cycles and an ``OP_KG_ECC_PUBLIC``
212,700 (``make check-early-ends`` only).

At M = 64 (the 2,048-bit builds) every figure is 512 cycles lower. There the formulas give 1,089
cycles for a P-256 ``ECDH`` with x = p, and 636,078 for a P-256 verify whose sum is at infinity
with z = 218.
