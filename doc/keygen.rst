Key generation
==============

``srg_keygen`` generates RSA and ECC keys for the partitions. It has one context per partition, one
step executor shared by the contexts, and a sub-job port into the scheduler. The executor holds
the trial-division engine (``srg_keygen_sieve``) and the divstep engine (``srg_keygen_divstep``),
reaches the key store on the shared phase of the frame, and draws words from the key-generation
entropy FIFO. Every core cycle of a generation is a sub-job that the scheduler dispatches and
charges as a job of the requesting partition. The rules seen at the ports are in the
interface specification (section Key generation).

Contexts
--------

A context holds only the state of its request. The numbers are in the record's own slots, so no
value of one partition sits in storage that another context can address. The executor's working
registers and the divstep engine's RAM are cleared after every step.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``active``, ``reset``, ``completed``, ``out``
     - 4
     - busy, partition reset seen, final sub-job ended, a sub-job with the scheduler
   * - ``rsa``, ``curve``, ``size_bits``, ``exponent``
     - 57
     - the request
   * - ``job_id``, ``base``, ``length``
     - 20
     - completion and record
   * - ``step``, ``prime``, ``rounds``
     - 9
     - position in the generation (p or q, rounds passed)
   * - ``swap``
     - 1
     - the kept q lies above p
   * - ``draw``
     - 9
     - words drawn, order against n and nonzero flag of a draw that yielded
   * - ``status``
     - 8
     - status of a failed generation
   * - ``carried``
     - 48
     - cycles of the request's sub-jobs so far

A context moves through the steps below. Steps in the first group run on the executor and steps
in the second are sub-jobs.

.. list-table::
   :header-rows: 1

   * - Step
     - Where
     - Work
   * - ``STEP_CLEAR``
     - executor
     - zero every word of the record; a refused write ends the request with ``KEY_SLOT``
   * - ``STEP_DRAW``
     - executor
     - a prime candidate or a scalar into its field, most significant word first, in one or more
       turns
   * - ``STEP_SIEVE``
     - sieve
     - small primes, y = (p - 1) mod e into word 0 of the dp or dq field, q clear of p
   * - ``STEP_INVERT``
     - divstep
     - x = y^-1 mod e at 32 bits, e - x back into the same word
   * - ``STEP_EXACT``
     - divstep
     - dp or dq = (1 + (p - 1)(e - x)) / e
   * - ``STEP_SWAP``
     - executor
     - p with q and dp with dq, exchanged when q lies above p and written back unchanged otherwise
   * - ``STEP_QINV``
     - divstep
     - q^-1 mod p at ``n/2`` bits
   * - ``STEP_HEADER``
     - executor
     - header words 0 and 1
   * - ``STEP_ZERO``
     - executor
     - zero and read back every word after a failure or a reset
   * - ``STEP_ROUNDS``
     - sub-job
     - ``KG_MR_ROUND`` on the p or q field (``exp_bits`` bit 0)
   * - ``STEP_FINAL``
     - sub-job
     - ``KG_RSA_PREP`` or ``KG_ECC_PUBLIC`` under the request's job id
   * - ``STEP_FINISH``
     - scheduler
     - a finish record that completes a failed request without a core

A rejected candidate goes back to ``STEP_DRAW`` of the same prime. An ECC scalar out of range does
the same. The record's d field is never written after the clear, so it reads zero as after an
import (`d and e`_).

Step executor
-------------

``srg_keygen_exec`` runs one step of one context at a time and takes the contexts in ring order.
Every step is bounded by its size. The divstep operations run in ``srg_keygen_exec_div``, which
loads the operands, runs the engine, writes the result back and waits for the scrub. A partition
reset is taken between record accesses of a clear, a sieve, a result write-back, a header or an
exchange. A divstep operation in flight runs to its response and is then released, so the engine
always ends with its scrub.

A draw never waits for entropy. A context in ``STEP_DRAW`` is offered to the executor only while
the key-generation FIFO holds a word (or the health latch is set). The draw then takes words as
long as the FIFO has them. When it runs dry, the step ends as a yield, and the context keeps the
number of words drawn and, for an ECC scalar, the comparison with n so far. Its next turn goes on
from the next word, and the other contexts' steps run in between.

The key store is reached through one access in flight. The request stays up until the shared
phase grants it, and the response comes back three cycles later, before the next shared phase. A
sequence of accesses therefore runs at one word every 5 cycles, and slower only while the key
store's own zeroization engine holds the shared phase.

Each key-store response of an operand is loaded into the divstep engine in the cycle it arrives,
and results go back to the record word by word. The operand selects are those of the engine's
package (``DIV_LOAD_F``, ``DIV_LOAD_G``, ``DIV_LOAD_C``, ``DIV_LOAD_E``).

.. list-table::
   :header-rows: 1

   * - Step
     - Operation, bits
     - Operands
     - Result
   * - ``STEP_INVERT``
     - ``DIV_INVERSE``, 32
     - f = e, g = y from word 0 of the dp or dq field
     - e - x into the same word
   * - ``STEP_EXACT``
     - ``DIV_EXACT``, ``n/2``
     - a = p - 1 (bit 0 cleared on load), c = e - x, e
     - dp or dq field
   * - ``STEP_QINV``
     - ``DIV_INVERSE``, ``n/2``
     - f = p, g = q
     - qinv field

The engine wants g below f. This holds for the 32-bit inversion because y is a residue, and for
qinv because the exchange has put the larger prime into the p field.

Exchange
--------

A q on either side of p is kept, as long as it is clear of p. The sieve of q reports on which
side it lies, and the context keeps that bit. After dq, ``STEP_SWAP`` reads word i of p and of q,
writes each back into the other field when q lies above p or into its own field otherwise, and
then does the same for dp and dq. The step makes the same accesses either way, 4 frames for each
word of the two pairs, so its length does not show the order of the primes.

We exchange rather than draw q again until it lies below p. That rule failed for a p near the
bottom of its range: with p = 0xC00C99DC... the chance that a q candidate fell below p was about
1 in 1,300, and one RSA-512 generation on the fixed seed drew q candidates for millions of cycles
without a Miller-Rabin round (``test-keygen``, ``low_p``, reproduces the case).

Trial division
--------------

``srg_keygen_sieve`` takes the candidate most significant word first and shifts in 2 bits a cycle,
32 cycles a word. It keeps one residue per odd prime from 3 to 251 (53 lanes) and one residue by e.

- A small-prime lane forms r 4 + b, which stays below 2^10, and reduces it with its Barrett
  constant floor(2^10 / prime). For these primes and values the estimate is never more than one
  below the quotient, so one conditional subtraction finishes it.
- The e lane shifts and subtracts twice a cycle, with no divide operator, because e changes with
  every request and a precomputed constant would need a division of its own.
- A candidate is composite when any small-prime residue is zero, and y = (candidate - 1) mod e comes
  from the e residue.
- For q, the top two words of p are read first. The 129-bit differences of the top words of p and
  q, taken both ways at once, give the distance check and the order of p and q. Both results are
  registered, which is safe because every word keeps the sieve busy for 32 cycles.

d and e
-------

We store no d. No operation reads the d field: signatures use dp, dq and qinv, and the consistency
test and verify-after-sign use e and N. Forming d = e^-1 mod lcm(p - 1, q - 1), as FIPS 186-5
(Appendix A.1.1) describes, would need a product of n bits and a gcd of p - 1 and q - 1, both on
the shared executor, for a value that is never used. The d field therefore stays zero, as after
``RSA_IMPORT``, and the key is held in its CRT form. The check d > 2^(n/2) of the same appendix
is not made. The chance that a random key would fail it is of the order of 2^(-n/2).

The generator accepts every odd e from 3 to 2^32 - 1. FIPS 186-5 asks for 2^16 < e < 2^256, so
an e at or below 2^16 (e = 3 among them) gives a key outside FIPS 186-5. We keep such e because
review case K3 asks for generation with e = 3, and the specification states the exception.

Sub-jobs and the scheduler
--------------------------

The context issues one sub-job at a time. The issue register holds its offer until the scheduler
takes it, also across a partition reset, so every sub-job taken in has exactly one end report.

The scheduler keeps one waiting sub-job per partition, which goes ahead of the partition's queue.
It is taken only on frame phases 0 to 2, so the snapshot read by the pick on phase 4 already sees
the head it replaces. From there it follows the rules of any head job: the entropy check and
reject, the deficit charge at dispatch and the refund at the end. A generation request at the head
of a queue is handed to its context without a core or a charge, as soon as the context is free.

.. list-table::
   :header-rows: 1

   * - Sub-job end
     - Key generator
     - Guard and completion
   * - round
     - status, result code and cycles used
     - job end with ``drop`` set, which frees the output slot
   * - final sub-job
     - status and cycles used
     - job end with ``charged`` = cycles used + ``carried``
   * - finish record
     - its status
     - job end with no slot, ``charged`` = ``carried``
   * - entropy reject
     - ``ENTROPY``
     - as above for a final sub-job, dropped for a round
   * - dropped by a partition reset before dispatch
     - ``aborted``
     - none

Delivery of e
-------------

The queue manager stages e like any operand, as the single ``src0`` word of an ``RSA_KEYGEN``.
Between the scheduler and the key generator, ``srg_keygen_fetch`` holds the request and reads that
word from staging at the job's ``stage_base`` on the shared frame phase, which no core uses. It then
hands the request over with e (``kg_req_t``). An ECC request is handed over in the next cycle.

We read staging rather than carry e in the job record. A field of the record would widen every
entry of the scheduler's queue RAM by 32 bits, although e is needed by at most one request at a
time. The read costs one held job record, a 32-bit register for e, a four-state control and one
more requester on the staging read port.

In the cycle the context takes the request, ``srg_keygen_fetch`` also gives the staged word back
to the queue manager (``stage_release_t``, by partition and job), which frees it as it would at
the job's result. The context keeps e from then on, so a generation holds no staging while it
runs and the partition's later jobs have the whole region. An ``ECC_KEYGEN`` stages nothing and
its release frees nothing. The final sub-job's result later finds no staging held for the job.
The release is tested in ``make test-keygen-fetch``, with models of the staging port and the
contexts.

While a request is held, every context reads as busy to the scheduler, so requests are handed
over one at a time. This adds at most ten cycles to the start of a generation. A partition
reset drops a held request, which then writes no completion. A ``src0`` word of 2^32 or above is
passed on as e = 0, so the context ends the request with ``KEY_INVALID``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Function
   * - ``req_valid_i``, ``req_i``
     - in
     - request from the scheduler (``kg_req_t``: the job and e), only to a free context
   * - ``free_o``
     - out
     - one bit per partition, its context is free
   * - ``sub_valid_o``, ``sub_ready_i``, ``sub_o``
     - out, in, out
     - sub-job (``kg_sub_t``), held until taken
   * - ``sub_end_valid_i``, ``sub_end_i``
     - in
     - end of a sub-job (``kg_sub_end_t``)
   * - ``key_req_o``, ``key_gnt_i``, ``key_rsp_i``
     - out, in, in
     - key store, shared phase
   * - ``install_o``, ``install_ready_i``
     - out, in
     - the record is valid; held until taken, with the context busy until then
   * - ``entropy_valid_i``, ``entropy_ready_o``, ``entropy_word_i``, ``entropy_fail_i``
     - in, out, in, in
     - key-generation FIFO and the health latch
   * - ``part_reset_i``, ``part_idle_o``
     - in, out
     - partition reset, and the context's part of the reset drain
   * - ``alarm_o``
     - out
     - cause ``ZEROIZE`` when a read-back after a failure is nonzero

Synthesis
---------

Synthesis of ``srg_keygen`` with its divstep engine at the slow corner (``make synth-keygen``)
meets 96 MHz with 0.24 ns to spare by its layout estimate, in 141,004 cells, of which 21,091 are
registers. The latest path runs from the sieve's top words to its registered distance check. The
next ones run from ``entropy_fail_i`` through the executor's pick to the word index (0.26 ns), and
through the divstep engine's multipliers (0.27 ns). The sieve's y reaches the key-store request
with 0.49 ns to spare. The constraints (``syn/srg_keygen.sdc``) take 3 ns for every input and
output, since they all come from or go to registers of the neighbouring units.

Verification
------------

``make test-keygen`` runs ``dv/keygen`` with models of the scheduler and cores, the key store, the
entropy FIFO and the divstep engine. The model cores answer a round with a Miller-Rabin written in
the testbench, ``KG_RSA_PREP`` with N = p q and a CRT signature checked against N, and
``KG_ECC_PUBLIC`` with the public key from libcrypto. Directed entropy streams, written at test
time by ``dv/keygen/keygen_cases.py`` from a fixed seed, lead each RSA-512 generation through a
trial-division reject, a composite that only a round catches, a gcd(p - 1, e) reject and a q too
close to p, and the test checks that the primes kept are the ones the stream leads to. Afterwards
the same script checks every generated key with its own Miller-Rabin and arithmetic (p above q,
a zero d field) and loads it with Python's cryptography (RSA with the CRT values and a d it
forms itself, ECC as Q = d G).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``rsa_e65537``, ``rsa_e3``
     - RSA-512 from directed streams (q above p with e = 65537, so the fields are exchanged, and
       below p with e = 3), 28 entropy words taken, 16 sub-jobs, result equal to the N field, one
       install
   * - ``low_p``
     - p the smallest prime of the candidate shape, then q from the seed: completion within
       2 million cycles, with p in the q field after the exchange
   * - ``ecc``
     - P-256 from a stream with a scalar at n and a zero scalar, then X25519, P-384, P-521
   * - ``two_partitions``
     - RSA-512 and RSA-576 (a 32-bit top word) at once, with P-384 completing during both
   * - ``slow_entropy``
     - one word every 40 cycles while RSA-512 and P-256 generations draw: both complete, draws
       yield, and the executor never spends two cycles in a draw without a word
   * - ``part_reset``
     - reset in the rounds of one partition: record zero, no completion or install, context free;
       the other partition completes
   * - ``entropy_fail``
     - health latch during the rounds: ``ENTROPY`` and a zero record
   * - ``not_owned``
     - one slot of the record owned by another partition: ``KEY_SLOT``, that slot untouched
   * - ``bad_exponent``
     - e = 4: ``KEY_INVALID``, nothing written

Every test checks that the completion's ``charged`` equals the cycles the model cores used for
the request. A monitor checks that every divstep operation of one kind and size takes the same
cycles. The divstep engine itself runs in these tests (``KEYGEN_DIVSTEP`` names its list). The
32-bit inversion ran on 263 inputs in 293 cycles each, and the 256-bit one on 6 inputs in 1,990
cycles. The longest steps measured at RSA-576 were the qinv inversion (2,392 cycles) and the
exchange (203 cycles), and the zeroization of an RSA-512 record took 1,125 cycles.

The old rule that drew q again until it lay below p fails ``low_p``: a copy of the earlier design
gave no completion within the 2 million cycles.

Generation time
---------------

``kg_monitor`` (``dv/keygen``) is bound into the key generator in the unit and top-level
testbenches and prints, for every RSA generation, its cycles from the hand-over to the free
context, the cycles with a sub-job out, the cycles the cores reported, the executor's cycles and
the candidates drawn. The top-level testbench offers an entropy word in 3 of 4 cycles on average.
No draw yielded in the run below (``make test-top-small-kg_rsa_e65537`` at commit ed38c79), so
entropy was never the limit.

.. list-table::
   :header-rows: 1

   * - RSA-512, e = 65537, two-core build
     - Cycles
   * - whole generation
     - 443,451
   * - with a sub-job out (on cores)
     - 433,340 (433,136)
   * - in executor steps
     - 9,986
   * - outside sub-jobs and steps
     - 125
   * - candidates drawn
     - 25

The figures are from ``make test-top-small-kg_rsa_e65537``. The time outside sub-jobs (10,111
cycles) is the executor's steps plus the issue of each sub-job, and the core cycles are almost
all Miller-Rabin rounds (19,980 each at 256 bits). With the earlier rule for q, the same test
drew q candidates without a round from cycle 1.65 million on, and had no completion when the
testbench stopped it at 6 million cycles.

With a slower entropy source the draws add to the time outside sub-jobs. The intake deals words
round robin and skips full buffers, so the key-generation FIFO receives at least one word in
``NUM_CORES + 1`` while every buffer has room. With R words a cycle at the input, a candidate's
``ceil(n / 128)`` words therefore arrive within ``ceil(n / 128) (NUM_CORES + 1) / R`` cycles, and
the executor serves other contexts while they come.

``make test-sched`` covers the scheduler's side in its ``subjobs`` test: rounds that report back
and free their slots, the last sub-job completing the request with the sum of the cycles, the
hand-over of a request to a free context and its wait while the context is busy, a finish record,
a waiting sub-job dropped by a partition reset, and rounds and a final sub-job rejected for
entropy.

Divstep engine
--------------

``srg_keygen_divstep`` computes the modular inverses, gcds and exact divisions of key generation
in a time that depends only on the operation and the bit length. Inverses and gcds use the
divsteps of "Fast constant-time gcd computation and modular inversion" (Bernstein and Yang), in
batches of 30 with a transition matrix per batch. Exact division multiplies word by word with the
inverse of the divisor modulo 2^32. The engine has its own working RAM, and it zeroes that RAM and
every register that held operand data after each operation.

Inversion
~~~~~~~~~

We run a fixed number of divsteps for the bit length ``n`` of the request, the bound of Theorem
11.2 of the paper:

* ``(49 n + 80) / 17`` divsteps for ``n`` below 46,
* ``(49 n + 57) / 17`` divsteps from 46 up, rounded up to whole batches of 30.

The bound holds for every odd ``f`` and every ``g`` below ``2^n``, and divsteps past the point
where ``g`` reaches zero leave ``f`` and the inverse unchanged, so no operation ends early. Both
quotients are taken as products with rounded-up reciprocals, which are exact for every bit length
up to 8,192.

Each batch has three parts:

1. The batch unit runs 30 divsteps, one a cycle, on the low words of ``f`` and ``g``. It returns
   the new ``delta`` and the transition matrix scaled by 2^30 (entries ``u, v, q, r`` of at most
   2^30 in magnitude).
2. A pass over ``f`` and ``g`` forms ``(u f + v g) / 2^30`` and ``(q f + r g) / 2^30``.
3. A pass over the Bezout coefficients ``d`` and ``e`` (starting at 0 and 1) forms
   ``(u d + v e + md f) / 2^30`` and ``(q d + r e + me f) / 2^30``. The multiples ``md`` and
   ``me`` clear the low 30 bits. They come from column 0 of the sums and from ``f^-1 mod 2^32``,
   which a Newton iteration forms once at the start. A bias by the signs of ``d`` and ``e`` keeps
   both in ``(-2f, f)``, as in the libsecp256k1 implementation of the same method.

At the end ``f`` is the gcd up to its sign and ``g`` is zero. Two more passes bring ``d`` into
``[0, f)`` with the sign of ``f``, which gives ``g^-1 mod f``. The response is ``ok`` when ``f``
ended at 1 or -1. For ``DIV_GCD`` the same two passes form ``|f|`` instead, so a gcd costs exactly
as much as an inverse of its size.

Exact division
~~~~~~~~~~~~~~

``DIV_EXACT`` forms ``(1 + a c) / e`` for an odd ``e`` from 3 to ``2^32 - 1`` and ``c`` below
``e``, the case of the key generator (``dp = (1 + (p - 1)(e - x)) / e``, where ``p = 11`` and
``e = 3`` give ``x = 1`` and ``dp = 7``). A pass forms ``1 + a c`` in RAM G, with its top word in
a register. The division then runs one 32-bit word every 8 cycles: the borrow is subtracted, the
word is multiplied by ``e^-1 mod 2^32`` to give the quotient word, and the high half of the
quotient word times ``e`` is the next borrow. With ``c`` below ``e`` the quotient fits in the
words of ``a``. The response is ``ok`` when the final borrow and the top quotient word are zero.

Datapath
~~~~~~~~

A pass forms two signed linear combinations of up to three operands (``x``, ``y`` and the
modulus ``z``) word by word. Six three-stage 32x32 multipliers (``srg_mult32_pipe``) take a
coefficient magnitude and a column word, and the coefficient signs are applied to the products.
The two column sums then go through a carry chain, and the output words are shifted down by 30
bits. A pass reads a 64-bit host word from each RAM on its even steps and writes the results on
its odd steps, so single-port RAMs serve it. It takes ``2 W + 8`` cycles for ``W`` host words.

The single-word work (Newton iterations, the multiples ``md`` and ``me``, and the exact division)
shares one more three-stage multiplier in ``srg_keygen_divstep_scalar``.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words of 64 bits (default build)
     - Contents
   * - F
     - ``max_operand_bits / 64`` (64)
     - ``f``, or ``a`` of an exact division, and the gcd
   * - G
     - ``max_operand_bits / 64`` (64)
     - ``g``, or ``1 + a c`` and then the quotient
   * - D, E
     - ``max_operand_bits / 128 + 1`` (33)
     - ``d`` (the inverse at the end) and ``e``
   * - M
     - ``max_operand_bits / 128 + 1`` (33)
     - a copy of ``f``, written with it at load

While ``f``, ``g``, ``d`` and ``e`` run they take ``floor((n + 1) / 64) + 1`` host words, which
holds ``n + 2`` signed bits. Every array is at most 4,096 bits, so the RAM wrappers keep them in
flops.

Interface
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``load_valid_i``, ``load_sel_i``, ``load_addr_i``, ``load_data_i``
     - in
     - one operand word a cycle, only while ``busy_o`` is low
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - operation and bit length; ready only while idle
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - one cycle, ``ok`` and the status
   * - ``read_addr_i``, ``read_data_o``
     - in, out
     - result word on the next cycle, from the response until the release
   * - ``release_i``
     - in
     - ends the operation and starts the scrub
   * - ``busy_o``
     - out
     - high from the request to the end of the scrub, and during the scrub after reset

Operands are little-endian arrays of 64-bit words, as in host memory. ``f`` (or ``a``) must be
below ``2^n``, and so must ``g``. For ``DIV_INVERSE`` the caller also keeps ``g`` below ``f``.

.. list-table::
   :header-rows: 1

   * - ``load_sel_i``
     - Operand
   * - ``DIV_LOAD_F`` (0)
     - ``f``, or ``a`` of ``DIV_EXACT``
   * - ``DIV_LOAD_G`` (1)
     - ``g``
   * - ``DIV_LOAD_C`` (2)
     - ``c`` in bits 31:0 of word 0
   * - ``DIV_LOAD_E`` (3)
     - ``e`` in bits 31:0 of word 0

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - ``DIV_ST_OK``
     - the result is valid (``ok`` is set for this status only)
   * - ``DIV_ST_NO_INVERSE``
     - ``gcd(f, g)`` is not 1
   * - ``DIV_ST_BAD_SIZE``
     - ``n`` is 0, or above ``max_operand_bits / 2`` (inverse, gcd) or ``max_operand_bits`` (exact)
   * - ``DIV_ST_EVEN``
     - ``f`` is even, or ``e`` is even or below 3
   * - ``DIV_ST_NOT_EXACT``
     - ``e`` does not divide ``1 + a c``
   * - ``DIV_ST_C_RANGE``
     - ``c`` is not below ``e``

Every operation runs its full schedule whatever its operands, so a status never shortens it. The
result has ``ceil(n / 64)`` words, and words past it read as zero.

Cycle counts
~~~~~~~~~~~~

The count runs from the cycle the request is taken to the cycle of the response. With
``W = floor((n + 1) / 64) + 1``, ``P = 2 W + 8``, ``B`` the number of batches and
``A = ceil(n / 64)``:

* ``DIV_INVERSE`` and ``DIV_GCD`` take ``29 + B (41 + 2 P) + 2 P`` cycles,
* ``DIV_EXACT`` takes ``29 + (2 A + 8) + 8 (2 A + 1) + 2`` cycles,
* a request with a bad size is answered after 4 cycles.

The constant 29 covers the set-up (3 cycles) and the Newton iteration (25). A batch takes 30
cycles of divsteps, two passes, and 11 cycles for ``md`` and ``me``. The package function
``div_cycles`` gives the same counts, and an assertion checks every response against it.

The release starts the scrub, which writes zero to every word of every RAM and then reads word 0
once to clear the RAM output registers. ``busy_o`` stays high for ``div_scrub_cycles`` cycles
after the release cycle (65 at the default build and 33 at the 2,048-bit build), and for as many
cycles after reset, which starts the same scrub. A release before the response aborts the operation, and no response is sent for it.

The figures below were measured by ``make test-divstep``, which checks every case against the
closed forms above. The times are at 96 MHz.

.. list-table::
   :header-rows: 1

   * - Operation
     - Bits
     - Batches
     - Cycles
     - Time
   * - inverse or gcd
     - 32
     - 4
     - 293
     - 3.1 us
   * - inverse or gcd
     - 64
     - 7
     - 508
     - 5.3 us
   * - inverse or gcd
     - 256
     - 25
     - 1,990
     - 20.7 us
   * - inverse or gcd
     - 1,024
     - 99
     - 12,488
     - 130 us
   * - inverse or gcd
     - 2,048
     - 197
     - 37,410
     - 390 us
   * - exact division
     - 64
     -
     - 65
     - 0.7 us
   * - exact division
     - 1,024
     -
     - 335
     - 3.5 us
   * - exact division
     - 2,048
     -
     - 623
     - 6.5 us
   * - exact division
     - 4,096
     -
     - 1,199
     - 12.5 us

Synthesis of the unit alone at the slow corner (``make synth-divstep``) meets 96 MHz with 0.27 ns
to spare by its layout estimate, in 112,765 cells, of which 18,612 are registers. Most registers
are the working RAM. The latest path runs into the first stage of a pass multiplier.

Verification
~~~~~~~~~~~~

The unit test (``dv/divstep``) runs in the simulator at the default and the 2,048-bit builds and
in Verilator from random register values. Its expected values come from Python's ``pow(g, -1, f)``
and ``math.gcd``, for cases drawn from a fixed seed when the test runs. It covers:

* every operation at 32 bits and at sizes up to the largest,
* ``g`` of 0, 1 and ``f - 1``, ``f = 3``, ``f = 1``, and ``g`` with no inverse,
* ``x`` and ``dp`` as the key generator forms them, with ``p`` prime and ``e`` of 3 and 65537,
* equal cycles over 50 random inversions at 32 and at 256 bits, and over 50 more at each of
  1,024 and 2,048 bits (the sizes of qinv for RSA-2048 and RSA-4096), each with a modulus of
  its own, in ``make test-divstep-long`` (outside CI),
* every RAM word and the operand registers reading zero after each scrub,
* a release and a reset in the middle of an operation, and a request that waits while busy.

The test also compares ``delta`` after the last batch with a run of the paper's divstep in
Python, because the iteration bound holds for that divstep only and a variant can still give
right results on random inputs. Over the default build's cases every line and branch of the
engine's files is covered (``make coverage-divstep``, Verilator).
