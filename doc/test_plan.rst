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

Every target below is in ``make test``. The longer runs of the same testbenches stay outside CI
(CI).

=========================  ======================================================================
Target                     Checks
=========================  ======================================================================
``test-model``             the C model against libcrypto: Montgomery products, exponentiation,
                           inverses and CRT signatures on keys made afresh on every run
``test-model-ecc``         the curve model against libcrypto: RFC 7748 vectors, twist and
                           low-order points, ECDSA and ECDH on every curve
``test-top-tlm``           the transaction-level model's RSA predictions and cost figures
``test-top-tlm-ecc``       the same for ECC
``test-top-tlm-keygen``    the model's libcrypto checks of generated keys, on keys from Python's
                           cryptography and on a tampered copy of each
``test-mmul``              the multiplier at 2, 3, 5 and 8 PEs, m = 1 to 128, exact cycles, the
                           Montgomery invariant on every product, port rules, reset in mid-product
``test-bnalu``             every ALU operation at m = 1 to 128 with exact cycles
``test-common``            RAM wrappers, FIFOs, frame and arbiter, RAMs in flops and on macros
``test-core``              RSA on two core instances at 512 and 1,024 bits, corner cases, equal
                           cycles over 50 keys, cycles equal to the cost functions
``test-core-ecc``          ECC on one core (P-256, X25519): results against Python's
                           cryptography, exact r and s, corner cases, equal cycles equal to the
                           cost functions over ten keys a private operation, imports over slots
                           that hold another key's words, the last point check forced to fail,
                           and a program table that never loads a result register by a transfer
``test-divstep``           inverses, gcds and exact divisions up to the largest size against
                           Python, equal cycles over 50 inputs a size, scrub, release, reset in
                           mid-operation
``test-qmgr``              the queue manager with models of its neighbours, errors,
                           backpressure and resets in mid-traffic (below)
``test-regs``              management registers and partition pages against the C header
``test-keystore``          key store and entropy distribution, default and small builds, the key
                           store on macros, and two cases run alone (below)
``test-sched``             scheduler and guard with stub cores, default and one-core builds
``test-guard``             the guard alone: slots, release order, hand-over entries, alarm causes
``test-keygen``            the key generator with models of its neighbours: RSA-512, P-256 and
                           X25519, two partitions at once, reset and entropy failure in
                           mid-generation, slots not owned, e = 3 and 65537, a p at the bottom of
                           its range, slow entropy with draws that yield, keys checked by Python
``test-keygen-resets``     partition resets in each step of the executor
``test-keygen-fetch``      the request hand-over: e read on the shared phase, an e of 2^32 or
                           above passed on as zero, the staged word released in the cycle a
                           context takes the request, no staging read for ECC, no request or
                           release after a partition reset
=========================  ======================================================================

``test-keystore-owner-mark`` checks that a free ``KEY_ZEROIZE`` offered in the cycle after an owner
change's mark waits for the owner change, and ``test-keystore-owner-writer`` that a writer whose
claim keeps a longer old length is kept off an owner change's slot inside that length.

``test-qmgr`` also checks these cases:

- an import waits behind a held signature while later jobs of its partition complete, a signature
  on the record gets ``KEY_STATE``, and the import is then placed ahead of a later job waiting for
  room, while a second import of a free record completes,
- a partition reset while an import waits beside staged and running jobs writes no record, clears
  the wait and disturbs no other partition,
- a window narrowed after validation fails the result burst,
- a partition reset in the cycle the key store tests a signature's header lookup gives the granted
  claim back,
- the staging order at every placement.

Checkers in the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property is also written as concurrent SVA that runs in the unit's testbench, so
``make test`` checks it on every simulated cycle. The queue manager, the key store and the
scheduler each have a checker bound into their testbench (``dv/qmgr/qmgr_props.sv``,
``dv/keystore/keystore_props.sv`` and ``dv/sched/sched_props.sv``), which also carries the
invariants of the unit's inductions (``srg_qmgr_proof_props``, ``srg_sched_proof_props``) and the
key store's shadow of the record claims (``srg_keystore_claim_props``). The scheduler's testbench
opens key-generation requests of its own without a hand-over, so there a sub-job of a handed
request is counted (``sub_job_of_handed_request``) rather than refused.

A property that rests on a rule of a harness is checked only while the testbench keeps that rule,
because the testbenches break it elsewhere on purpose. Each such case has a cover point:

- ``record_used_in_budget`` is checked on a CRT record while each half it has reported used at
  most half the job's cost. The testbench runs the second half of an odd cost one cycle longer,
  so those records are left out (``record_in_budget_ended``).
- ``job_on_record`` is checked on a job zeroization whose record held a ``KEY_ZEROIZE`` claim in
  the shadow when the engine took the request (``claimed_job_zeroized``).
- The key store's testbench lays a nonzero value over one word of the RAM at every falling edge
  while 16 job and owner-change zeroizations run over it, and ``stuck_word_fails`` requires each
  to fail (``stuck_word_zeroized``). The model reaches the flop array only, so the macro build
  leaves this test out.
- The ``window`` task's invariants hold with one partition's ring enabled, every quota one and the
  settings held. The queue manager's testbench ends with a scenario that keeps this rule and
  raises a flag for its time, and ``srg_qmgr_window_props`` checks the invariants and every burst
  against the active partition's windows while the flag is raised (``record_under_window_rule``,
  ``data_under_window_rule``). Elsewhere a burst is checked against the windows in its first
  cycle only.

``srg_qmgr_bound_props`` (``dv/qmgr/qmgr_bound_props.sv``) runs the stage bounds of the
completion time that the unit testbench can meet: ``verdict_in_bound`` with the build's longest
record, ``record_fits_staging``, ``record_fits_writer``, ``descriptor_request_held`` while the
windows hold, ``grant_only_asked``, ``issued_in_bound`` while every operand grant comes within 445
cycles, ``room_when_empty``, ``offered_after_take``, ``result_taken_in_bound`` and
``end_taken_in_bound`` while the writer has a free entry, ``burst_in_bound`` while address and
data beats wait at most two cycles, and ``retired_in_bound`` while the overflow FIFO takes a
record within two. The read bounds, ``allocated_in_bound``, ``finished_in_bound``,
``taken_in_bound``, ``zeroized_in_bound``, ``burst_started_in_bound`` and ``take_legal`` have no
twin, because the testbench's memory reorders read IDs and stalls at random and it runs more
partitions at larger quotas. ``srg_qmgr_read_order_props`` keeps the read side's grant order and
checks ``last_granted`` and ``burst_after_prev``, with the tracker flags as the busy IDs
(``listed_tracked``).

The key store's testbench also runs ``records_apart`` over all 512 slots, and the key store
asserts ``a_engine_spares_users`` and ``a_owner_after_job_zero`` itself. In simulation a range
whose zeroization reports OK is set to zero in the checker's copy, so every later read checks
what the zeroization wrote.

Top-level checks
----------------

The transaction-level model predicts every completion record from the descriptor and the data it
points to, the ``charged`` field included. Private jobs are charged their exact cost and public
jobs the cycles they use, which the cost functions give from the data (zero digits of a modular
exponentiation, a modulus shorter than its size, the early exit of a public Miller-Rabin round). A
signature whose message is at or above N is charged once for each half that started.

The testbench also checks on the observation points (below):

- every core's hold, from its dispatch cycle to its end report, equals the cycles it reports, and
  each record's charge equals the sum of the holds of its job,
- every core key-store request comes from the partition that owns the slot,
- the alarm stays low in every test that does not expect it,
- at quiet points, ``BUSY`` and ``CHARGED`` of each partition equal the sum of its records'
  charges plus the cycles of its aborted jobs.

Every test runs with the charge counters and the import that computes N (``+charge_counters``,
``+import_computes_n``). A build is selected with ``TB_BUILD_CFG``, set to the name of the build's
constant in the build table of the Makefile.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Build
     - Make target prefix and shape
   * - two-core
     - ``test-top-small-<test>``, 2 cores, 8 PEs, 4 partitions, 2,048 bits
   * - default
     - ``test-top-default-<test>``, 4 cores, 8 PEs, 8 partitions, 4,096 bits
   * - one-core
     - ``test-top-one-<test>``, the layout build (1 core, 8 PEs, 2 partitions), where a test
       controls the entropy words a job takes
   * - min, layout, two_pe, half_bits
     - ``test-top-<build>-<test>``, the shipped builds of the Makefile

Waits and watchdogs
~~~~~~~~~~~~~~~~~~~

The top-level watchdog stops a test at 8,000,000 cycles, and the ECC, key-generation, performance
and long tests raise it for their own run. A wait for records fails when no record arrives for its
stall limit. A job can hold its core for its whole charge without a record, so the limit is
400,000 cycles for the bus and host plus the longest charge the model gives for a job queued so
far. The 1,024-bit tests also allow the sum of the charges queued, which the one-core, two-PE build
needs, and the ECC tests wait 6,000,000 cycles. A test passes only when it prints its closing line
with zero failures, so a test that ends without it fails.

Host and RSA tests
~~~~~~~~~~~~~~~~~~

========================  ========================================================================
Test                      Checks
========================  ========================================================================
``smoke``                 register map, unmapped addresses, page holes, key owner table
``modexp``                one public modular exponentiation end to end
``public``                public operations on up to four partitions
``crt``                   RSA-CRT signatures on two partitions
``malformed``             malformed descriptors end with their error and pause the ring, and a
                          doorbell while paused is kept until the resume
``unsupported``           key generations into slots not owned end with ``KEY_SLOT``
``cq_fail``               failed completion writes go to the overflow FIFO
``entropy``               entropy health failure and its latch
``random``                mixed jobs on every partition, random quotas and weights, each batch
                          ending with at most one malformed or failing job
``cq_full``               with ``CQ_HEAD`` held a four-entry ring takes three records and fetching
                          stops
``key_isolation``         partition 1 names partition 0's record in every way a descriptor can,
                          and each job ends with ``KEY_SLOT`` with no core read for partition 1
``crt_all``               signatures on every partition
``overflow_quota``        every record of a full quota goes to the overflow FIFO, whose records
                          still count against the quota after a resume
``composite_import``      an import of a composite prime is refused without an alarm and its
                          record signs nothing, and a good import into the same slots then signs
``charges``               the charge counters against the records and aborted jobs
``modexp_window_caps``    ``RSA_MODEXP`` across the caps of the window width (below)
``modexp_window``         the same at the widest tables and the largest size
========================  ========================================================================

Both window tests run on the ``half_bits`` build, where the operand registers are M = 64 words
apart (RSA operation costs, section Window widths). ``modexp_window_caps`` runs 1,088 bits (m = 34,
just above M / 2) with 1,088 and 1,044 exponent bits, where the table's width of 6 is cut to 4,
1,024 bits with 1,024 exponent bits (width 5 at m = M / 2) and 576 bits (width 5 just above
M / 4). ``modexp_window`` adds 2,048 bits with 2,048 and 1,044 exponent bits (width 4), and 1,024
and 512 bits at width 5. Some exponents are all ones, and one job of each run has the base
2^n - 1, above its modulus. Results must equal the model's and libcrypto's, and charges the
model's cost.

Resets
~~~~~~

Each reset is applied alone and in mid-traffic, and each port is used in the first cycle after the
reset ends.

The ``reset_stage_*`` tests write a reset of partition 1 while its job is in one stage of the queue
manager's job table, for the seven stages of ``cg_reset_stage`` that the other tests do not reach.
The memory, busy cores or a record's user hold the job in its stage, and the other partitions keep
jobs in flight. From the cycle after the reset is written, no completion write of the partition may
be issued (one whose address was already presented excepted) and no job of it dispatched. The page
is read back to back through the reset, and the first read accepted must return the reset value
within eight cycles of ``PART_RESET_DONE``. The other partitions must match the model, the
partition must then run a job, and the alarm must stay low. The stage a test reaches depends on
the design's timing, so a timing change must be checked against the stages the cover group
samples.

==========================  ======================================================================
Test                        Reset and checks
==========================  ======================================================================
``reset_idle``              global reset of an idle block while the APB, page and entropy ports
                            present transfers and every AXI ready is high. Nothing is taken in
                            reset, the page read and write and the entropy word are taken in the
                            first cycle after it and an APB setup completes in the next, and every
                            register holds its reset value. On the one-core build the signature
                            after it is predicted from the entropy words taken.
``global_reset``            global reset with jobs on two partitions, same first-cycle accesses
``part_reset_idle``         idle partition, page writes back to back until one is accepted, which
                            the page must then hold. Weight, quota, windows and key record are
                            kept and the record signs afterwards.
``part_reset``              a result burst stopped after its first beat
``part_reset_crt``          the same with two signatures on the cores
``part_reset_read``         the memory holds a read of the partition. ``PART_RESET_DONE`` stays
                            clear for the 4,000 cycles of the hold and the late data harms
                            nothing.
``part_reset_write``        the same with a write response
``reset_access``            page reads back to back through a reset in mid-traffic
``reset_crt_in_flight``     both halves of a signature run and a record write is on the bus
``reset_stage_desc``        four partitions' descriptor reads held and released together, the
                            reset written as the partition's last beat arrives
``reset_stage_check``       written as the partition's descriptor arrives at a busy validator
``reset_stage_stage``       the partition's third RSA-2048 exponentiation of 65 staged words waits
                            for space while two fill staging and wait for a core
``reset_stage_read``        the memory holds the job's operand reads for 4,000 cycles
``reset_stage_ready``       eleven rounds, each writing the reset one cycle earlier, from after the
                            hand-off (``job_valid``) to before the operands are all on chip
``reset_stage_zero``        a ``KEY_ZEROIZE`` waits for a signature on its record. The reset ends
                            without waiting for it, the next job runs later than the engine's bound
                            (80 cycles a slot and 11 a record), and an import then signs.
``reset_stage_end``         no write address taken, an unknown opcode of the partition waits for
                            the writer, addresses taken again 100 cycles after the reset
==========================  ======================================================================

Key records
~~~~~~~~~~~

These tests follow the specification's rules on overlapping records, waiting zeroizations and
staging beside a generation (Sarangi-PKA interface specification, sections Record state and users,
Zeroization and Rings). They run on the two-core build with P-256 and RSA-512 keys. A refused
writer or zeroization must end with ``KEY_SLOT`` (``KEY_STATE`` where a writer holds the record),
pause the ring as its status requires, use no core and leave its result buffer untouched. Every
signature that ends with ``OK`` is verified by libcrypto against the key it must have used. The
valid bits of ``KEY_OWNER`` must show the records afterwards, and the alarm must stay clear.

================================  ================================================================
Test                              Checks
================================  ================================================================
``kr_overlap_ecc_user_first``     while a signature on P-256 record h runs, imports at h + 2 and
                                  a generation at h + 1 are refused, and it signs with the old key
``kr_overlap_ecc_writer_first``   an import waits for a signature queued on its record, writers
                                  whose range reaches a waiting import or a running generation
                                  are refused, and both new records sign
``kr_overlap_rsa_user_first``     three signatures on an RSA-512 record wait on chip, and writers
                                  inside, covering or ending on the record are refused
``kr_overlap_rsa_writer_first``   an import at h waits for a signature, writers at h + 7, h + 13 or
                                  ending on h are refused, and so is one over a running generation
``kr_overlap_zeroize``            zeroizations naming an inner or last slot are refused, and
                                  zeroizations of whole records complete beside their neighbours'
                                  signatures
``kr_zeroize_beside``             another partition's zeroization completes while records wait for
                                  their users, each waiting zeroization ends after its users, and
                                  ``SQ_HEAD`` passes three waiting zeroizations
``kg_staging_full``               seven public RSA-2048 exponentiations staging 455 words (the
                                  region holds 192) complete before the generation ahead of them
``zeroize_queued_sign``           a ``KEY_ZEROIZE`` and an import of A validated behind a waiting
                                  signature on A, the import refused and A's valid bit clear, the
                                  signature ending first with the old key, A usable after a new
                                  import
``zeroize_waiting_import``        while imports into A and B wait, a ``KEY_ZEROIZE`` and a signature
                                  on either get ``KEY_STATE`` without a pause, and both keys sign
``writer_wait_beside``            behind an import waiting for an RSA-1024 signature, a short
                                  exponentiation, a zeroization of an idle record, a second
                                  signature (``KEY_STATE``) and an overlapping import
                                  (``KEY_SLOT``) complete before the signature, with partition 1
                                  submitting a short job every 8,000 cycles
``writer_wait_reset``             the same start, partition 0 reset while the import waits, no
                                  record or dispatch of it after the reset, an import then signs
``zeroize_bound``                 three partitions' ``KEY_ZEROIZE`` of 16-slot RSA-1024 records
                                  end within the round-robin bound (below)
``zeroize_held_record``           a ``KEY_ZEROIZE`` of a record that an import holds ends with
                                  ``KEY_STATE`` without a pause, and a second one clears the new
                                  record
``zeroize_held_generation``       the same with an X25519 generation waiting for an exchange
================================  ================================================================

In ``zeroize_bound`` partition 0's zeroization starts the engine while the memory holds the
records of partitions 1 and 2, and the addresses are taken again 100 cycles after its validation.
From the cycle its signature's record is written, partition 1's zeroization must end within two
records' time (80 cycles a slot and 10 a record) and two offer cycles, and partition 2's within
three, with 200 cycles allowed for the two record writes.

ECC tests
~~~~~~~~~

=======================================================  =========================================
Test                                                      Checks
=======================================================  =========================================
``ecc_sign_p256``, ``ecc_sign_p384``, ``ecc_sign_p521``  signatures verified under the record's
                                                         key, d = n - 1 among the keys
``ecc_verify_p256``, ``ecc_verify_p384``,                good and corrupted signatures, r or s of
                                                         0 and n, the point at infinity, invalid
                                                         public keys
``ecc_verify_p521``                                      the same
``ecc_ecdh_p256``, ``ecc_ecdh_p384``, ``ecc_ecdh_p521``  ECDH on two partitions, invalid peers
``ecc_x25519``, ``ecc_x25519_many``                      RFC 7748 vectors, low-order and twist
                                                         points, u at or above p
``ecc_import``                                           import, key slots, descriptor checks
``ecc_entropy``                                          only the verify runs under the latch
``ecc_nonce_p256``, ``ecc_nonce_p384``,                  one-core build, k = n - 1 and E = n
                                                         (k = 0, a retry), the entropy word each
                                                         nonce came from
``ecc_nonce_p521``                                       the same
``ecc_mixed``                                            ECC and RSA jobs together
``ecc_part_reset``                                       partition reset while a signature runs
``ecc_fault``                                            the last point check of one ``ECDH``
                                                         forced to fail gives ``FAULT``, no
                                                         output-slot write, the ``FAULT`` charge
                                                         and the ``POINT`` cause for that
                                                         partition alone, while the other
                                                         partition's job completes
=======================================================  =========================================

Key generation tests
~~~~~~~~~~~~~~~~~~~~

Every new key is checked through its use, with libcrypto on the public part. From chosen entropy
the model also predicts p and q (or d).

======================================  ==========================================================
Test                                    Checks
======================================  ==========================================================
``kg_rsa_e65537``, ``kg_rsa_e3``        RSA-512 generation, e = 65537 and 3
``kg_p256``, ``kg_x25519``              ECC generation
``kg_p384``, ``kg_p521``                ECC generation, larger curves
``kg_two_parts``                        two partitions generate at once
``kg_part_reset``                       a reset in the first prime search writes no completion
                                        and leaves no key
``kg_entropy``                          a health failure ends the generation with ``ENTROPY`` and
                                        leaves no key
``kg_key_slot``                         records reaching into another partition's slots or beyond
                                        the store
``kg_stream_e65537``, ``kg_stream_e3``  generations from chosen entropy that meets each rule of
                                        the draw
``kg_stream_p256``                      the same
``kg_stream_x25519``                    the same
``kg_long_rsa2048``                     the same on the default build
``kg_long_rsa4096``                     the same on the default build
``kg_long_p384``, ``kg_long_p521``      the same on the default build
``kg_rewrite_generation``               a signature queued on slots that a generation rewrites
``kg_rewrite_import``                   the same with an import
``kg_rewrite_zeroize``                  the same with a zeroization
``kg_light_load``                       a P-256 generation beside an RSA-512 generation whose
                                        signatures hold every core meets the light-load bound
``kg_light_load_long``                  the same on the default build beside RSA-2048, the busy
                                        partition reset once the P-256 key is made
``kg_light_load_one_key_long``          the same with one key, whose signatures hold at most two
                                        cores
``kg_light_load_rsa4096_long``          the same beside RSA-4096
``keygen_smoke``                        an RSA-512 and a P-256 generation with cycles, sub-jobs
                                        and charge printed
======================================  ==========================================================

Alarm and fault tests
~~~~~~~~~~~~~~~~~~~~~

- ``halt_on_alarm`` sets ``HALT_ON_ALARM`` and forces the fault of ``ecc_fault`` in partition 1's
  ``ECDH`` while partition 0's runs. The cause must show in ``ALARM_CAUSE``, in partition 1's bits
  of ``ALARM_PART`` and in bit 17 of ``STATUS``. Partition 1's later jobs must be fetched but never
  dispatched while partition 0's jobs run and match the model and the cores then stand idle for
  20,000 cycles. They must run once the halt is turned off with the cause kept (bit 17 clear, cause
  bits kept), wait again when the halt is set over the recorded cause, and run after the cause is
  cleared.
- ``verify_fault`` flips one bit of the first word that the first half of partition 0's signature
  writes to its hand-over entry, at the core's port, while partition 1 signs beside it. The model
  predicts ``VERIFY_FAIL`` with result code 0, no pause, and the charge of a second half that skips
  its output transfer (RSA operation costs, section Early ends). The second half must run on the
  other core and write nothing to its output slot, no write burst may touch the job's result
  buffer, and partition 1's job must hold a core while the faulted half runs. The alarm output,
  ``ALARM_CAUSE``, ``ALARM_PART`` and ``STATUS`` must equal the model (``VERIFY`` for partition 0
  alone), and each partition's ``IRQ_STATUS`` must hold the completion bit alone with ``irq_o``
  high until it is cleared. Partition 1's signature and a later signature of partition 0 with the
  same key, made while the cause is kept, are verified by libcrypto. The clear of ``VERIFY`` must
  end the alarm.
- ``verify_fault_halt`` makes the same fault in partition 1 with ``HALT_ON_ALARM`` set, beside a
  signature of partition 0, and expects the same record and alarm state with bit 17 of
  ``STATUS``. Partition 1's next signature and exponentiation must be fetched (``SQ_HEAD`` at the
  tail, two jobs in flight, the ring not paused) but never dispatched, while two signatures and an
  exponentiation of partition 0 run and verify and the cores then stand idle for 20,000 cycles.
  The clear of the cause must end the halt, and the waiting jobs must then complete as the model
  predicts.

The fault tests reach the cores through ``u_cores.g_core[c].u_core``. ``ecc_fault`` and
``halt_on_alarm`` force the ECC sequencer's compare flag, ``verify_fault`` and
``verify_fault_halt`` force the hand-over write data ``ho_wdata_o`` in a cycle of ``ho_wr_o``, and
all four count the output-slot writes ``out_wr_o`` of the faulted job.

Observation points
~~~~~~~~~~~~~~~~~~

Most checks use the ports alone. A few figures of the specification are defined on internal
events, and the testbench reads these signals of ``srg_top`` by name. They are part of the test
contract, so a change of name or meaning must be made in the testbench too.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Signal
     - Meaning
   * - ``job_valid``, ``job_ready``, ``job``
     - handshake of a job whose operands are all on chip, from the queue manager to the
       scheduler (``srg_pkg::job_t``), the reference point of the light-load bound
   * - ``dispatch_valid[c]``, ``dispatch``
     - dispatch of a job or CRT half to core c (``srg_pkg::dispatch_t``)
   * - ``core_done_valid[c]``, ``core_done[c]``
     - core c reports the end of its job, scrub included, with the cycles it used
       (``srg_pkg::core_done_t``)
   * - ``core_key_req[c]``, ``key_owner``
     - key-store requests of core c with the job's partition (``srg_pkg::key_req_t``), and the
       slot owner table
   * - ``charge_total[p]``
     - the scheduler's running charge of partition p, charges less refunds

Performance runs
~~~~~~~~~~~~~~~~

The runs use the default build and count simulated cycles at 96 MHz.

- ``perf-sign`` imports an RSA-2048 key on each of four partitions and queues 8 signatures on
  each. The rate is 32 signatures over the cycles from the first doorbell to the last completion
  record.
- ``perf-fair`` keeps partitions 0 to 3 backlogged with weights 1, 2, 4 and 8 and the default base
  quantum of 4,096, and counts the cycles each holds the cores over 3 million cycles after 300,000
  cycles of warm-up. A share passes within 5% of its weight's share of the four partitions'
  cycles. A fifth partition of weight 4 submits one RSA-512 modular exponentiation at a time,
  with 20,000 to 60,000 idle cycles between them, and each must be dispatched within 200 cycles
  of the end of the first core to free after the cycle the job was ready on chip.
- ``perf-flood`` runs 48 jobs of the same mix on one partition alone and again beside a
  partition of equal weight that keeps the engine backlogged. The victim's records and results
  must be identical in both runs, and its share beside the flood within 5% of one half.

Each partition cycles through this mix, with the costs of the default build. It has no
Miller-Rabin round, because a round of the smallest RSA size costs far more than the other jobs.

.. list-table::
   :header-rows: 1

   * - Job
     - Core-cycles
   * - RSA-512 CRT signature (private)
     - 20,363 and 26,303 for its halves
   * - RSA-512 modular exponentiation, e = 65537
     - 4,270
   * - RSA-512 modular exponentiation, random 128-bit exponent
     - at most 16,569
   * - RSA-1,024 modular exponentiation, e = 65537
     - 8,646
   * - RSA-1,024 modular exponentiation, random 64-bit exponent
     - at most 20,638
   * - RSA-2,048 modular exponentiation, e = 65537
     - 26,406

Formal proofs
-------------

Each proof is a SymbiYosys task on a harness around the unit. The neighbours are free inputs that
keep to their handshakes, and the settings from management are free constants. ``make formal``
runs every task of ``sched``, ``qmgr`` and ``keystore`` side by side and prints one line a task
with its mode, depth, result and wall time. It fails once all tasks have run if any task failed,
was left undecided or ran past ``FORMAL_TIMEOUT`` (1,200 s). ``make formal-<unit>`` runs one unit
and ``make formal-<unit>-<task>`` one task.

=====================  ===========================================  ===============================
Task                   Size                                         Method
=====================  ===========================================  ===============================
``sched`` prove        2 cores, 3 partitions, costs 2 to 15,        k-induction, depth 8
                       generation requests and sub-jobs
``sched`` cover        as ``prove``                                 cover, depth 28
``qmgr`` local         1 core, 2 partitions, 1 window, rings of 2   PDR
                       or 4, quota 1 or 2
``qmgr`` once          as ``local`` with 4 windows                  k-induction, depth 2
``qmgr`` order         as ``local``, one partition, quota 1         bounded, depth 26
``qmgr`` reach         as ``local``                                 bounded, depth 33, expects a
                                                                    trace
``qmgr`` cover         as ``local``                                 cover, depth 24
``qmgr`` window        as ``once``, one partition, quota 1          k-induction, depth 3
``keystore`` own       2 cores, 4 slots                             k-induction, depth 6
``keystore`` data      2 cores, 4 slots                             bounded, depth 24
``keystore`` cover     2 cores, 4 slots                             cover, depth 24
``keystore`` zero      2 cores, 4 slots, one-slot ranges, ports     bounded, depth 40
                       and claims idle, frame phase free
``keystore`` claim     2 cores, 4 slots, 2 partitions               k-induction, depth 4
=====================  ===========================================  ===============================

The properties of each task:

- ``sched`` prove: deficits stay between minus one largest cost and the quantum, round robin
  passes over a waiting partition at most twice and picks the first candidate after its last pick
  in ring order, dispatch on phase 0 only and one a cycle, a CRT second half never on the core of
  its first half, a generation request goes from the head of its own queue to its partition's free
  context and is popped in that cycle by the hand-over alone (``request_handed_once``), no request
  is dispatched to a core, a sub-job is dispatched for its own partition only while its context
  holds a handed request, and every dispatch charges its partition the job's cost
  (``charged_at_dispatch``).
- ``sched`` cover: a partition in debt, a request handed over, a sub-job of a handed request
  dispatched and run on a core, a second half dispatched, a partition passed over twice.
- ``qmgr`` local: per partition ``SQ_HEAD`` steps by one and no completion follows a reset, AXI
  addresses are held until ready, read bursts are at most 16 beats, and bursts stay inside one
  4 KiB page.
- ``qmgr`` once: per job table entry a completion finds its descriptor accepted and not yet
  completed (``once_per_descriptor``) and an acceptance finds the entry owed nothing
  (``accepted_into_free_entry``). Per partition, completions (ring records and overflow pushes)
  never outnumber accepted descriptors, accepted less completed never exceeds the jobs in flight,
  jobs in flight plus overflow records stay within the quota, ``SQ_HEAD`` steps by one, no
  completion follows a reset, and write bursts are at most 16 beats.
- ``qmgr`` order: the counting properties of ``once`` and those of ``local``, every burst whole
  in a window of the active partition with the matching permission, and a ring record issued only
  when every earlier write burst has its response. ``reach`` finds a record on the ring, and
  ``cover`` an accepted descriptor and a completion in the overflow FIFO.
- ``qmgr`` window: every burst whole in a window of the active partition with the matching
  permission (``ar_in_window``, ``aw_in_window``), and a record's burst issued only when every
  earlier write burst has its response (``record_after_data``).
- ``keystore`` own: every core and shared-port response comes exactly three cycles after its
  request, a request of a partition that owns the slot in neither its request cycle nor the next
  gets the error with zero data, and one that owns it in both gets no error.
- ``keystore`` data: a read by the owner returns the last write that landed, where a write lands
  only when its partition owns the slot (covers of a refused core read and a read of a written
  word).
- ``keystore`` zero: a zeroization that reports OK leaves its range zero, a stuck nonzero word
  makes it fail, and a slot its partition never owned keeps its contents.
- ``keystore`` claim: every record's user count, writer hold and zeroization mark equal a shadow
  kept from the claims and releases. A user is granted only on a valid record that no writer
  holds, a writer only on a record that no writer holds and no zeroization names, and the engine
  touches a record only while it has no user and no writer. A context's quiet input follows its
  record's count, no two live records overlap (``records_apart``), the engine never reaches a
  slot that counted users read (``engine_spares_users``), an owner change is taken only once no
  ``KEY_ZEROIZE`` has claimed its record (``owner_after_job_zero``), and a zeroization mark
  outlives a partition reset.

The stage tasks of the queue manager are listed under Completion bound of the queue manager. Every
task of ``make formal`` passes, and the ``read`` stage task does not close.

Harness rules
~~~~~~~~~~~~~

- Global reset is held in the first cycle only. Partition resets come at any time and stay until
  the partition reports idle. In the scheduler's harness a reset lasts two cycles at least and
  then until the key generator has no offer of the partition left, because it keeps an offer
  across a reset.
- The guard returns a result only for a job the scheduler took, once, and holds it until taken.
  The memory answers every read ID and write burst once, in any order across read IDs.
- Windows, ring bases and sizes, enables and quotas are held for the whole run.
- Staged jobs are RSA exponentiations or CRT signatures of cost 2 to 15 with at most two entropy
  words, or generation requests of no cost and no entropy words. A key generator context is free
  whenever it holds no request, holds one from the hand-over until its finish record is taken,
  and offers sub-jobs only while it holds one or its partition is in reset. A stub core ends its
  job within the cycles it was charged (half the cost for each CRT half).
- The scheduler's job RAM returns any allowed job of the partition whose queue is read, and it
  relies on the RAM address having partition above slot, eight slots a partition. The queue
  manager's descriptor and staging RAMs return any word.
- The key store's RAM stores one word at an address the solver picks, reads every other word as
  zero and may stick at a nonzero value. No port writes a slot while its zeroization runs.
- ``claim`` assumes that a claim is given back once and only by its holder, a context claims only
  a record its validated request holds, a partition's claims other than a ``KEY_ZEROIZE`` are
  cleared only after its reset, a zeroization is offered only for a claimed record, and a record
  is installed only by its writer after its users, at no more than its present length.
- ``once``, ``local``, ``order``, ``reach``, ``cover`` and ``window`` choose the key store's quiet
  input freely, one bit for even slots and one for odd, so imports and generations wait beside
  later jobs.

The scheduler's harness reads internal state through one block of probes (``PROBES`` in
``formal/sched/sched_formal.sv``), so a move of those registers changes only that block.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The inductions need invariants besides their properties. They are asserted and proved with the
task, and the unit testbenches check them too.

- Scheduler: waiting sub-jobs and head jobs are allowed jobs of their own partition, and a waiting
  sub-job other than a finish record belongs to a context holding a handed request unless its
  partition is in reset. A busy stub core runs a job the scheduler holds, within a budget of the
  job's charge or half its CRT record's cost. A running CRT leg has a valid record on one core,
  and a record has gathered at most half its cost from each leg. The frame phase and round-robin
  pointer are in range, and a pass count plus the ring distance from the last pick never exceeds
  the number of partitions.
- Queue manager, ``once``: an entry is owed a completion exactly from ``JOB_STAGE`` to
  ``JOB_WRITE``, and a partition's open count equals its owed entries less a record leaving for
  the overflow FIFO in that cycle. The validator, the hand-off and the scheduler hold entries in
  ``JOB_CHECK`` and ``JOB_RUN``. Writer entries hold entries in ``JOB_WRITE``, never two the same
  job, and every queued or issued burst is counted in its entry. A record goes only after every
  data burst of its entry is answered, and bursts are at most 16 beats. A partition held in reset
  is exempt, and one whose reset may end has nothing left in the validator, hand-off or writer.
- Queue manager, ``window``: only the active partition holds entries, and every queued write
  command lies in its write windows. At quota one the writer holds one entry, a record has no
  unanswered write burst before it, and the beats fetched equal those sent plus those in the skid
  buffer, the last beat marked exactly when every beat has been sent.

Planted faults
~~~~~~~~~~~~~~

Each of these faults, planted in a copy of the unit, makes its check fail:

- a round-robin pick that ignores the credit check (``deficit_bounded``) and a second half allowed
  onto its first half's core (``second_half_elsewhere``), in ``make formal-sched``,
- a completion raised for a record that went to the overflow FIFO (``open_is_owed``), in ``make
  formal-qmgr``,
- a write landing in a slot not owned (``read_returns_last_write``), an engine that ignores the use
  count (``engine_after_users``) and a write claim without the overlap test (``records_apart``), in
  the key store's tasks,
- the key store without its overlap test (``records_apart`` in ``test_overlap``), an owner change
  that does not search every live record (``a_engine_spares_users`` in
  ``test_owner_in_zeroized_record``), and a rank off by one in ``burst_after_prev`` (``make
  test-qmgr-build-min``), in simulation.

Limits of the proofs
~~~~~~~~~~~~~~~~~~~~

- The AXI ports do not name a burst's partition, so the window property is proved with one
  partition active. In simulation the checker takes the partition from the read tracker or the
  writer's command (``ar_in_own_window``, ``aw_in_own_window``).
- A data burst aimed at the ring's tail entry looks like a record. ``window`` takes the record from
  the writer's command, while ``order`` and the testbench recognize it by its address.
- ``order`` at depth 26 reaches a ring record's write burst (step 24) but no job that runs on a
  core, and the first record on the ring comes at step 32 (``reach``).
- PDR does not close ``aw_burst_length``, so ``local`` leaves it to ``once``.
- ``local``, ``order``, ``reach`` and ``cover`` use one window a partition to stay within the
  time-out, and the other tasks four.
- The scheduler's proofs cover two cores and three partitions with small costs and a model of the
  key generator. A request that asked for entropy words could be rejected in the cycle it is handed
  over, so the harness keeps requests to none, and no assertion in the scheduler states this.
- The ``zero`` task leaves the frame phase free, so a zeroization (a write and a read-back pass of
  eight words, about 90 cycles on the real frame) ends within depth 40. The word model with
  traffic on every port is proved to depth 24 only, and the import's wait before staging is
  outside ``claim``.

Completion bound of the queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A whole-unit proof of the completion time does not close within the time-out, so we prove the
bound stage by stage. Each task of ``formal/qmgr/qmgr_stage.sby`` takes one unit of
``rtl/host/srg_qmgr_*.sv`` alone, with two partitions, four windows, a quota of one or two, the
2,048-bit build's sizes and no partition reset. Its inputs keep to the rules that its
neighbours' tasks prove, or to the environment below, where ``PATIENCE`` is 2. Every bound is proved
by k-induction (smtbmc with yices or bitwuzla) except the read side's, which ``read`` asserts and
``stage`` assumes. ``make formal-qmgr-completion`` runs these tasks and two covers outside ``make
formal`` and fails while ``read`` does not close.

=================  ================================================================================
Neighbour          Rule
=================  ================================================================================
Read memory        an address waits at most ``PATIENCE`` cycles, bursts are answered in address
                   order, and each beat comes within ``PATIENCE`` cycles of the previous beat or
                   of the address (a beat may carry an error)
Write memory       an address or data beat waits at most ``PATIENCE`` cycles, and a response comes
                   within ``PATIENCE`` cycles of its address and last beat, never before
Overflow FIFO      a record waits at most ``PATIENCE`` cycles
Scheduler          an offered job waits at most ``PATIENCE`` cycles
Cores and guard    a result names a job the scheduler took, comes at most ``R`` cycles after, and
                   holds until taken (``R`` is the job's run time, which the unit does not bound)
Key store          zeroization offers that waited ``PATIENCE`` cycles are followed by a take, a
                   job's own offer is taken after ``PATIENCE`` refusals, a taken zeroization ends
                   within ``PATIENCE`` cycles, and a quiet input is set within ``PATIENCE`` cycles
                   once no job uses the record
=================  ================================================================================

============  ==========  ========================  ==========================================
Task          Cycles      Rests on                  Bound
============  ==========  ========================  ==========================================
``fetch``     none        T3                        a descriptor request is held and legal
                                                    until granted (``descriptor_request_held``,
                                                    ``descriptor_request_legal``, ``take_legal``)
``read``      < 8         ``fetch``, read memory    descriptor read granted
                                                    (``descriptor_granted_in_bound``)
``read``      < 445       ``stage``, read memory    operand burst granted
                                                    (``operand_granted_in_bound``)
``read``      <= 437      ``fetch``, ``stage``,     bursts reported done after the last grant
                          read memory               (``operands_done_in_bound``,
                                                    ``descriptor_done_in_bound``)
``validate``  < 109       none                      verdict after the validator takes a
                                                    descriptor (``verdict_in_bound``), and the
                                                    record fits staging and the writer
                                                    (``record_fits_staging``,
                                                    ``record_fits_writer``)
``stage``     < 15,145    ``validate``, ``read``,   a partition whose first pending job fits is
                          T2                        allocated (``allocated_in_bound``)
``stage``     < 7,571     ``read``                  operand reads of an allocated job issued
                                                    (``issued_in_bound``)
``stage``     < 8,009     ``read``                  an allocated job finished
                                                    (``finished_in_bound``), and a partition
                                                    with no staged job has all its staging free
                                                    (``room_when_empty``)
``offer``     < 20        scheduler, T1             a job in ``JOB_READY`` taken
                                                    (``taken_in_bound``)
``offer``     < 5         scheduler                 a taken job handed to the scheduler
                                                    (``handed_in_bound``)
``zero``      < 21, < 68  key store, T1             a waiting zeroization offered again
                                                    (``offered_in_bound``), a pushed one ended
                                                    (``zeroized_in_bound``)
``writer``    < 4         ``validate``, cores and   a waiting result or ended job taken
                          guard, T4                 (``result_taken_in_bound``,
                                                    ``end_taken_in_bound``)
``writer``    < 54, < 4,  write memory, overflow    a burst from its start to its last beat
              < 3         FIFO                      (``burst_in_bound``), a queued burst started
                                                    (``burst_started_in_bound``), an entry whose
                                                    record is done retired (``retired_in_bound``)
============  ==========  ========================  ==========================================

The table rules are kept by the job table and arbiters in ``srg_qmgr.sv``. No task takes them as
its design under proof, so they are read from the RTL and not proved, and the ``writer`` harness
carries a copy of the end arbiter.

- T1: an entry moves at most one state a cycle, so an entry that leaves ``JOB_READY`` is back no
  sooner than 9 cycles later, and one whose zeroization ends is pushed again no sooner than 6.
- T2: a job is pending for staging from its verdict, or from the end of its writer wait, until
  staging takes it, and its staging is freed only after it finished.
- T3: a partition's occupied count is its entries that are not free, and its ``SQ_HEAD`` holds
  while it fetches.
- T4: at quota two in two partitions at most four jobs are in flight, so the writer's four entries
  always have one free.

A job's completion time is the sum of its entry's time in each state from its verdict:

=============  ===============  ==================================================================
State          Cycles           Sum of proved bounds
=============  ===============  ==================================================================
``JOB_READ``   8,010            ``finished_in_bound`` and the table's move
``JOB_READY``  20               ``taken_in_bound``
``JOB_RUN``    9 + ``R``        ``handed_in_bound``, cores and guard, ``result_taken_in_bound``
``JOB_ZERO``   68               ``zeroized_in_bound``
``JOB_END``    16               ``end_taken_in_bound`` for each of at most four ended jobs
``JOB_WRITE``  1,200            four entries of at most five bursts each, each burst within
                                ``burst_started_in_bound`` and ``burst_in_bound`` (58), plus 10
                                cycles an entry for its information read, response and retirement
``JOB_STAGE``  39,532 + ``R``   the other job of the partition is allocated (15,145), finishes
                                (8,010), is taken (20), runs (9 + ``R``) and, when this job
                                writes the record it uses, writes (1,200) and leaves the record
                                quiet (3), after which this job is allocated (15,145)
=============  ===============  ==================================================================

The longest path is ``JOB_STAGE``, ``JOB_READ``, ``JOB_READY``, ``JOB_RUN`` and ``JOB_WRITE``, so
every accepted descriptor completes within 48,771 + 2 ``R`` cycles of its verdict once the read
side's bounds hold. A job that ends on chip takes ``JOB_ZERO`` or ``JOB_END`` instead, which is
shorter. The read memory rule dominates, because a burst may wait behind eight operand bursts and
two descriptor reads, one beat every three cycles.

We note these limits of the bound:

- It is not proved until ``read`` closes. The ``JOB_WRITE``, ``JOB_END`` and ``JOB_STAGE`` bounds
  and the total are sums of proved bounds, not properties of one proof.
- ``read`` ranks the outstanding bursts in grant order and links each burst to the ID granted just
  before it (``burst_after_prev``, ``last_granted``). Its base case passes, and the induction step
  at depth 1 stays open at the time-out with no counterexample. An open candidate is
  ``total_counted`` (the beat total equals the sum of the outstanding bursts' beats), which could
  be replaced by invariants along the links.
- The bounds hold at two partitions, a quota of at most two, the 2,048-bit build, no partition
  reset and a read memory that answers in address order. With more jobs than its four entries
  the writer can be full, and a result then waits for a retirement.

Coverage
--------

``make coverage`` builds every unit testbench and the two-core top-level testbench under
Verilator with line, branch and user coverage, runs each from random register values
(``+verilator+rand+reset+2``) and merges the data with ``verilator_coverage``. The check counts
the points of ``rtl/`` merged over instances and runs and reports them per unit and in total. It
fails when lines or branches are below 90%, when a testbench does not build or fails a run, or when
a cover point is not hit. Every unit below 90% is printed with its uncovered lines, and
``build/coverage/gaps.txt`` lists those of every unit.

Verilator counts a line point per block of statements and a branch point per arm of each ``if``,
``case`` and conditional operator. Testbench files are compiled without counters
(``dv/coverage/coverage.vlt``), while their cover properties and covergroups still count. Code that
no build elaborates has no points. The common cells are measured with their RAMs in flops and on
the macro models, so both branches of the RAM wrappers count.

Verilator 5.052 never counts an ``if`` or ``case`` arm that ends in ``return``, although the tests
take it. Such functions are written with a result variable and one ``return`` at the end.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.tsv`` by line range or function name, each with
its reason.

=============================================================  ==================================
Excluded                                                       Reason
=============================================================  ==================================
SG13G2 SRAM macro models, ``srg_sram_1p_model``,               behavioral models that synthesis
``srg_sram_2p_model``                                          replaces by the macros
``macro_depth``, ``macro_width``, ``macro_area``,              macro choice of the RAM wrappers,
``tiling_area``, ``cheapest_macro``                            evaluated only at elaboration
``first_digits_table``, ``passes_table``, ``ram_depth``        multiplier and core RAM tables,
                                                               evaluated only at elaboration
``rsa_costs``, ``ecc_costs``, ``barrett_constants``,           key generator tables, evaluated
``small_primes``                                               only at elaboration
``modexp_cost``, ``digit_count``, ``band_start``,              cost unit tables, evaluated only
``fixed_table``, ``ecc_table``                                 at elaboration
``sized``, ``expected_cost``                                   cost unit assertion helpers,
                                                               compiled only for simulation
=============================================================  ==================================

Cover points
~~~~~~~~~~~~

The cover points are cover properties and covergroups in checkers bound into the units
(``dv/sched/sched_cover.sv``, ``dv/qmgr/qmgr_cover.sv``, ``dv/keystore/keystore_cover.sv``,
``dv/keystore/entropy_cover.sv``, ``dv/core_ecc/eccseq_cover.sv``), in the property checkers and
in the key store's testbench. ``dv/coverage/cover_points.txt`` is the list that ``make coverage``
checks. A covergroup or coverpoint named there stands for each of its bins, so its 30 entries give
52 points, and every one must be hit.

==============================  =============  =====================================================
Cover point                     Unit           Samples
==============================  =============  =====================================================
``partition_in_debt``           scheduler      a partition's deficit below zero
``passed_over_twice``           scheduler      a waiting partition passed over twice by the round
                                               robin
``record_in_budget_ended``      scheduler      a CRT record checked against its legs' budget to its
                                               end
``refused_core_read``           key store      a core read of a slot its partition does not own
``zeroized_word_read``          key store      a word read back as zero after a zeroization
``zeroization_refused``         key store      a zeroization stops at a slot its partition does not
                                               own
``zeroization_mismatch``        key store      a zeroization read-back finds a nonzero word
``claimed_job_zeroized``        key store      the engine takes a job zeroization of a claimed
                                               record
``stuck_word_zeroized``         key store      a zeroization ends over a stuck word
``cg_key_record.state``         key store      a claim finds its record in each state
                                               (``not_owned``, ``invalid``, ``free``, ``in_use``,
                                               ``writing``, ``zeroizing``)
``cg_key_record.claim``         key store      each kind of claim (``user``, ``writer``,
                                               ``zeroize``)
``record_on_ring``              queue manager  a completion record reaches the ring
``record_to_overflow``          queue manager  a completion record goes to the overflow FIFO
``ring_resumed``                queue manager  a paused ring resumes
``resumed_with_overflow``       queue manager  a ring resumes while the overflow FIFO holds its
                                               records
``overflow_drained``            queue manager  records reach the ring again once the overflow FIFO
                                               is empty
``reset_with_jobs``             queue manager  a partition reset with jobs in flight
``cg_reset_stage.stage``        queue manager  a partition reset finds a job in each stage
                                               (``fetch``, ``desc``, ``check``, ``stage_wait``,
                                               ``read``, ``ready``, ``run``, ``zero``, ``ended``,
                                               ``write``)
``quota_reached``               queue manager  a ring with work waits at its quota
``full_read_burst``             queue manager  a 16-beat read burst
``full_write_burst``            queue manager  a 16-beat write burst
``record_under_window_rule``    queue manager  a completion record under the window proof's rule
``data_under_window_rule``      queue manager  a result burst under the window proof's rule
``cg_ecc_end.status``           ECC sequencer  every end of a job, early ends included (``ok``,
                                               ``point_invalid``, ``key_invalid``, ``sig_invalid``,
                                               ``fault``, ``retry``, ``key_slot``)
``word_to_core``                entropy        a word streamed to a core
``word_to_keygen``              entropy        a word taken by key generation
``source_held_full``            entropy        the source waits while every core FIFO is full
``health_failure``              entropy        a health failure sets the latch
``words_after_failure``         entropy        reserved words still stream after a health failure
``health_cleared``              entropy        the latch is cleared
==============================  =============  =====================================================

The partition resets against the job stages come from the ``reset_stage_*`` tests and the other
reset tests (``fetch``, ``run``, ``write``), so every reset test stays in the top level's coverage
set. Verilator ignores ``binsof`` and its ``get_coverage()`` returns 0, so the covergroups use
neither and their counts are read from the coverage data.

Runs shared with the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every stimulus of ``make test`` runs once, under Verilator with coverage on or on the simulator.
Each Verilator build is shared by every run of its testbench and configuration, and each build and
run is a make target (``verilator-<bench>``, ``verilator-<bench>-<run>``). The unit and top-level
tests take their verdict from these runs, with assertions on. A run keeps its verdict, passed or
failed, so ``make coverage`` after ``make test`` only merges the data.

==================  ==============================  ===============================  ========================================
Unit                Verilator, with coverage        Simulator in ``make test``       Simulator target for mutants
==================  ==============================  ===============================  ========================================
common              RAMs in flops and on macros     the same two runs                ``test-common-sim``
mmul                2 and 8 PEs                     3 and 5 PEs                      ``test-mmul-pe<N>``, ``test-mmul-sim``
bnalu, guard        the unit test                   none
divstep             default build                   2,048-bit build                  ``test-divstep-default``, ``test-divstep-sim``
regs                default build                   small build                      ``test-regs-default``, ``test-regs-sim``
sched               default build                   one-core build                   ``test-sched-default``, ``test-sched-sim``
qmgr                default build                   layout and minimum builds        ``test-qmgr-build-<build>``, ``test-qmgr-sim``
keystore, entropy   default builds                  small builds, macros, the two    ``test-keystore-default``,
                                                    owner-change cases               ``test-entropy-default``, ``test-keystore-sim``
keygen              ``pass``, ``reset_in_steps``    none                             ``test-keygen-sim-keys``, ``test-keygen-sim``
keygen_fetch        the unit test                   none                             ``test-keygen-fetch-sim``
core                4 keys and the directed cases   the CI cases                     ``test-top-small-modexp``, ``test-core-short``
core_ecc            2 private jobs a curve          the CI cases                     ``test-core-ecc-short``
top                 ``COV_TOP_TESTS``, two-core     the rest of ``TOP_CI_SMALL``     none
                                                    and the other builds
==================  ==============================  ===============================  ========================================

The core testbenches keep the simulator for their CI cases, which it runs in less processor time
than a coverage build, so a part of their stimulus runs twice. The top level's coverage build
defines ``TB_NO_LONG_TESTS``, which leaves the performance, ECC and key-generation tests out,
because their code takes longer to compile than every other build and one P-256 signature runs for
minutes under coverage. Their units are measured by their own testbenches. ``COV_TOP_TESTS`` holds
the RSA and host tests that reach points no unit testbench reaches, and every reset test.
``smoke``, ``entropy``, ``random``, ``cq_full``, ``composite_import``, ``reset_idle`` and
``part_reset_idle`` added nothing, and ``crt`` and ``public`` cost far more than they added, so
these run on the simulator.

Each top-level test runs in a ``fork`` of its own, because Verilator inlines every task at each
call and one function holding all tests does not compile. The top-level build is split into eight
compile units (``COV_JOBS_top``) and the unit builds into two (``COV_JOBS``). Benches whose runs
are short beside their build are compiled at ``-O0`` (``COV_OPT``), the rest at ``-O1``
(``COV_LONG_RUNS``). The queue manager's bench is built with ``-fno-gate``, which saves most of its
conversion without slowing its run.

Four-state checks
~~~~~~~~~~~~~~~~~

Verilator is a two-state simulator, so a concurrent assertion on ``$isunknown`` never fails there.
Such checks are in the RAM wrappers, the macro models, the multiplier, both sequencers and the
queue manager's window check. The simulator checks them in the common cells' testbench, in the
multiplier's runs at 3 and 5 PEs, in the core testbenches and in every top-level test it runs, all
of which hold these units. No concurrent assertion uses the sequence operators ``or``, ``within``
or ``[->N]``, which Verilator accepts but does not check. A property that needs one must run on the
simulator and be listed here.

Mutants
-------

A mutant is a one-line fault in the RTL of a unit, kept as a row of ``mutants/table.tsv`` with the
file, line, old and new text, and the unit test that should find it. ``mutants/draw.py`` draws new
rows from the files listed for each unit in ``mutants/units.tsv``. Rows are only added, and a row
leaves the table only when it no longer builds or its line is gone. The rows of the units in
``mutants/joined.txt`` run in ``make mutants``.

Each row is planted in a copy of the tree under ``build/mutants``, never in the product, and its
test runs there. Every test first runs without a mutant and must pass. The time-out of its mutants
is six times its wall time and at least 900 s, because a mutant that keeps a testbench running to
its watchdog runs far longer than a pass.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Outcome
     - Rule
   * - killed
     - the test fails with a message raised while the simulation ran (an assertion, the checker's
       count of failures or the testbench's cycle watchdog)
   * - proved equivalent
     - the test passes, the row is listed in ``mutants/proofs.tsv``, and its proof target ran and
       passed
   * - waived
     - the test passes and the row is listed in ``mutants/waivers.tsv`` with its reason
   * - survivor
     - the test passes and the row is neither proved nor waived, even when it is listed in
       ``mutants/known_survivors.tsv``
   * - no verdict
     - the test did not build or ran past its time-out, which is never taken for a kill

The run prints each row's outcome, then a line a row and the count of each outcome. It fails when a
row survives or has no verdict, when a row is still listed as a waiver, a proof or a known
survivor after a kill, and when more than two rows are waived. ``MUTANT_JOBS`` sets the number of
rows that run at once (half the processors by default), and ``python3 mutants/run.py --ids`` runs
single rows. A Verilator run that fails prints its error lines, which start with the simulation time
for an assertion, and the script takes those for a kill and a build error for none.

Each row names the shortest simulator target that kills it, one build of one testbench where one
is enough (``test-mmul-pe8``, ``test-qmgr-build-default``, ``test-keystore-default``,
``test-core-ecc-short`` and the like), and never a target that builds under Verilator, which would
pay a whole build for every mutant. The core rows M007, M015, M017 and M027 name
``test-top-small-modexp``, and M014 names ``test-qmgr-build-min``. A mutant's copy takes the build
folder of its test's baseline with the file times kept, so case files, fixtures and models are not
made again.

A proof writes the row's file with the fault applied and its module renamed, and proves it equal to
the original on a miter that compares every output in every cycle from reset. ``make
mutant-proof-M036`` proves M036, the clear value of the divstep pass's sign register of y, by
induction. The miter takes the pass's own input rules as assumptions (a pass starts only when idle
and with at least one word, which ``div_size_ok`` ensures), and the mutated copy's multipliers hand
on the original's products, whose operands it proves equal. The proof fails with the word rule left
out and with a fault in the sign register's feed. M020, which clears a scheduler CRT record's drop
flag in the partition-reset branch, is waived on an argument from the reset protocol that no tool
has checked.

Known failures
--------------

A test that finds a fault of the design stays in the suite and is listed in ``KNOWN_FAILING``
(``TOP_KNOWN_FAILING`` and ``KEYGEN_KNOWN_FAILING``) and in the README's known issues. A known
failure runs beside the other tests and counts only when it ran to a failure of its own (a message
raised in the run or a count of failed checks), so a build error or a missing tool fails the
suite. A known failure that passes fails the suite until it is taken off the list. The list is
empty. The only check known to fail is the ``read`` task of ``make formal-qmgr-completion``, which
is outside CI.

CI
--

CI runs ``.ci/run``, which installs the packages the flow needs beside the tools of the machine and
calls ``make -j ci`` on every processor. ``make ci`` runs the targets of ``CI_TARGETS`` (test,
formal, mutants, lint, elab and coverage) side by side, each in a make of its own whose output goes
to ``build/ci/<target>.log``, and prints one line a target with its result, wall time and
processor time. Coverage starts once the test suite has ended, because it only merges and checks
the data of the suite's Verilator runs. Every target runs to its end, and ``make ci`` fails after
that if any target failed. ``.ci/run`` then prints the whole run's wall time and the user and
system time of every process it started, package installation included.

The aim is the whole of CI within 75 minutes on two processors and near 30 minutes on eight.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - In CI
     - Outside CI
   * - unit tests
     - ``make test`` (the unit targets above)
     - ``test-core-full``, ``test-core-ecc-full``, ``test-mmul-full``, ``test-divstep-long``,
       ``check-programs``, ``check-early-ends``, ``coverage-divstep``
   * - top level, two-core build
     - ``make test``: ``TOP_CI_SMALL``, ``test-top-tlm``, ``test-top-tlm-ecc``,
       ``test-top-tlm-keygen``
     - ``test-top-ecc-full`` (``ecc_*_p384``, ``ecc_*_p521``, ``ecc_x25519_many``),
       ``test-top-keygen-full`` (``kg_p384``, ``kg_p521``, ``keygen_smoke``)
   * - top level, default build
     - ``make test``: ``smoke``, ``modexp``, ``crt``, ``crt_all``
     - ``test-top-full`` (``public``, ``crt``, ``malformed``, ``cq_fail``, ``part_reset``,
       ``part_reset_crt``, ``random``, ``charges``, ``reset_crt_in_flight``),
       ``test-top-keygen-long`` (``kg_long_*``, ``kg_light_load*_long``)
   * - top level, other builds
     - ``make test``: ``test-top-min-smoke``, ``test-top-min-crt_all``,
       ``test-top-layout-crt_all``, ``test-top-one-reset_idle``, ``test-top-one-ecc_nonce_p256``,
       ``test-top-half_bits-modexp_window_caps``
     - ``test-top-full`` (``test-top-half_bits-modexp_window``), ``test-top-ecc-full``
       (``test-top-one-ecc_nonce_p384``, ``test-top-one-ecc_nonce_p521``), ``test-top-sweep``
       (``TOP_TESTS_SWEEP`` on the min, layout, two_pe, half_bits and default builds)
   * - performance
     - ``perf-flood``
     - ``perf-sign``, ``perf-fair``
   * - proofs
     - ``make formal``
     - ``make formal-qmgr-completion``, ``make mutant-proof-M036`` (run by ``make mutants`` when
       its row survives)
   * - coverage, mutants, lint, elaboration
     - ``make coverage``, ``make mutants``, ``make lint``, ``make elab``
     -

``perf-sign`` and ``perf-fair`` are single simulations of over 13 minutes each, which would set the
length of the test stage on eight processors, so they stay outside CI.

Times
~~~~~

The figures are those of the release commit's ``.ci/run`` on a clean clone with an empty ``HOME``
on idle processors.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall s, eight processors
     - Wall s, two processors
   * - ``make test``
     - —
     - —
   * - ``make formal``
     - —
     - —
   * - ``make mutants``
     - —
     - —
   * - ``make lint``
     - —
     - —
   * - ``make elab``
     - —
     - —
   * - ``make coverage``
     - —
     - —
   * - whole run
     - —
     - —

Every simulation keeps its wall and processor seconds in a ``.time`` file beside its log, and so do
the coverage builds and runs and the mutant rows. ``python3 dv/coverage/steps.py build`` prints the
slowest steps of a build folder with the totals of each kind, and ``make ci`` writes the table to
``build/ci/steps.txt``.

Start order
~~~~~~~~~~~

On few processors the order of the steps sets the end of the run. ``CI_TARGETS`` starts the suite
and the proofs first, because the suite is the largest target and the proofs hold the longest
single steps. Inside the suite the steps of ``TEST_FIRST`` start first (the top level's Verilator
build, its longest ECC tests, ``perf-flood``, the two core testbenches, the queue manager's
Verilator build, ``test-top-one-ecc_nonce_p256`` and ``test-top-default-crt``), so that the suite ends on short steps.
Make starts the steps of a target in one walk of its tree and comes back to a step whose inputs
were still being made only after the walk, so the inputs of those steps (``TEST_INPUTS``) are made
before a ``.WAIT``. The Makefile uses a bare ``.NOTINTERMEDIATE`` rather than ``.SECONDARY``,
because under ``.SECONDARY`` make puts off a missing file until a target needs it and does not keep
to ``.WAIT``.

Every simulation is pinned to a processor that no other simulation holds, and runs unpinned only
when every processor is held, because the simulator's second thread otherwise competes with its
own simulation.
