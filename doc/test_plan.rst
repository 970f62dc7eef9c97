Test plan
=========

Every unit that carries risk has its own testbench, and the block is tested end to end through
``srg_top`` against the transaction-level model. Expected values come from the C reference model,
which is checked against OpenSSL's libcrypto, and from keys that Python's cryptography makes at
test time. Every test runs on a fixed seed and ends with a cycle watchdog. We prove ordering,
ownership, exactly-once completion and progress at small sizes, measure line, branch and user
coverage under Verilator, and plant mutants to show that the tests find faults.

Unit tests
----------

Every target below is in ``make test``, and their longer runs stay outside CI (section CI).

=======================  ===========================================================================
Target                   Checks
=======================  ===========================================================================
``test-model``           C model against libcrypto on fresh keys, products to CRT signatures
``test-model-ecc``       curve model against libcrypto, RFC 7748, twist and low-order points, ECDSA
                         and ECDH on every curve
``test-top-tlm``,        RSA and ECC predictions and cost figures of the transaction-level model
``test-top-tlm-ecc``
``test-top-tlm-keygen``  the model's key checks, on keys from Python and a tampered copy of each
``test-mmul``            2, 3, 5 and 8 PEs, m = 1 to 128, exact cycles, Montgomery invariant, port
                         rules, reset in mid-product
``test-bnalu``           every ALU operation at m = 1 to 128, exact cycles
``test-common``          RAM wrappers, FIFOs and frame, RAMs in flops and on macros
``test-core``            RSA on two cores at 512 and 1,024 bits and CRT signatures at 576 bits,
                         corners, equal cycles over 50 keys with e = 3, 2^32 - 5 and 65537 in turn
                         and equal to the cost functions, aborts inside a half's blinding-pair
                         write-back (``first_pair``, ``second_pair``) with the pair checked whole
``test-core-ecc``        P-256 and X25519 against Python, exact r and s, corners, cycles equal over
                         ten keys and to the cost functions, imports over another key's words, last
                         point check forced to fail, no result register loaded by a transfer
``test-divstep``         inverses, gcds, exact divisions up to the largest size, equal cycles over
                         50 inputs a size, scrub, release, reset in mid-operation
``test-qmgr``            neighbour models, errors, backpressure, resets in mid-traffic (below)
``test-regs``            management registers and partition pages against the C header, and that
                         the settings, windows and kept counter halves hold from a read's setup
                         phase to its access phase
``test-keystore``        key store and entropy, default and small builds, key store on macros
``test-sched``           scheduler and guard with stub cores, default and one-core builds, a light
                         partition beside a backlog that arrives one job at a time
                         (``test_light_staged``), beside a key generation whose rounds follow
                         each other, at five frame alignments and six offsets, with the first
                         round of a generation from idle (``test_light_generation``), and behind
                         a queue job handed over from 5 cycles before to 5 cycles after its
                         partition's round is dispatched (``test_light_same_cycle``), fairness
                         at weights 1, 2, 4 and 8 with the weight-8 partition's jobs all short
                         public ones, every share within 5% of its weight's
                         (``test_fair_public``), a partition whose public job ran through quantum
                         steps that found its deficit not negative, its deficit once it holds
                         nothing and its share of the next 30 dispatches (``test_idle_bank``),
                         that share with short jobs queued behind the long one
                         (``test_refund_burst``), a job handed over 0 to 2 cycles after its
                         partition's last refund (``test_idle_handover``) and a weight write at
                         that moment (``test_idle_weight``), and alone, as a known failure,
                         fairness with the weight-8 partition's jobs staged one at a time
                         (``test_fair_staged``, ``make test-sched-fair-staged``)
``test-guard``           guard alone: slots, release order, hand-over entries, alarm causes
``test-keygen``          RSA-512, P-256, X25519, two partitions, reset and entropy failure in
                         mid-generation, slots not owned, e = 3 and 65537, p at the bottom of its
                         range, slow entropy with draws that yield
``test-keygen-resets``   partition resets in each step of the executor
``test-keygen-fetch``    e read on the shared phase, e of 2^32 or more passed as zero, staged word
                         released as a context takes the request, no staging read for ECC, no
                         request or release after a partition reset
=======================  ===========================================================================

``test-keystore-owner-mark`` and ``test-keystore-owner-writer`` run alone. In the first, a free
``KEY_ZEROIZE`` offered in the cycle after an owner change's mark must wait for the owner change.
In the second, a writer whose claim keeps a longer old length must be kept off an owner change's
slot inside that length. ``test-qmgr`` also checks that:

- an import waits behind a held signature while its partition's later jobs complete, a signature
  on the record gets ``KEY_STATE``, the import then goes ahead of a later job waiting for room, and
  a second import of a free record completes,
- a partition reset while an import waits beside staged and running jobs writes no record, clears
  the wait and disturbs no other partition,
- a window narrowed after validation fails the result burst,
- a partition reset as the key store tests a signature's header lookup gives the claim back,
- the staging order holds at every placement.

Checkers in the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property is also written as concurrent SVA in checkers bound into the unit
testbenches (``dv/qmgr/qmgr_props.sv``, ``dv/keystore/keystore_props.sv``,
``dv/sched/sched_props.sv``). ``make test`` checks each one on every simulated cycle while the
testbench keeps the harness rules it rests on. The exceptions are listed below and in the README's
known issues. The checkers also carry the induction invariants (``srg_qmgr_proof_props``,
``srg_sched_proof_props``) and the key store's shadow of the record claims
(``srg_keystore_claim_props``). The scheduler's testbench opens key-generation requests without a
hand-over, so there a sub-job of a handed request is counted
(``sub_job_of_handed_request``).

A property that rests on a harness rule is checked only while the testbench keeps that rule, and
each such case has a cover point:

- ``record_used_in_budget`` holds on a CRT record while each half has reported at most half the
  cost. The second half of an odd cost runs a cycle longer, so those records are left out
  (``record_in_budget_ended``).
- ``job_on_record`` holds on a job zeroization whose record held a ``KEY_ZEROIZE`` claim when the
  engine took it (``claimed_job_zeroized``).
- ``stuck_word_fails`` requires 16 job and owner-change zeroizations to fail while one RAM word is
  overlaid with a nonzero value at every falling edge (``stuck_word_zeroized``). The macro build
  leaves this out, because the model reaches the flop array only.
- ``srg_qmgr_window_props`` checks the ``window`` invariants and every burst against the active
  partition's windows in a closing scenario with one ring enabled, every quota one and the
  settings held (``record_under_window_rule``, ``data_under_window_rule``). Elsewhere a burst is
  checked against the windows in its first cycle only.

``srg_qmgr_bound_props`` runs the stage bounds that the testbench can meet. ``verdict_in_bound``
(at the build's longest record), ``record_fits_staging``, ``record_fits_writer``,
``grant_only_asked``, ``room_when_empty`` and ``offered_after_take`` always hold, and
``descriptor_request_held`` while the windows hold. ``issued_in_bound`` holds while operand grants
come within 445 cycles, ``result_taken_in_bound`` and ``end_taken_in_bound`` while the writer has
a free entry, ``burst_in_bound`` while beats wait at most two cycles, and ``retired_in_bound``
while the overflow FIFO takes a record within two. The read bounds, ``allocated_in_bound``,
``finished_in_bound``, ``taken_in_bound``, ``zeroized_in_bound``, ``burst_started_in_bound`` and
``take_legal`` are not checked, because the testbench's memory reorders read IDs and stalls at
random. ``srg_qmgr_read_order_props`` checks ``last_granted`` and ``burst_after_prev`` with the
tracker flags as the busy IDs (``listed_tracked``).

The key store's testbench runs ``records_apart`` over all 512 slots, and the key store asserts
``a_engine_spares_users`` (in ``srg_keystore``) and ``a_owner_after_job_zero`` (in its zeroization
engine, ``srg_keystore_engine``) itself. A range whose zeroization reports
OK is zeroed in the checker's copy, so every later read checks what the zeroization wrote.

Top-level checks
----------------

The transaction-level model predicts every completion record, the ``charged`` field included.
Private jobs are charged their exact cost and public jobs the cycles they use, as the cost
functions give them from the data (zero digits of an exponent, a modulus shorter than its size, a
public Miller-Rabin round's early exit). A signature whose message is at or above N is charged
once for each half that started. The testbench also checks that:

- every core's hold from dispatch to end report equals the cycles it reports, and each record's
  charge equals the sum of its job's holds,
- every core key-store request comes from the partition that owns the slot,
- the alarm stays low in every test that does not expect it,
- at quiet points ``BUSY`` and ``CHARGED`` of each partition equal its records' charges plus the
  cycles of its aborted jobs.

Every test runs with ``+charge_counters`` and ``+import_computes_n``. ``TB_BUILD_CFG`` names the
build's constant in the Makefile's build table. On the one-core build a test sets the entropy
words a job takes.

==============================  ====================================================================
Build                           Target, cores, PEs, partitions, bits
==============================  ====================================================================
two-core                        ``test-top-small-<test>``, 2, 8, 4, 2,048
default                         ``test-top-default-<test>``, 4, 8, 8, 4,096
one-core (layout)               ``test-top-one-<test>``, 1, 8, 2, 4,096
min, layout, two_pe, half_bits  ``test-top-<build>-<test>``
==============================  ====================================================================

Waits and watchdogs
~~~~~~~~~~~~~~~~~~~

- The watchdog stops a test at 8,000,000 cycles. ECC, key-generation, performance and long tests
  raise it for their own run.
- A wait for records fails when none arrives within 400,000 cycles plus the longest charge the
  model gives for a job queued so far, because a job can hold its core for its whole charge.
  The 1,024-bit tests also allow the sum of the charges queued, for the one-core, two-PE build,
  and the ECC tests wait 6,000,000 cycles.
- A test passes only when it prints its closing line with zero failures.

Observation points
~~~~~~~~~~~~~~~~~~

The testbench reads these signals of ``srg_top`` by name, because a few figures of the
specification are defined on internal events. A change of their name or meaning must be made in
the testbench.

=========================================  =========================================================
Signal                                     Meaning
=========================================  =========================================================
``job_valid``, ``job_ready``, ``job``      hand-off of a job with operands on chip (``job_t``),
                                           the reference of the light-load bound
``dispatch_valid[c]``, ``dispatch``        dispatch of a job or CRT half (``dispatch_t``)
``core_done_valid[c]``, ``core_done[c]``   core c's end of job and scrub, cycles (``core_done_t``)
``core_key_req[c]``, ``key_owner``         core c's key requests (``key_req_t``), slot owners
``charge_total[p]``                        partition p's running charge less refunds
=========================================  =========================================================

Host and RSA tests
~~~~~~~~~~~~~~~~~~

========================  ==========================================================================
Test                      Checks
========================  ==========================================================================
``smoke``                 register map, unmapped addresses, page holes, key owner table
``modexp``, ``public``    one public exponentiation end to end, public operations on 4 partitions
``crt``, ``crt_all``      RSA-CRT signatures on two partitions, on every partition
``malformed``             errors and ring pause, a doorbell while paused kept until the resume
``unsupported``           key generations into slots not owned end with ``KEY_SLOT``
``cq_fail``               failed completion writes go to the overflow FIFO
``entropy``               entropy health failure and its latch
``random``                mixed jobs, random quotas and weights, at most one bad job a batch
``cq_full``               with ``CQ_HEAD`` held, a four-entry ring takes three records and stops
``key_isolation``         every way partition 1 can name partition 0's record ends with ``KEY_SLOT``
                          and no core read
``overflow_quota``        a full quota's records go to the overflow FIFO and count after a resume
``composite_import``      a composite prime refused without alarm, a good import then signs
``charges``               charge counters against the records and aborted jobs
``modexp_window_caps``    ``RSA_MODEXP`` across the window-width caps (below)
``modexp_window``         the same at the widest tables and the largest size
``light_fetch_<b>_<e>``   partition b fills every core with 512-bit modexps of e exponent bits
                          (150 or 450) through its ring, the other partition's short job 1,500
                          cycles after the first dispatch must start within 200 cycles of the
                          first core end after its doorbell and last operand beat
``part_reset_pair``       partition resets 290, 304, 316, 328, 350 and 380 cycles after each CRT
                          half's dispatch, each placed against the half's pair write-back (first
                          r^e R to last r^-1 R key write of its core), with a reset before, inside
                          and after it for each half, the aborted half's end reported within one
                          half-size product or two half-size key writes plus the scrub, both pair
                          values written or neither, then a signature with the same key against
                          the model, its pair written at the same offsets and no alarm
========================  ==========================================================================

The window tests run on ``half_bits``, whose operand registers are M = 64 words apart (RSA
operation costs, section Window widths). Some exponents are all ones, and one job a run has the
base 2^n - 1. Results must equal the model's and libcrypto's, and charges the model's cost.

======================  ==============  ===============  ===========================================
Test                    Modulus bits    Exponent bits    Window width
======================  ==============  ===============  ===========================================
``modexp_window_caps``  1,088 (m = 34)  1,088 and 1,044  6 cut to 4, just above M / 2
``modexp_window_caps``  1,024           1,024            5 at m = M / 2
``modexp_window_caps``  576             576              5 just above M / 4
``modexp_window``       2,048           2,048 and 1,044  4
``modexp_window``       1,024 and 512   1,024 and 512    5
======================  ==============  ===============  ===========================================

Resets
~~~~~~

Each reset is applied alone and in mid-traffic, and each port is used in the first cycle after the
reset ends. After a partition reset is written, no completion write of the partition may be issued
(one whose address was presented excepted) and no job of it dispatched. The page, read back to
back, must return the reset value on the first read accepted within eight cycles of
``PART_RESET_DONE``. The other partitions must match the model, the partition must then run a job,
and the alarm must stay low. The ``reset_stage_*`` tests reset partition 1 while its job is held
in one of the seven stages of ``cg_reset_stage`` that the other tests do not reach, with other
partitions' jobs in flight. A timing change can move the stage a test reaches, so it must be
checked against the stages the cover group samples.

=========================  =========================================================================
Test                       Reset and checks
=========================  =========================================================================
``reset_idle``             global reset of an idle block with every port presenting a transfer and
                           every AXI ready high: nothing taken in reset, page read and write and
                           entropy word taken in the first cycle after it, an APB setup completing
                           in the next, reset values, on the one-core build the next signature
                           predicted from the entropy taken
``global_reset``           jobs on two partitions, the same first-cycle accesses
``part_reset_idle``        page writes back to back until one is accepted and held, settings and
                           key record kept, the record signs afterwards
``part_reset``             a result burst stopped after its first beat
``part_reset_crt``         the same with two signatures on the cores
``part_reset_read``,       a read or write response held 4,000 cycles, ``PART_RESET_DONE`` clear
``part_reset_write``       meanwhile, the late answer harmless
``reset_access``           page reads back to back through a reset in mid-traffic
``reset_crt_in_flight``    both halves of a signature running and a record write on the bus
``reset_stage_desc``       four partitions' descriptor reads released together, reset at the last
``reset_stage_check``      reset as the descriptor arrives at a busy validator
``reset_stage_stage``      third RSA-2048 exponentiation (65 staged words) waiting behind two
``reset_stage_read``       the job's operand reads held 4,000 cycles
``reset_stage_ready``      eleven rounds, a cycle earlier each, from after ``job_valid`` to before
                           all operands are on chip
``reset_stage_zero``       a ``KEY_ZEROIZE`` waiting for a signature, the next job after the
                           engine's bound (80 cycles a slot and 11 a record), an import then signing
``reset_stage_end``        an unknown opcode waiting for a writer that takes no address, addresses
                           taken again 100 cycles after the reset
=========================  =========================================================================

Key records
~~~~~~~~~~~

These tests follow the rules of the Sarangi-PKA interface specification, sections Record state and
users, Zeroization and Rings, on the two-core build with P-256 and RSA-512 keys. A refused writer
or zeroization must end with ``KEY_SLOT`` (``KEY_STATE`` where a writer holds the record), pause
the ring as its status requires, use no core and leave its result buffer untouched. Every
signature that ends ``OK`` must verify under libcrypto with the key it must have used, ``KEY_OWNER``
must show the records afterwards, and the alarm must stay clear.

================================  ==================================================================
Test                              Checks
================================  ==================================================================
``kr_overlap_ecc_user_first``     P-256 record h signs with its old key, imports at h + 2 and a
                                  generation at h + 1 refused meanwhile
``kr_overlap_ecc_writer_first``   an import waits for a queued signature, writers reaching it or a
                                  running generation refused, both new records sign
``kr_overlap_rsa_user_first``     three signatures wait on an RSA-512 record, writers inside,
                                  covering or ending on it refused
``kr_overlap_rsa_writer_first``   an import at h waits, writers at h + 7, h + 13, ending on h or
                                  over a running generation refused
``kr_overlap_zeroize``            zeroizations of an inner or last slot refused, of whole records
                                  done beside the neighbours' signatures
``kr_zeroize_beside``             waiting zeroizations end after their users, ``SQ_HEAD`` passes
                                  three, another partition's completes meanwhile
``kg_staging_full``               seven RSA-2048 exponentiations staging 455 words (region of 192)
                                  complete before the generation queued ahead of them
``zeroize_queued_sign``           ``KEY_ZEROIZE`` and import of A behind a signature on A, import
                                  refused, signature first with the old key, A signs after import
``zeroize_waiting_import``        ``KEY_ZEROIZE`` or signature on A or B while their imports wait
                                  gets ``KEY_STATE`` without a pause, both keys then sign
``writer_wait_beside``            a short job, a zeroization, a second signature (``KEY_STATE``) and
                                  an overlapping import (``KEY_SLOT``) pass an import waiting on an
                                  RSA-1024 signature, partition 1 adding a job every 8,000 cycles
``writer_wait_reset``             partition 0 reset while its import waits, no record or dispatch
                                  of it after the reset, an import then signs
``zeroize_bound``                 three ``KEY_ZEROIZE`` of 16-slot RSA-1024 records within the bound
``zeroize_held_record``           ``KEY_ZEROIZE`` of a record an import holds gets ``KEY_STATE``
                                  without a pause, a second one clears the new record
``zeroize_held_generation``       the same with an X25519 generation waiting for an exchange
================================  ==================================================================

In ``zeroize_bound`` partition 0's zeroization starts the engine while the memory holds partitions
1 and 2's records, whose addresses are taken again 100 cycles after its validation. From the cycle
its signature's record is written, partition 1's zeroization must end within two records' time (80
cycles a slot and 10 a record) plus two offer cycles, and partition 2's within three, with 200
cycles for the two record writes.

ECC tests
~~~~~~~~~

=====================================  =============================================================
Test (``<c>`` is p256, p384 or p521)   Checks
=====================================  =============================================================
``ecc_sign_<c>``                       signatures verified under the record's key, d = n - 1
``ecc_verify_<c>``                     bad signatures, r or s of 0 and n, infinity, bad public keys
``ecc_ecdh_<c>``                       ECDH on two partitions, invalid peers
``ecc_x25519``, ``ecc_x25519_many``    RFC 7748 vectors, low-order and twist points, u of p or more
``ecc_import``                         import, key slots, descriptor checks
``ecc_entropy``                        only the verify runs under the latch
``ecc_nonce_<c>``                      one-core build, k = n - 1, E = n (k = 0, a retry), the
                                       entropy word each nonce came from
``ecc_mixed``, ``ecc_part_reset``      ECC beside RSA, partition reset while a signature runs
``ecc_fault``                          failed last point check of an ``ECDH`` gives ``FAULT``, its
                                       charge, no output-slot write, cause ``POINT`` for the
                                       partition alone, the other partition's job completes
=====================================  =============================================================

Key generation tests
~~~~~~~~~~~~~~~~~~~~

Every new key is checked through its use, with libcrypto on the public part. The ``kg_stream_*``
and ``kg_long_*`` tests take chosen entropy that meets each rule of the draw, from which the model
predicts p and q (or d).

===================================================  ===============================================
Test                                                 Checks
===================================================  ===============================================
``kg_rsa_e65537``, ``kg_rsa_e3``                     RSA-512 generation, e = 65537 and 3
``kg_p256``, ``kg_x25519``,                          ECC generation
``kg_p384``, ``kg_p521``
``kg_two_parts``                                     two partitions generate at once
``kg_part_reset``, ``kg_entropy``                    reset in the first prime search, health
                                                     failure (``ENTROPY``), no completion or key
``kg_key_slot``                                      records reaching other slots or past the store
``kg_stream_e65537``, ``kg_stream_e3``,              chosen entropy on the two-core build
``kg_stream_p256``, ``kg_stream_x25519``
``kg_long_rsa2048``, ``kg_long_rsa4096``,            chosen entropy on the default build
``kg_long_p384``, ``kg_long_p521``
``kg_rewrite_generation``, ``kg_rewrite_import``,    a queued signature's slots rewritten by a
``kg_rewrite_zeroize``                               generation, an import or a zeroization
``kg_light_load``                                    light-load bound of P-256 beside an RSA-512
                                                     generation whose signatures fill the cores
``kg_light_load_long``                               default build, RSA-2048, busy partition reset
                                                     once the P-256 key is made
``kg_light_load_one_key_long``                       the same with one key on at most two cores
``kg_light_load_rsa4096_long``                       the same beside RSA-4096
``light_generation``                                 light-load bound of short jobs in mid-round and
                                                     just before the next round of an RSA-512
                                                     generation whose partition has no other job,
                                                     default and minimum builds. A hand-off in the
                                                     two cycles before a round's dispatch is printed
                                                     and not checked
``keygen_smoke``                                     RSA-512 and P-256, cycles, sub-jobs, charge
===================================================  ===============================================

Alarm and fault tests
~~~~~~~~~~~~~~~~~~~~~

``ecc_fault`` and ``halt_on_alarm`` force the ECC sequencer's compare flag in
``u_cores.g_core[c].u_core``, and ``verify_fault`` and ``verify_fault_halt`` force ``ho_wdata_o``
in a cycle of ``ho_wr_o``. All four count the faulted job's output-slot writes ``out_wr_o``. A
halted partition's jobs must be fetched but not dispatched while the other partition's jobs run
and match the model and the cores then stand idle for 20,000 cycles.

- ``halt_on_alarm`` sets ``HALT_ON_ALARM`` and faults partition 1's ``ECDH`` beside partition 0's.
  The cause must show in ``ALARM_CAUSE``, partition 1's bits of ``ALARM_PART`` and bit 17 of
  ``STATUS``. Partition 1's jobs must run once the halt is off with the cause kept (bit 17 clear),
  wait when the halt is set again, and run after the cause is cleared.
- ``verify_fault`` flips a bit of the first hand-over word of partition 0's first signature half
  beside a signature of partition 1. The model predicts ``VERIFY_FAIL``, result code 0, no pause
  and a second half that skips its output transfer (RSA operation costs, section Early ends). That
  half must run on the other core with no output-slot write or burst to the result buffer while
  partition 1 holds a core. The alarm, ``ALARM_CAUSE``, ``ALARM_PART`` and ``STATUS`` must match
  the model (``VERIFY``, partition 0 alone), ``IRQ_STATUS`` must hold the completion bit alone with
  ``irq_o`` high until cleared, the other signatures made while the cause is kept must verify, and
  clearing ``VERIFY`` must end the alarm.
- ``verify_fault_halt`` faults partition 1 with ``HALT_ON_ALARM`` set and expects the same state
  with bit 17 of ``STATUS``. Its next two jobs must wait (``SQ_HEAD`` at the tail, ring not
  paused) while two signatures and an exponentiation of partition 0 verify, and complete as
  predicted once the cause is cleared.

Performance runs
~~~~~~~~~~~~~~~~

The runs use the default build and count simulated cycles at 96 MHz.

- ``perf-sign`` queues 8 signatures on each of four partitions with an RSA-2048 key each. The rate
  is 32 signatures over the cycles from the first doorbell to the last completion record.
- ``perf-fair`` keeps partitions 0 to 3 backlogged at weights 1, 2, 4 and 8 with the default base
  quantum of 4,096, and counts their core cycles over 3 million cycles after 300,000 of warm-up.
  Each share must be within 5% of its weight's share. A fifth partition of weight 4 submits one
  RSA-512 exponentiation at a time, 20,000 to 60,000 idle cycles apart, and each must be
  dispatched within 200 cycles of the end of the first core to free after it was ready on chip.
- ``perf-flood`` runs 48 jobs of the mix alone and beside a partition of equal weight that keeps
  the engine backlogged. The victim's records and results must be identical in both runs, and its
  share beside the flood within 5% of one half.

Each partition cycles through this mix of the default build's core cycles, without a Miller-Rabin
round, which at the smallest RSA size costs far more than the other jobs.

``fair_rounds`` (``make test-top-small-fair_rounds``, in ``make test`` as a known failure) runs
the same mix on the two-core build with a private 512-bit Miller-Rabin round of a prime in place
of each RSA-2,048 exponentiation, with the same weights, warm-up, window and 5% rule.

======================================================  ============================================
Job                                                     Core cycles
======================================================  ============================================
RSA-512 CRT signature                                   20,363 and 26,303 for its halves
RSA-512 exponentiation, e = 65537                       4,270
RSA-512 exponentiation, random 128-bit exponent         at most 16,569
RSA-1,024 exponentiation, e = 65537                     8,646
RSA-1,024 exponentiation, random 64-bit exponent        at most 20,638
RSA-2,048 exponentiation, e = 65537                     26,406
======================================================  ============================================

``perf-fair-private`` runs the same mix on the default build with one private job after every six
jobs of the mix, with the weights, warm-up, window and 5% rule of ``perf-fair`` and no light-load
partition. Each of its tests adds one kind of job, because a 2,048-bit or P-256 signature outweighs
the six other jobs of its cycle several times over:

- ``fair_private_rsa2048``, an RSA-2048 CRT signature (513,577 core cycles);
- ``fair_private_p256``, an ECDSA P-256 signature (890,124 core cycles);
- ``fair_private_rounds``, a private 512-bit Miller-Rabin round of a prime (60,968 core cycles).

Every record and result is checked against the model, an ECC result as soon as its record is in.
The target runs all three tests and fails if any of them fails.

``perf-fair-public`` keeps partitions 0 to 3 backlogged at weights 1, 2, 4 and 8 with 512-bit
``RSA_MODEXP`` jobs alone, each on a random odd modulus of full length and a random exponent with
its top bit set. Partition 3 runs exponents of 2 to 11 bits, charged 5,099 to 6,331 cycles at
dispatch and refunded at least 2,239 of them. Partitions 0 to 2 take 2 to 41 bits for 70% of
their jobs and 60 to 159 bits for the others. Read data starts 2 to 12 cycles after its address
is taken. The run fails when a ring holds fewer than five rung descriptors unfetched, or a record
waits more than 100 cycles to be consumed, and when a charge of partition 3 leaves 5,099 to 6,331
or a refund falls below 2,239. The base quantum is the reset value, 4,096.

The shares are taken from ``BUSY`` read at cycles 100,000 and 3,100,000, and each must be within
5% of its weight's share. The rise of each ``BUSY`` over the window must match the cycles the
cores held within four cycles a core.

Formal proofs
-------------

Each proof is a SymbiYosys task on a harness whose neighbours are free inputs that keep to their
handshakes and whose management settings are free constants, except in ``sched``, whose weights
are 1, 2 and 3 and whose base quantum is 4. ``make formal`` runs every task of
``sched``, ``qmgr`` and ``keystore`` side by side, prints each task's mode, depth, result and wall
time, and fails once all have run if any task failed, was undecided or ran past
``FORMAL_TIMEOUT`` (1,200 s). ``make formal-<unit>`` runs one unit and ``make
formal-<unit>-<task>`` one task. Every task of ``make formal`` passes.

===================  ====================================================  =========================
Task                 Size                                                  Method
===================  ====================================================  =========================
``sched`` prove      2 cores, 3 partitions, costs 2 to 15, requests        k-induction, depth 8
``sched`` cover      as ``prove``                                          cover, depth 28
``qmgr`` local       1 core, 2 partitions, 1 window, rings of 2 or 4,      PDR
                     quota 1 or 2
``qmgr`` once        as ``local`` with 4 windows                           k-induction, depth 2
``qmgr`` order       as ``local``, one partition, quota 1                  bounded, depth 26
``qmgr`` reach       as ``local``                                          bounded, depth 33, trace
``qmgr`` cover       as ``local``                                          cover, depth 24
``qmgr`` window      as ``once``, one partition, quota 1                   k-induction, depth 3
``keystore`` own     2 cores, 4 slots                                      k-induction, depth 6
``keystore`` data    2 cores, 4 slots                                      bounded, depth 24
``keystore`` cover   2 cores, 4 slots                                      cover, depth 24
``keystore`` zero    as ``own``, one-slot ranges, idle ports and claims    bounded, depth 40
``keystore`` claim   as ``own``, 2 partitions                              k-induction, depth 4
===================  ====================================================  =========================

- ``sched`` prove, for the deficits:

  - a deficit never falls below minus one largest cost (``deficit_bounded``);
  - a deficit plus the charges of its partition's jobs in flight never exceeds the quantum plus
    those charges at the last step (``credit_bound``);
  - a refund is absorbed exactly when its job was in flight at a step that found the partition's
    deficit not negative (``refund_absorbed_by_rule``);
  - every deficit follows the step, the idle cap, the charge and the refund unless absorbed, with
    the steps, the partitions that hold nothing, the charges and the refunds taken from the
    scheduler (``next_deficit_by_rule``);
  - nothing of a partition is charged or refunded in a cycle in which it holds nothing or in the
    idle cap's cycle after it (``quiet_when_drained``);
  - the idle cap loads the quantum of its compare cycle and never raises a deficit
    (``cap_sets_quantum``, ``cap_lowers``), which with the harness's fixed quantum is the current
    one;
  - a step with no refund into the deficit leaves it at most the quantum
    (``step_within_quantum``), and so does a cycle two cycles after one in which the partition
    held nothing (``drained_within_quantum``).

  For the pick, round robin passes a waiting partition at most twice and picks the first
  candidate after its last pick. Dispatch is on phase 0, one a cycle, and never puts a second
  half on its first half's core. A generation request goes from its queue head to its
  partition's free context by the hand-over alone (``request_handed_once``), never to a core, its
  sub-jobs are dispatched only while it is held, and every dispatch charges the job's cost
  (``charged_at_dispatch``).
- ``sched`` cover: a debt, a deficit above its quantum, an absorbed refund, a plain job's refund
  in the cycle of a step that finds its partition's deficit not negative, the idle cap, a request
  handed over, its sub-job on a core, a second half, two newly backlogged partitions beside a
  waiting sub-job, a partition passed over twice.
- ``qmgr`` local: ``SQ_HEAD`` steps by one, no completion follows a reset, AXI addresses are held
  until ready, read bursts are at most 16 beats and stay inside a 4 KiB page.
- ``qmgr`` once: a completion finds its entry accepted and not completed
  (``once_per_descriptor``), an acceptance finds its entry owed nothing
  (``accepted_into_free_entry``), and per partition completions (ring records and overflow
  pushes) never outnumber accepted descriptors, accepted less completed never exceeds the jobs in
  flight, and jobs in flight plus overflow records stay within the quota. It also holds the
  ``SQ_HEAD`` and reset rules of ``local`` and write bursts of at most 16 beats.
- ``qmgr`` order: the properties of ``once``, ``local`` and ``window``. ``reach`` finds a record on
  the ring, and ``cover`` an accepted descriptor and a completion in the overflow FIFO.
- ``qmgr`` window: every burst lies whole in a window of the active partition with the matching
  permission (``ar_in_window``, ``aw_in_window``), and a record's burst waits for the responses of
  every earlier write burst (``record_after_data``).
- ``keystore`` own: every core and shared-port response comes exactly three cycles after its
  request, with the error and zero data unless the partition owns the slot in the request cycle
  or the next, and without the error when it owns it in both.
- ``keystore`` data: an owner's read returns the last write that landed, and a write lands only
  when its partition owns the slot (covers of a refused core read and a read of a written word).
- ``keystore`` zero: a zeroization that reports OK leaves its range zero, a stuck nonzero word
  makes it fail, and a slot its partition never owned keeps its contents.
- ``keystore`` claim: user counts, writer holds and zeroization marks equal a shadow of the claims.
  A user needs a valid record without writer, a writer a record without writer or zeroization,
  and the engine a record without either. A context's quiet input follows its record's count, no
  two live records overlap (``records_apart``), the engine never reaches a slot that counted users
  read (``engine_spares_users``), an owner change waits until no ``KEY_ZEROIZE`` claims its record
  (``owner_after_job_zero``), and a zeroization mark outlives a partition reset.

Harness rules
~~~~~~~~~~~~~

- Global reset is held in the first cycle only. Partition resets come at any time and last until
  the partition reports idle, and in the scheduler's harness at least two cycles and until the key
  generator has no offer of the partition left, which it keeps across a reset.
- The guard returns one result for each job the scheduler took and holds it until taken. The
  memory answers every read ID and write burst once, in any order across read IDs.
- Windows, ring bases and sizes, enables and quotas are held for the whole run.
- Staged jobs are RSA exponentiations or CRT signatures of cost 2 to 15 with at most two entropy
  words, or generation requests without cost or entropy. A key generator context is free when it
  holds no request, holds one from the hand-over until its finish record is taken, and offers
  sub-jobs only then or in its partition's reset. A stub core ends within its charge (half the
  cost for each CRT half).
- The scheduler's job RAM returns any allowed job of the queue read (address with partition above
  slot, eight slots a partition), and the queue manager's descriptor and staging RAMs any word.
  The key store's RAM stores one word at an address the solver picks, reads others as zero and may
  stick at a nonzero value, and no port writes a slot while its zeroization runs.
- ``claim`` assumes a claim is given back once, by its holder, a context claims only its validated
  request's record, claims other than a ``KEY_ZEROIZE`` clear only after the partition's reset,
  zeroizations are offered only for claimed records, and a record is installed only by its writer
  after its users, at no more than its present length.
- The tasks of ``make formal-qmgr`` choose the key store's quiet input freely, one bit for even
  slots and one for odd, so imports and generations wait beside later jobs.

The inductions' invariants are proved with their task and checked in the unit testbenches. For the
scheduler they tie waiting jobs to their partition and handed request, busy stub cores and CRT
legs to their budgets, and the pass count to the ring distance. For ``once`` an entry is owed a
completion exactly from ``JOB_STAGE`` to ``JOB_WRITE``, a partition's open count equals its owed
entries less a record leaving for the overflow FIFO, and every burst is counted in its entry. For
``window`` only the active partition holds entries, queued write commands lie in its windows, and
at quota one the beats fetched equal those sent plus those in the skid buffer.

Planted faults
~~~~~~~~~~~~~~

Each fault below, planted in a copy of the unit, makes its check fail.

===================================================  ===============================================
Fault                                                Check that fails
===================================================  ===============================================
round-robin pick ignoring the credit check           ``deficit_bounded``, ``formal-sched``
second half allowed onto its first half's core       ``second_half_elsewhere``, ``formal-sched``
completion raised for an overflow record             ``open_is_owed``, ``formal-qmgr``
write landing in a slot not owned                    ``read_returns_last_write``, key store tasks
engine ignoring the use count                        ``engine_after_users``, key store tasks
write claim without the overlap test                 ``records_apart``, key store tasks
key store without its overlap test                   ``records_apart`` in ``test_overlap``
owner change not searching every live record         ``a_engine_spares_users``, owner-change test
rank off by one in ``burst_after_prev``              ``test-qmgr-build-min``
===================================================  ===============================================

Limits of the proofs
~~~~~~~~~~~~~~~~~~~~

- The window property is proved with one partition active, because the AXI ports do not name a
  burst's partition. In simulation the checker takes it from the read tracker or the writer's
  command (``ar_in_own_window``, ``aw_in_own_window``).
- A data burst to the ring's tail entry looks like a record, so ``window`` takes records from the
  writer's command, and ``order`` and the testbench by address.
- ``order`` at depth 26 reaches a ring record's write burst (step 24) but no job run on a core.
  The first ring record comes at step 32 (``reach``).
- PDR does not close ``aw_burst_length``, which ``once`` proves instead. ``local``, ``order``,
  ``reach`` and ``cover`` use one window a partition to stay within the time-out.
- The ``sched`` harness never changes a quantum, so the quantum of a step and that of the idle
  cap's compare are always equal there. Quantum changes are exercised by ``test_idle_weight``
  alone.
- A scheduler request with entropy words could be rejected as it is handed over, so the harness
  keeps requests to none, and no scheduler assertion states this.
- In ``zero`` the frame phase is free, so a zeroization (about 90 cycles on the real frame) ends
  within depth 40. The word model with traffic on every port is proved to depth 24 only, and the
  import's wait before staging is outside ``claim``.

Completion bound of the queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A whole-unit proof does not close within the time-out, so we prove the completion time stage by
stage. Each task of ``formal/qmgr/qmgr_stage.sby`` takes one unit of ``rtl/host/srg_qmgr_*.sv``
with two partitions, four windows, a quota of one or two, the 2,048-bit build's sizes and no
partition reset. Its inputs keep to its neighbours' proved rules or to the environment below, with
``PATIENCE`` = 2 and ``R`` the job's run time. Every bound is proved by k-induction except the read
side's, which ``read`` asserts and ``stage`` assumes. ``make formal-qmgr-completion`` runs these
tasks and the covers ``stage_cover`` (depth 16) and ``writer_cover`` (depth 24) outside ``make
formal``, and fails while ``read`` does not close.

===============  ===================================================================================
Neighbour        Rule, in cycles
===============  ===================================================================================
Read memory      address waits at most ``PATIENCE``, bursts answered in address order, each beat
                 within ``PATIENCE`` of the previous beat or the address
Write memory     address or data beat waits at most ``PATIENCE``, response within ``PATIENCE`` of
                 address and last beat
Overflow FIFO    a record waits at most ``PATIENCE``
Scheduler        an offered job waits at most ``PATIENCE``
Cores and guard  a result for a job the scheduler took comes within ``R`` and holds until taken
Key store        a zeroization offer is taken after ``PATIENCE``, a job's offer after ``PATIENCE``
                 refusals, a zeroization ends and a quiet input follows within ``PATIENCE``
===============  ===================================================================================

============  =====  =============================================================  ================
Task          Depth  Properties and bounds in cycles                                Rests on
============  =====  =============================================================  ================
``fetch``     2      ``descriptor_request_held``, ``descriptor_request_legal``,     T3
                     ``take_legal``
``read``      1      ``descriptor_granted_in_bound`` < 8                            ``fetch``
``read``      1      ``operand_granted_in_bound`` < 445                             ``stage``
``read``      1      ``operands_done_in_bound``, ``descriptor_done_in_bound`` <=    ``fetch``,
                     437 after the last grant                                       ``stage``
``validate``  4      ``verdict_in_bound`` < 109, ``record_fits_staging``,           none
                     ``record_fits_writer``
``stage``     4      ``allocated_in_bound`` < 15,145                                ``validate``,
                                                                                    ``read``, T2
``stage``     4      ``issued_in_bound`` < 7,571, ``finished_in_bound`` < 8,009,    ``read``
                     ``room_when_empty``
``offer``     24     ``taken_in_bound`` < 20, ``handed_in_bound`` < 5               scheduler, T1
``zero``      24     ``offered_in_bound`` < 21, ``zeroized_in_bound`` < 68          key store, T1
``writer``    6      ``result_taken_in_bound``, ``end_taken_in_bound`` < 4          ``validate``,
                                                                                    cores, T4
``writer``    6      ``burst_in_bound`` < 54, ``burst_started_in_bound`` < 4,       write memory,
                     ``retired_in_bound`` < 3                                       overflow FIFO
============  =====  =============================================================  ================

The ``read`` task also rests on the read memory rule. The table rules T1 to T4 are kept by the job
table and arbiters in ``srg_qmgr.sv``, which no task proves, so they are read from the RTL. The
``writer`` harness carries a copy of the end arbiter.

- T1: an entry moves at most one state a cycle, so one that leaves ``JOB_READY`` is back no sooner
  than 9 cycles later, and one whose zeroization ends is pushed again no sooner than 6.
- T2: a job is pending for staging from its verdict or its writer wait's end until staging takes
  it, and its staging is freed only after it finished.
- T3: a partition's occupied count is its entries that are not free, and its ``SQ_HEAD`` holds
  while it fetches.
- T4: at quota two in two partitions at most four jobs are in flight, so a writer entry is free.

=============  ==============  =====================================================================
State          Cycles          Sum of proved bounds
=============  ==============  =====================================================================
``JOB_READ``   8,010           ``finished_in_bound`` and the table's move
``JOB_READY``  20              ``taken_in_bound``
``JOB_RUN``    9 + ``R``       ``handed_in_bound``, cores and guard, ``result_taken_in_bound``
``JOB_ZERO``   68              ``zeroized_in_bound``
``JOB_END``    16              ``end_taken_in_bound`` for each of at most four ended jobs
``JOB_WRITE``  1,200           four entries of at most five bursts of 58 cycles
                               (``burst_started_in_bound``, ``burst_in_bound``) and 10 an entry
``JOB_STAGE``  39,532 + ``R``  the other job is allocated (15,145), finishes (8,010), is taken
                               (20), runs (9 + ``R``), writes the record this job uses (1,200) and
                               leaves it quiet (3), and this job is allocated (15,145)
=============  ==============  =====================================================================

The longest path from the verdict is ``JOB_STAGE``, ``JOB_READ``, ``JOB_READY``, ``JOB_RUN`` and
``JOB_WRITE``, so every accepted descriptor completes within 48,771 + 2 ``R`` cycles once the read
side's bounds hold. The read memory rule dominates, because a burst may wait behind eight operand
bursts and two descriptor reads at one beat every three cycles. The bound has these limits:

- It is not proved until ``read`` closes, and the ``JOB_WRITE``, ``JOB_END`` and ``JOB_STAGE``
  bounds and the total are sums of proved bounds, not one proof.
- ``read`` links each outstanding burst to the ID granted before it (``burst_after_prev``,
  ``last_granted``). Its base case passes, and the step at depth 1 stays open at the time-out
  without a counterexample. ``total_counted`` (the beat total equals the outstanding bursts'
  beats) is a candidate for replacement by invariants along the links.
- The bounds hold at two partitions, a quota of at most two, the 2,048-bit build, no partition
  reset and a read memory that answers in address order. With more jobs than its four entries
  the writer can be full, and a result then waits for a retirement.

Key store split
~~~~~~~~~~~~~~~

``make equiv-keystore-split`` proves the key store of commit ff9e4d6 (``EQUIV_KEYSTORE_SPLIT``),
which split it into units of its own (record table and claims, overlap test, owner-change search,
zeroization engine and RAM access), equal to its single-module form of commit 527d1a5
(``EQUIV_KEYSTORE_REF``). Both trees are taken from git into the build folder. The split key store
is synthesized at the default build with its inner stages, and the equivalence checker proves it
against the earlier RTL sequentially, with the registers free rather than paired by name and
unknown reference values taken as don't-care. The proof covers the split alone. The later change
of the claim cycle (review case L21) moves logic across registers and is covered by the key
store's tests and proofs instead.

Coverage
--------

``make coverage`` builds every unit testbench and the two-core top-level testbench under Verilator
with line, branch and user coverage, runs each from random register values
(``+verilator+rand+reset+2``) and merges the data with ``verilator_coverage``. The check counts the
points of ``rtl/`` merged over instances and runs, per unit and in total. It fails when lines or
branches are below 90%, when a testbench does not build or fails a run, or when a cover point is
not hit. Units below 90% are printed with their uncovered lines, and ``build/coverage/gaps.txt``
lists those of every unit.

Testbench files are compiled without counters (``dv/coverage/coverage.vlt``), but their cover
properties and covergroups count. Code that no build elaborates has no points. The common cells
run with RAMs in flops and on the macro models, so both branches of the RAM wrappers count.
Verilator 5.052 never counts an ``if`` or ``case`` arm that ends in ``return``, so functions use a
result variable and one ``return`` at the end. Verilator ignores ``binsof`` and its
``get_coverage()`` returns 0, so the covergroups use neither and are read from the coverage data.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` lists each exclusion by line range or function name with its reason.

=====================================================================  =============================
Excluded                                                               Reason
=====================================================================  =============================
``srg_sram_1p_model``, ``srg_sram_2p_model``                           macro models
``macro_depth``, ``macro_width``, ``macro_area``, ``tiling_area``,     elaboration only (RAM macro
``cheapest_macro``                                                     choice)
``first_digits_table``, ``passes_table``, ``ram_depth``                elaboration only (multiplier
                                                                       and core tables)
``rsa_costs``, ``ecc_costs``, ``barrett_constants``, ``small_primes``  elaboration only (key
                                                                       generator tables)
``modexp_cost``, ``digit_count``, ``band_start``, ``fixed_table``,     elaboration only (cost unit
``ecc_table``                                                          tables)
``sized``, ``expected_cost``                                           simulation only (cost unit
                                                                       assertion helpers)
=====================================================================  =============================

Cover points
~~~~~~~~~~~~

The cover points are in checkers bound into the units (``dv/sched/sched_cover.sv``,
``dv/qmgr/qmgr_cover.sv``, ``dv/keystore/keystore_cover.sv``, ``dv/keystore/entropy_cover.sv``,
``dv/core_ecc/eccseq_cover.sv``), in the property checkers and in the key store's testbench.
``make coverage`` checks the list in ``dv/coverage/cover_points.txt``, where a covergroup stands
for each of its bins, so the 30 entries give 52 points, and every one must be hit.

============================  ========  ============================================================
Cover point                   Unit      Samples
============================  ========  ============================================================
``partition_in_debt``         sched     a partition's deficit below zero
``passed_over_twice``         sched     a waiting partition passed over twice by the round robin
``record_in_budget_ended``    sched     a CRT record checked against its legs' budget to its end
``refused_core_read``         keystore  a core read of a slot its partition does not own
``zeroized_word_read``        keystore  a word read back as zero after a zeroization
``zeroization_refused``       keystore  a zeroization stops at a slot its partition does not own
``zeroization_mismatch``      keystore  a zeroization read-back finds a nonzero word
``claimed_job_zeroized``      keystore  the engine takes a job zeroization of a claimed record
``stuck_word_zeroized``       keystore  a zeroization ends over a stuck word
``cg_key_record.state``       keystore  a claim finds its record in each state (6 bins)
``cg_key_record.claim``       keystore  each kind of claim (3 bins)
``record_on_ring``            qmgr      a completion record reaches the ring
``record_to_overflow``        qmgr      a completion record goes to the overflow FIFO
``ring_resumed``              qmgr      a paused ring resumes
``resumed_with_overflow``     qmgr      a ring resumes while the overflow FIFO holds its records
``overflow_drained``          qmgr      records reach the ring again once the overflow FIFO is empty
``reset_with_jobs``           qmgr      a partition reset with jobs in flight
``cg_reset_stage.stage``      qmgr      a partition reset finds a job in each stage (10 bins)
``quota_reached``             qmgr      a ring with work waits at its quota
``full_read_burst``           qmgr      a 16-beat read burst
``full_write_burst``          qmgr      a 16-beat write burst
``record_under_window_rule``  qmgr      a completion record under the window proof's rule
``data_under_window_rule``    qmgr      a result burst under the window proof's rule
``cg_ecc_end.status``         eccseq    every end of a job, early ends included (7 bins)
``word_to_core``              entropy   a word streamed to a core
``word_to_keygen``            entropy   a word taken by key generation
``source_held_full``          entropy   the source waits while every core FIFO is full
``health_failure``            entropy   a health failure sets the latch
``words_after_failure``       entropy   reserved words still stream after a health failure
``health_cleared``            entropy   the latch is cleared
============================  ========  ============================================================

The bins are ``not_owned``, ``invalid``, ``free``, ``in_use``, ``writing`` and ``zeroizing`` for
the record states, ``user``, ``writer`` and ``zeroize`` for the claims, ``fetch``, ``desc``,
``check``, ``stage_wait``, ``read``, ``ready``, ``run``, ``zero``, ``ended`` and ``write`` for the
reset stages, and ``ok``, ``point_invalid``, ``key_invalid``, ``sig_invalid``, ``fault``,
``retry`` and ``key_slot`` for the ECC ends. The reset stages come from the ``reset_stage_*``
tests, and ``fetch``, ``run`` and ``write`` from the other reset tests in the coverage set.

Runs shared with the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every stimulus of ``make test`` runs once with assertions on, under Verilator with coverage or on
the simulator. A Verilator build (``verilator-<bench>``) is shared by its runs
(``verilator-<bench>-<run>``), the tests take their verdict from them, and a run keeps its
verdict, so ``make coverage`` after ``make test`` only merges the data.

==================  ==========================================  ====================================
Unit                Verilator, with coverage                    Simulator in ``make test``
==================  ==========================================  ====================================
common              RAMs in flops and on macros                 the same two runs
mmul                2 and 8 PEs                                 3 and 5 PEs
bnalu, guard        the unit test                               none
divstep             default build                               2,048-bit build
regs                default build                               small build
sched               default build                               one-core build
qmgr                default build                               layout and minimum builds
keystore, entropy   default builds                              small builds, macros, owner cases
keygen              ``pass``, ``reset_in_steps``                none
keygen_fetch        the unit test                               none
core                4 keys and the directed cases               the CI cases
core_ecc            2 private jobs a curve                      the CI cases
top                 ``COV_TOP_TESTS`` on the two-core build     the rest of ``TOP_CI_SMALL``, other
                                                                builds
==================  ==========================================  ====================================

The core testbenches run their CI cases on the simulator too, which takes less processor time than
a coverage build. The top level's coverage build defines ``TB_NO_LONG_TESTS``, which leaves out
the performance, ECC and key-generation tests, whose units are measured by their own testbenches.
``COV_TOP_TESTS`` holds the RSA and host tests that reach points no unit testbench reaches, and
the reset tests but ``reset_idle`` and ``part_reset_idle``. Those two, ``smoke``, ``entropy``,
``random``, ``cq_full`` and ``composite_import`` add no points, and ``crt`` and ``public`` cost
far more than they add, so they run on the simulator. Each top-level test runs in a ``fork`` of
its own, because Verilator does not compile one function that holds all tests.

Verilator is a two-state simulator, so a concurrent assertion on ``$isunknown`` never fails there.
Such checks are in the RAM wrappers, the macro models, the multiplier, both sequencers and the
queue manager's window check, and the simulator runs them in the common cells' testbench, the
multiplier at 3 and 5 PEs, the core testbenches and its top-level tests. No concurrent assertion
uses ``or``, ``within`` or ``[->N]`` on sequences, which Verilator accepts but does not check. A
property that needs one must run on the simulator and be listed here.

Mutants
-------

A mutant is a one-line fault in the RTL, kept as a row of ``mutants/table.tsv`` with the file,
line, old and new text and the unit test that should find it. ``mutants/draw.py`` draws new rows
from the files of each unit in ``mutants/units.tsv``. Rows are only added, and a row leaves only
when it no longer builds or its line is gone. ``make mutants`` runs the rows of the units in
``mutants/joined.txt``, each in a copy of the tree under ``build/mutants`` that takes its test's
baseline build folder with file times kept. Every test first runs without a mutant and must pass.
A mutant's time-out is six times its test's wall time and at least 900 s.

==================  ================================================================================
Outcome             Rule
==================  ================================================================================
killed              the test fails with a message raised while it ran (an assertion, the checker's
                    failure count or the cycle watchdog)
proved equivalent   the test passes and the row's proof in ``mutants/proofs.tsv`` ran and passed
waived              the test passes and the row is in ``mutants/waivers.tsv`` with its reason
survivor            the test passes, unproved and unwaived, even when listed in
                    ``mutants/known_survivors.tsv``
no verdict          the test did not build or ran past its time-out, never a kill
==================  ================================================================================

The run fails on a survivor or a row without verdict, on a killed row still listed as a waiver,
proof or known survivor, and on more than two waivers. ``MUTANT_JOBS`` rows run at once (half the
processors by default), and ``python3 mutants/run.py --ids`` runs single rows. A failing Verilator
run's error lines start with the simulation time for an assertion, which the script takes for a
kill, and a build error for none.

Each row names the shortest simulator target that kills it, never one that builds under Verilator,
because that would pay a whole build for every mutant. These are one-build targets
(``test-mmul-pe<N>``, ``test-divstep-default``, ``test-regs-default``, ``test-sched-default``,
``test-qmgr-build-<build>``, ``test-keystore-default``, ``test-entropy-default``), the targets
``test-<unit>-sim`` of common, mmul, divstep, regs, sched, qmgr, keystore, keygen and keygen-fetch,
``test-keygen-sim-keys``, ``test-core-short`` and ``test-core-ecc-short``. The core rows M007,
M015, M017 and M027 name ``test-top-small-modexp``, and M014 ``test-qmgr-build-min``.

A proof writes the row's file with the fault and a renamed module, and proves it equal to the
original on a miter that compares every output in every cycle from reset. ``make
mutant-proof-M036`` proves M036, the clear value of the divstep pass's sign register of y, by
induction. The miter assumes the pass's input rules (a pass starts only when idle and with at
least one word, as ``div_size_ok`` ensures), and the mutated copy's multipliers hand on the
original's products, whose operands it proves equal. The proof fails without the word rule and
with a fault in the sign register's feed. M020, which clears a scheduler CRT record's drop flag in
the partition-reset branch, is waived on an argument from the reset protocol that no tool has
checked.

Known failures
--------------

A test that finds a fault of the design stays in the suite, listed in ``KNOWN_FAILING``
(``TOP_KNOWN_FAILING``, ``KEYGEN_KNOWN_FAILING``, ``SCHED_KNOWN_FAILING``) and the README's known
issues. Beside the list,
each such test has the message of its failed checks as a regular expression
(``KNOWN_MESSAGE_<target>``), the number of checks that fail (``KNOWN_CHECKS_<target>``) and the
simulator's log (``KNOWN_LOG_<target>``). It runs beside the others, and it fails as listed only
when all of the following hold for its log:

- every failed check ("ERROR at cycle N: ...") has the listed message, and there are exactly as
  many as listed,
- the test reaches its closing line ("N passed, M failed") with M equal to the listed number,
- the only message raised in the run, that is the only line above the simulator's mark
  (``SIM_RUNTIME_MARK``), is the testbench's own verdict (``top: FAIL`` or
  ``tb_keygen: N errors``).

Any other failed check, failed assertion, watchdog or missing closing line fails the suite, and
so do a build error, a missing tool, a missing log and a known failure that passes.

The list holds ``test-top-small-fair_rounds``, whose partition of weight 1 gets 5.97% less than
its share, because one 512-bit Miller-Rabin round (60,968 core cycles) is larger than 5% of that
share. It fails one check, "a share is more than 5% from its weight's share". The list also
holds ``test-sched-fair-staged``, whose partition of weight 8 gets 32.4% less than its share when
its jobs are handed over one at a time (review case L26), with one check of the same message. Outside CI, the ``read`` task of
``make formal-qmgr-completion`` fails, and so do ``fair_private_rsa2048`` and ``fair_private_p256``
of ``make perf-fair-private``, whose shares miss 5% because one signature (513,577 or 890,124
core cycles) is 64% or 111% of the weight-1 partition's share of the window (800,000).

CI
--

CI runs ``.ci/run``, which installs the packages the flow needs and calls ``make -j$(nproc) ci``.
``make ci`` runs ``CI_TARGETS`` (test, formal, mutants, lint, elab and coverage) side by side,
each in its own make with its log in ``build/ci/<target>.log``, and prints each target's result,
wall time and processor time. Coverage starts after the test suite, whose Verilator data it
merges. Every target runs to its end, and ``make ci`` then fails if any failed. ``.ci/run`` prints
the wall time and the user and system time of the whole run, package installation included.

CI aims at half an hour. The run of commit 8168f97 on eight otherwise idle processors took
1,431 s, the run of commit b893443, on eight processors that also ran the release runs, 2,622 s,
and the run of commit 419619d on two processors that ran nothing else 5,283 s (section Times).

``make test`` holds the unit targets, ``test-top-tlm``, ``test-top-tlm-ecc``,
``test-top-tlm-keygen``, ``perf-flood`` and these top-level runs:

===========  =======================================================================================
Build        Tests in CI
===========  =======================================================================================
two-core     ``TOP_CI_SMALL``
default      ``smoke``, ``modexp``, ``crt``, ``crt_all``, ``light_fetch_*``, ``part_reset_pair``,
             ``light_generation``
min          ``smoke``, ``crt_all``, ``light_fetch_*``, ``light_generation``
layout       ``crt_all``
one-core     ``reset_idle``, ``ecc_nonce_p256``, ``part_reset_pair``
half_bits    ``modexp_window_caps``
===========  =======================================================================================

============================  ======================================================================
Target outside CI             Runs
============================  ======================================================================
``test-core-full``            long cases of the unit tests, also in ``test-core-ecc-full``,
                              ``test-mmul-full`` and ``test-divstep-long``
``test-core-keys-full``       50 keys at 2,048 and 50 at 4,096 bits with e = 3, 2^32 - 5 and 65537
                              in turn, each with its own import and CRT signature, every import and
                              half equal to the cost function, in runs side by side
                              (``test-core-keys-<bits>-<run>``)
``check-programs``            ECC programs on the word-level model, with ``check-early-ends``
``coverage-divstep``          the divstep engine's own coverage
``test-top-full``             ``public``, ``crt``, ``malformed``, ``cq_fail``, ``part_reset``,
                              ``part_reset_crt``, ``random``, ``charges``, ``reset_crt_in_flight``
                              on the default build, ``modexp_window`` on ``half_bits``, and
                              ``test-top-reset-pair-long``, beside everything of ``test-top`` and
                              ``test-top-verilator``
``test-top-reset-pair-long``  ``part_reset_pair_sweep`` on the two-core, one-core and default
                              builds, resets at every second cycle from 280 to 380 after each
                              half's dispatch with the checks of ``part_reset_pair``, and resets
                              before, inside and after each half's pair write-back
``test-top-ecc-full``         ``ecc_*_p384``, ``ecc_*_p521``, ``ecc_x25519_many`` on the two-core
                              build, ``ecc_nonce_p384``, ``ecc_nonce_p521`` on the one-core build
``test-top-keygen-full``      ``kg_p384``, ``kg_p521``, ``keygen_smoke``
``test-top-keygen-long``      ``kg_long_*`` and ``kg_light_load*_long`` on the default build
``test-top-sweep``            ``TOP_TESTS_SWEEP`` on min, layout, two_pe, half_bits and default
``perf-sign``, ``perf-fair``  415 s and 331 s of wall time at commit ed38c79, on a machine shared
                              with the other release runs (the README's release runs)
``perf-fair-private``         ``fair_private_*`` on the default build, 5 to 12 minutes of processor time each
``perf-fair-public``          ``fair_public`` on the default build, 258 s of wall time at commit
                              ed38c79 beside the other release runs
``formal-qmgr-completion``    the stage bounds of the queue manager
``pnr``                       the layout build laid out whole, the routed netlist proved equal to
                              the RTL, and the top-level gate test and the reset check on the
                              synthesized and on the routed netlist
``equiv-keystore-split``      the key store proved equal to its single-module form
``mutant-proof-M036``         run by ``make mutants`` when its row survives
============================  ======================================================================

Times
~~~~~

The figures are those of ``.ci/run`` on a clean clone with an empty ``HOME``. The run of commit
8168f97 had eight processors to itself. The run of commit b893443 had eight processors that also
ran the release runs, so its times measure that load. The run of commit 8db9228, pinned to
processors 0 and 1, ran beside other work on processors 2 to 7 and was stopped after 6,100 s in
``make test``. The run of commit 419619d was pinned to processors 0 and 1, which ran nothing else,
while processors 2 to 7 ran release runs for its first 21 minutes.

=================  ========================  ========================  ========================  ========================
Step               8168f97, eight, wall s    b893443, eight, wall s    8db9228, two, wall s      419619d, two, wall s
=================  ========================  ========================  ========================  ========================
``make test``      1,427                     2,616                     stopped                   5,277
``make formal``    450                       939                       1,244                     617
``make mutants``   216                       331                       1,536                     423
``make lint``      404                       660                       619                       311
``make elab``      4                         13                        5                         4
``make coverage``  1                         2                         not run                   2
whole run          1,431 (processor 10,349)  2,622 (processor 12,612)  stopped after 6,100       5,283 (processor 10,498)
=================  ========================  ========================  ========================  ========================

Every simulation, coverage build and run and mutant row keeps its wall and processor seconds in a
``.time`` file beside its log. ``python3 dv/coverage/steps.py build`` prints the slowest steps with
the totals of each kind, and ``make ci`` writes them to ``build/ci/steps.txt``.

Start order
~~~~~~~~~~~

On few processors the order of the steps sets the end of the run. ``CI_TARGETS`` starts the suite,
the largest target, and the proofs, which hold the longest steps, first. In the suite the steps of
``TEST_FIRST`` start first, so that it ends on short steps. These are the top level's Verilator
build, its longest ECC tests, ``perf-flood``, the two core testbenches, the queue manager's
Verilator build, ``test-top-one-ecc_nonce_p256`` and ``test-top-default-crt``. Their inputs
(``TEST_INPUTS``) are made before a ``.WAIT``, because make comes back to a step whose inputs are
still being made only after walking the whole tree. The Makefile uses ``.NOTINTERMEDIATE`` rather
than ``.SECONDARY``, under which make puts off a missing file until a target needs it and ignores
``.WAIT``. Every simulation is pinned to a processor that no other simulation holds, and runs
unpinned only when every processor is held, because the simulator's second thread would otherwise
compete with its own simulation.
