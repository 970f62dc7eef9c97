Exponentiation core
===================

A core holds one job at a time. The sequencer (``srg_expseq``) runs the job's program and issues
three kinds of requests: Montgomery products to ``srg_mmul``, word-serial operations to
``srg_bnalu`` and transfers to the transfer engine. All three work on the core RAMs, addressed by
register. When the sequencer reports done, the core zeroes its RAMs and datapath registers and
then reports the end of the job to the scheduler.

We keep every request on a fixed cycle count for its size, and the scrub takes the same number of
cycles for every job, so the time a private job holds a core depends only on its operation and
size.

RAMs
----

Let ``M`` be ``max_operand_bits / 32`` (128 at the default build).

.. list-table::
   :header-rows: 1

   * - RAM
     - Type
     - Words
     - Contents
   * - modulus
     - single-port
     - 2M
     - slot 0 at 0, slot 1 at M
   * - operand A, B
     - single-port
     - 8M each
     - eight registers each
   * - result C, D
     - 1R1W
     - 4M each
     - four registers each

Word ``w`` of a register reference ``(bank, index, base)`` is at ``index * M + base + w`` of the
bank's RAM. A product writes its result register in C and the same register in D (C - p), and the
sequencer keeps track of the bank holding the reduced value.

Port mapping
------------

The core turns every logical stream into a RAM port access by adding the register address and
selecting the RAM from the request's bank. The requests are latched at their handshake, so the
mapping stays fixed while a request runs.

.. list-table::
   :header-rows: 1

   * - Client
     - Reads
     - Writes
   * - multiplier
     - modulus slot, B source, A source, feedback register
     - feedback register, result in C and in D
   * - ALU
     - x, y, modulus slot
     - destination register
   * - transfer engine
     - target register
     - target register or modulus slot
   * - exponent reads
     - A or B, address within the bank
     -
   * - scrub
     -
     - every RAM

A single-port RAM serves one read or one write a cycle. A 1R1W RAM serves one read and one write.
There is no arbitration. A second claim on a port in the same cycle is a sequencing fault, and an
assertion in ``srg_core_rams`` reports it. The sequencer must therefore place concurrent streams
in different RAMs, for example an ALU operation on A and C beside a squaring of a B register.
Exponent reads are issued only while no request runs.

The pass feedback of a product has m + 1 words. At m = M its top word would fall on word 0 of the
next register (or past the end of the bank), so the core keeps that one word in a flop and serves
it in place of the RAM. The feedback register therefore needs only M words in its bank.

ALU
---

The ALU reads word ``i`` of its operands in one cycle, registers the read data in the next, and
computes and registers the result word in the third. The write goes out in the fourth cycle. Add
and subtract chains keep their carry in a flop from word to word. The shift walks the words from
the top down, so the bit shifted in comes from the word read before.

Modular operations run two passes over the words. The first pass computes only the final carries
of ``x + y`` and ``x + y - p`` (or of ``x - y``), and the second pass writes the chosen value word
by word. We took this over writing both candidates to C and D because the result then lands in
exactly the destination register, in any bank, and the sequencer does not track a second bank for
ALU results. It costs m cycles per operation, which is small against the products.

The long multiply walks the columns of the schoolbook product, one 32x32 product a cycle. The
product is split into four 16x16 partial products in one stage and summed in the next. The
accumulator keeps the low and high halves of the products in two sums with guard bits, and at the
end of a column it writes the low word and carries the rest into the next column. The result has
2m words at words 0 to 2m - 1 of the destination, which reach into the next register when m is
above M / 2.

Operation rules, checked by assertions:

- x and y must be in different RAMs when both are read.
- A destination in A or B must not be in the bank of an operand it reads.
- The long multiply's destination must differ from x and y.
- Modular operations expect x and y below p.

.. list-table:: ALU operations (cycles from the accepting cycle to ``done``, both included)
   :header-rows: 1

   * - Operation
     - Result
     - Flags
     - Cycles
   * - ``ALU_MODADD``
     - (x + y) mod p
     -
     - 2m + 4
   * - ``ALU_MODSUB``
     - (x - y) mod p
     -
     - 2m + 4
   * - ``ALU_MODDBL``
     - 2x mod p
     -
     - 2m + 4
   * - ``ALU_CMP``
     - no write
     - ``less`` (x < y), ``equal``
     - m + 4
   * - ``ALU_COPY``
     - x
     -
     - m + 4
   * - ``ALU_SHR``
     - x >> 1
     -
     - m + 4
   * - ``ALU_CONST``
     - constant in word 0, zero above
     -
     - m + 4
   * - ``ALU_ZERO``
     - 0
     -
     - m + 4
   * - ``ALU_LADD``
     - (x + y) mod 2^32m
     - ``borrow`` holds the carry out
     - m + 4
   * - ``ALU_LSUB``
     - (x - y) mod 2^32m
     - ``borrow``
     - m + 4
   * - ``ALU_LMUL``
     - x y, 2m words
     -
     - m^2 + 7

``req_ready`` is low from the cycle after the handshake through the ``done`` cycle. The flags are
zeroed when an operation is accepted, are valid from its ``done`` until the next operation is
accepted, and read zero after a clear.

Transfers
---------

Host-side words are 64 bits. Each one becomes two RAM words, low half first, and offsets count
64-bit words.

The staging and key store ports are used only on the core's own frame phase, one 64-bit word per
frame. Read data may return up to ``FRAME_LEN`` cycles after the request, and the engine writes it
to the RAM at a fixed distance from the request, so neither the RAM port use nor the transfer time
follows the latency. A transfer ends on a fixed cycle whatever frame phase it was accepted on, so
it does not depend on when the sequencer issues it.

- The staging address is the job's ``stage_base`` plus the offset plus the word count, wrapping at
  ``STAGE_WORDS``.
- Key words are read from slot ``key_slot + offset / 8``, word ``offset mod 8``, onwards. An error
  response on any word sets ``error`` in the transfer's response, and the words read as zero.
- The output slot, the hand-over entry and the entropy buffer take one 64-bit word every two
  cycles.

.. list-table:: Transfers (cycles from the accepting cycle to ``done``, both included, n = m / 2)
   :header-rows: 1

   * - Operation
     - From
     - To
     - Cycles
   * - ``XFER_STAGE_IN``
     - staging
     - register or modulus slot
     - 5n + 9
   * - ``XFER_KEY_IN``
     - key store
     - register or modulus slot
     - 5n + 9
   * - ``XFER_KEY_OUT``
     - register
     - key store
     - 5n + 10
   * - ``XFER_OUT``
     - register
     - output slot
     - m + 3
   * - ``XFER_HO_OUT``
     - register
     - hand-over entry
     - m + 3
   * - ``XFER_HO_IN``
     - hand-over entry
     - register
     - m + 3
   * - ``XFER_ENTROPY_IN``
     - entropy buffer
     - register
     - m + 3

The entropy buffer holds ``ENTROPY_WORDS`` words, filled in arrival order from the dispatch on.

Job timing and scrub
--------------------

A job is dispatched on ``FRAME_DISPATCH_PHASE`` while ``idle_o`` is high, and the sequencer starts
in that cycle. ``done_o.used`` counts every cycle from the dispatch cycle to the cycle of
``done_valid_o``, both included, and ``idle_o`` rises in the next cycle.

The scrub starts in the cycle after the sequencer's ``done``. Its first cycle issues
``MMUL_CLEAR`` and clears the ALU, the transfer engine and the entropy buffer. The response to
``MMUL_CLEAR`` is not passed to the sequencer. It then writes zero
to one address of every RAM per cycle, all RAMs in parallel, over the depth of the operand banks.
We zero every word rather than the words a job can reach, because packed registers (``base``) can
place a job's values anywhere in a bank.

.. code-block:: text

   scrub_cycles = 8 M + 1
   used         = (sequencer done cycle - dispatch cycle + 1) + scrub_cycles

The sequencer must report done only after its last request has finished. An assertion checks
this, because a request still running would delay the scrub.

An ``abort_i`` pulse is held until the job ends. The sequencer registers it and takes it only at
a step boundary, the cycle in which it would start its next step. A step that has started always
runs to its end, and so does a step that starts in the cycle the abort arrives. The sequencer then
ends with ``FAULT``, and the core scrubs as usual and reports the job with ``aborted`` set and the
cycles it used.

An abort therefore waits for at most one step. The longest RSA step is the longer of a full-size
product and the half-size plain multiplication (``ALU_LMUL`` on h = n / 64 words, run by a CRT half,
an import and key preparation), which by the step durations of "RSA operation costs" (section Cost)
are p(m) and a(LMUL, h) = h^2 + 8. At 4,096 bits ``ALU_LMUL`` is the longer on the eight-PE builds,
4,104 cycles, and the product on the ``two_pe`` build, 8,271 cycles. The ECC sequencer takes an
abort by the same rule. Its longest step is ``ALU_LMUL`` at the curve size, 297 cycles for P-521.

A started write-back of a CRT half's blinding pair is the one exception. Its r^-1 transfer carries
the ``held`` bit, and the sequencer takes no abort at the boundary before a held step. An abort that
arrives as the r^e write starts or while it runs is taken after the r^-1 write, at most two
``XFER_KEY_OUT`` steps of a half-size field later (171 cycles each at 4,096 bits), so a valid
record never holds half of a pair update. The ECC programs have no held step.

An abort that arrives during the scrub marks the job aborted without shortening the scrub. The core
clears its abort flag in the report cycle, because the sequencer of the next job samples the flag
in the dispatch cycle.

RSA programs
------------

The RSA programs are written in ``rtl/core/gen/expseq_asm.py``, which assembles them into the
constant table of ``srg_expseq_rom``. ``make rom`` rewrites the table, and ``make check-rom`` (part
of ``make lint``) fails when the committed table differs from what the source gives. Every entry
point and every jump or call target is a named address in the table (``PC_ROUND_TAIL``,
``PC_SIGN_SQUARE``), so the table never holds a bare target. The programs and their costs are
described in "RSA operation costs".

Key-generation sub-jobs
~~~~~~~~~~~~~~~~~~~~~~~

The key generator sends two internal opcodes to the cores through the scheduler. Both work on a
record in the key store, starting at ``key_slot``, and take ``size_bits`` as the modulus size n. A
prime field holds an n/2-bit value. Neither job reads staging, and both run the private schedules
whatever ``is_public`` says.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Operands
     - Entropy words
     - Result
   * - ``OP_KG_MR_ROUND``
     - the candidate in the p field (``exp_bits`` bit 0 clear) or the q field (bit 0 set)
     - min(ceil(n / 128), 16), the witness
     - status ``OK`` and result code 1 for a probable prime, 0 otherwise. A candidate below
       2^(n/2 - 1) completes with ``OUT_OF_RANGE``.
   * - ``OP_KG_RSA_PREP``
     - p, q, dp, dq and qinv in their fields (the d field zero), e in bits 63:32 of header word 0,
       the header not yet valid
     - 3, the blinding factors of p and q, then the value of the consistency test
     - N (n bits) in the output slot from word 0, and the record completed with N, R^2 mod p and q,
       the blinding pairs and a valid header. A key that fails the consistency test completes
       with ``KEY_INVALID``, its record written with zero and nothing in the output slot.

The round runs the Miller-Rabin schedule of every private round, so its cost is the same for every
candidate of a size. Its witness is a = (b >> 1) + 2, where b is the integer formed by the first
min(n / 64, 32) 32-bit words of the entropy words, word 0 least significant. This puts a in
[2, 2^(n/2 - 1) + 1], which lies inside [2, w - 2] for every candidate above 2^(n/2 - 1) + 2, such
as one with its top two bits set. The witness does not cover the whole range. For a candidate with
its top two bits set it reaches between half and two thirds of it, and for primes above 1,024 bits
it stays below 2^1023 + 2, because a job holds at most 16 entropy words.

Key preparation runs the steps of the import after the blob checks: N = p q, the consistency test,
R^2 and the pairs, N to the output slot, then the header. The exact costs are L_round and L_prep in
"RSA operation costs", section Key-generation sub-jobs.

ECC sequencer
-------------

ECC jobs (``ECDSA_SIGN``, ``ECDSA_VERIFY``, ``ECDH``, ``X25519``, ``ECC_IMPORT`` and the
key-generation sub-job ``OP_KG_ECC_PUBLIC``) run under ``srg_eccseq`` instead of ``srg_expseq``.
The core picks the sequencer by opcode at dispatch and passes each unit's responses only to the
sequencer that runs. Both use the same multiplier, ALU, transfer engine and RAMs, with the same
step timing: an issued step lasts its unit's cycles plus one and a control step one cycle.

The ECC sequencer adds two things to the core. Curve constants come from a table in the sequencer
(``srg_ecc_curves_pkg``) and are written one word per ``ALU_CONST``, and ``alu_to_mod`` sends such
a write to the modulus RAM, so p goes to slot 0 and n to slot 1 without a transfer. Scalar bits
are read over the exponent read port between requests.

Registers
~~~~~~~~~

Operand registers are 20 words apart, 24 in bank A and 24 in bank B, so they fit the operand
banks of every build. The result registers R0 to R2 are those of the multiplier (R3 takes the
pass feedback). The sequencer tracks which result bank holds each of them after a product or an
ALU step only, so no program may load a result register by a transfer. ``make test-core-ecc``
checks the program table for this before it runs, and ``srg_eccseq`` asserts it.

.. list-table::
   :header-rows: 1

   * - Registers
     - Contents
   * - A0, A1, A2
     - b, 1 and 1 in Montgomery form (also Z of the base point)
   * - A3, B12
     - base point x and y in Montgomery form, or x1 and a24 of the ladder
   * - B9, B10, B11
     - R^2 mod the modulus in use, p, zero
   * - B13, A7, A8
     - work registers
   * - B14, A5, A6
     - scalar read bit by bit (blinded, up to 19 words), u2 of a verify, exponent of an inversion
   * - A18 to A23, B18 to B23
     - current and other point (X, Y, Z), or (x2, z2) and (x3, z3) of the ladder, swapped by the
       select bit
   * - B0 to B8
     - verify table (G, Q, G + Q), or the values a signature keeps
   * - A4, A15 to A17
     - values kept across calls
   * - A9 to A14, B15 to B17
     - intermediate values of the point formulas

The select bit exchanges register k with k + 3 in A18 to A23 and B18 to B23. The table selectors
TX, TY and TZ name the entry of the current digit of a verify. Both are applied to register
numbers, so a secret bit chooses an address and never a branch.

Programs
~~~~~~~~

The assembler (``rtl/core/gen/eccseq_asm.py``) places the point formulas on the registers with a
small allocator and writes ``srg_eccseq_rom.sv``, whose entry points and branch targets are named
``PC_*``. ``make check-programs`` runs the table on a word-level model of the datapath against
Python's cryptography, and ``make check-ecc-rom`` checks that both generated tables are current.

- Point arithmetic on the P curves uses the complete formulas for a = -3 of "Complete addition
  formulas for prime order elliptic curves" (Renes, Costello, Batina), algorithm 4 for addition
  (14 products) and algorithm 6 for doubling (13 products), in projective Montgomery form.
- The private scalar multiplication runs double and add always over the L + 64 bits of k + t n,
  t one entropy word. The doubling updates the current point, the sum goes to the other slot,
  and the scalar bit is XORed into the select bit.
- Affine results use Fermat inversion. The square and multiply runs over the public exponent
  p - 2 (or n - 2), so its products follow the curve, not the data.
- A point check takes x and y below p (compared over the whole host coordinate) and tests
  y^2 = x^3 - 3 x + b in Montgomery form.
- ``ECDSA_SIGN`` reduces the nonce E = E_lo + 2^(32 m) E_hi as E_lo R + E_hi R^2 in Montgomery form
  modulo n, and r = x mod n as a product with R^2 mod n and one with 1. Flags record a zero
  nonce, r or s (``RETRY``) and a failed nonce point check (``FAULT``). The end step reports the
  status from the flags, and both ends take the same cycles.
- ``ECDSA_VERIFY`` checks r and s, then Q, builds the table with one addition, and runs a joint
  double and add over L bits that skips zero digits. Z = 0 at the end is ``SIG_INVALID``.
- ``X25519`` runs the RFC 7748 ladder with the clamping applied as bits are read, from
  (lambda u : lambda). The imports clamp the stored scalar with ALU word operations.
- ``ECC_IMPORT`` and ``OP_KG_ECC_PUBLIC`` write d (import only), the public point and the header
  last, with the header fields from the curve. After d and after the point, one transfer writes
  zeros from a register cleared in the setup up to the end of the field's last slot, so every
  word of the record is written. The point of P-256 fills its slot and skips that transfer. The
  key store learns of the record from the queue manager when the job completes with ``OK``.

Values of P-521 that end inside a word (the 521-bit hash and the 585-bit nonce) are masked with
two one-word long multiplies, because the ALU has no logic operations.

The cost formulas and figures are in "RSA operation costs", section ECC operations.

Verification
------------

``make test-bnalu`` runs the ALU alone against a Python model, 434 cases over every operation at m
from 1 to 128, and checks each result, flag, write count and cycle count.

``make test-core`` runs two cores of the default build against models of staging, the key store,
the hand-over entries and the output slots. Its cases are drawn at test time from a fixed seed,
with keys from Python's cryptography and expected values from the C reference model. It covers
512, 576 and 1,024 bits:

- modular exponentiation, including a base at or above the modulus and short moduli,
- Miller-Rabin rounds with s from 1 to 100, the chain reaching w - 1 on its last squaring, and
  every private round of a size at one cost,
- imports of 50 keys at 512 bits and two at each other size, and invalid keys (short p, bad e, a
  composite p, dp + 2, a wrong qinv, p = q), which complete with ``KEY_INVALID`` and leave either
  no key write or a record that reads back zero,
- CRT signatures with a message divisible by p or q, q > p with s_q >= p, m = N - 1, N and N + 1,
  a refused key slot, both halves on one core, and aborts,
- the key-generation round on both prime fields and key preparation, valid and with dp + 2.

Every private job must take exactly its charge, and every job of one kind and size the same
cycles. ``make test-core-full`` runs the same checks at 2,048 and 4,096 bits on fewer cases
(modular exponentiation, Miller-Rabin, two keys of each size with their imports and signatures, and
one import with dp + 2). It takes about 140 million cycles, ran in 1,048 s in the simulator, and is
not part of CI.

``make test-core-ecc`` drives one core with the P-256 and X25519 jobs of ``dv/core_ecc/cases.py``.
Results are checked against Python's cryptography and, for signatures, against the exact r and s
that the specification gives for the entropy words. The directed cases cover a scalar and a nonce
of n - 1, a nonce of zero, an addition of equal points inside the scalar multiplication, r and s of
0 and n, a verify whose sum is infinity, an off-curve point, a coordinate at p, X25519 low-order
inputs and the RFC 7748 vectors and twist points with fresh entropy. Ten random keys and messages
per private operation must give equal core-busy cycles, equal to ``op_cost``.
``make test-core-ecc-full`` (outside CI) adds the directed cases of P-384 and P-521 and runs fifty
random keys and messages per private operation on every curve, which is the run that shows the
equal cycles over fifty keys. ``make test-core-ecc-verilator`` runs the CI jobs under Verilator
from random register values.

``make synth-eccseq`` synthesizes the sequencer alone at the slow corner: 6,807 cells, and the
10.42 ns clock is met by the layout estimate.
