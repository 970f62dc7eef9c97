Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported the faults they could show. A second reading of the plan against the
requirements added cases R2-1 to R2-6. The changes for key generation, ECC and import were reviewed
the same way and gave cases K1 to K5, and faults found later by tests and probes are listed as
cases L1 to L31. The key-record changes (records that never overlap and zeroizations that wait
beside each other) were reviewed the same way and gave cases R3-1 to R3-4. Each row gives the
failing case, its severity, the fix now in the design, and the make target and test or run that
covers it. Every target named is part of ``make test`` or ``make formal`` in CI unless the row says
it runs outside CI, in which case the long target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Newton's iteration x = x(2 - p0 x) converges to +p0^-1, so for p0 = 3 it gives 0xAAAAAAAB
       instead of 0x55555555 and every product with a nonzero quotient is wrong.
     - serious
     - The quotient unit iterates y = y(2 + p0 y) from y = -p0, which converges to -p0^-1 mod
       2^32 directly.
     - ``test-mmul`` (random odd moduli, p = 3, and the assertion ``a_newton_inverse``)
   * - 2
     - CRT first halves parked in output slots deadlock a one-core build with two partitions, and
       a four-core build with eight.
     - serious
     - First halves park in a dedicated hand-over buffer of ``num_cores`` entries, a first half is
       dispatched only when an entry is free, and second halves are served right after newly
       backlogged partitions.
     - ``test-sched`` (``test_one_core``: one-core build, two partitions of CRT and plain jobs to
       completion);
       ``test-top`` (``crt_all``: eight partitions of CRT signatures on the default build and two on
       the one-core build, run to completion)
   * - 3
     - With unequal primes the short half reaches Garner before s_p exists.
     - serious
     - Both halves use n/2-bit operands and an n/2 + 64-bit exponent, and import refuses primes
       that are not both exactly n/2 bits.
     - ``test-core`` (import of unbalanced primes refused)
   * - 4
     - Four cores owning one key-port cycle in four leave no cycle for write-back, import or
       zeroization, so blinding locks are never released.
     - serious
     - A five-cycle frame with one phase per core and one shared phase; pair write-back uses the
       core's own phase.
     - ``test-keystore`` (frame phases, shared-phase zeroization); ``test-core`` (own phase only);
       ``test-sched`` (``test_lock``: a second signature on the key once the first has released
       the lock); ``test-top`` (``kr_zeroize_beside``: signatures beside waiting zeroizations and
       imports). No top-level test signs on one key several times in a row while another partition
       imports and zeroizes.
   * - 5
     - A job dispatched one cycle later waits up to three more cycles for its first key word, so
       identical jobs differ in core-busy time.
     - serious
     - Dispatch only on frame phase 0.
     - ``test-core`` (equal cycles over 50 keys, jobs dispatched on phase 0); ``formal-sched``
       (``dispatch_on_phase``, by k-induction)
   * - 6
     - Garner fails when s_q >= p (p = 11, q = 13, s_p = 0, s_q = 12 gives -1), and the alarm is
       raised.
     - serious
     - s_q is reduced mod p with one product before Garner.
     - ``test-core`` (q > p with s_q >= p, message divisible by p)
   * - 7
     - A weight-1 partition that went idle in debt waits about 800k cycles for its next job.
     - serious
     - Every quantum step credits idle partitions too, and sets a deficit that is not negative to
       one quantum.
     - ``test-sched`` (``test_light_load``: the light-load bound after a large job)
   * - 8
     - Verify-after-sign time follows e, so private operations of one size differ by up to 8,205
       cycles between keys.
     - serious
     - e is odd with 3 <= e < 2^32 and verify uses one fixed schedule over 32 exponent bits.
     - ``test-core`` (equal cycles over the signing keys of each size, whose e is 3, 2^32 - 5 and
       65537 in turn); ``test-core-keys-full``, outside CI (the same at 2,048 and 4,096 bits)
   * - 9
     - m = N + 1 signs to 1, verify fails, and any tenant can raise the alarm.
     - serious
     - The message is compared with N first and the job completes with ``OUT_OF_RANGE``, no alarm,
       unused charge refunded.
     - ``test-core`` (m = N and m = N + 1)
   * - 10
     - One failed completion write drops the completions of the partition's other jobs.
     - serious
     - Undeliverable records go to a per-partition completion overflow FIFO.
     - ``test-qmgr`` (failed completion write with jobs in flight); ``test-top`` (``cq_fail``)
   * - 11
     - A reset frees an output slot that an issued burst still reads, and the rest of the burst
       writes another partition's result into the reset partition's buffer.
     - serious
     - A slot stays allocated until its bursts have their write responses, and beats after a reset
       go out with ``WSTRB`` zero.
     - ``test-qmgr`` (partition reset with ``WREADY`` low in mid-burst); ``test-guard``
       (``test_release_order``: slot held until its release); ``test-top`` (``part_reset``,
       ``part_reset_crt``)
   * - 12
     - An entropy failure after dispatch leaves a job without its nonce.
     - serious
     - A job's entropy words move into the core at dispatch, and only unassigned words are flushed.
     - ``test-sched`` (``test_entropy_between``: a second half is not dispatched after a failure
       between the halves); ``test-keystore`` (``test_fail_in_stream`` of the entropy bench: a
       failure while words stream flushes only unassigned words). No top-level test raises the
       failure after a dispatch, because ``ecc_entropy`` raises it before the jobs are queued.
   * - 13
     - The public window table overflows the operand banks at the 2,048-bit build.
     - serious
     - The window cap follows the table region of the build.
     - ``test-top`` (``modexp_window_caps`` on the ``half_bits`` build: 1,088 bits with 1,088 and
       1,044 exponent bits, width 6 cut to 4, and 1,024 bits at width 5); outside CI,
       ``test-top-full`` (``modexp_window``, with 2,048-bit moduli and exponents as well)
   * - 14
     - A reset during key generation leaves the key generator waiting forever.
     - serious
     - A partition reset ends only that partition's context. Its sub-jobs are dropped or aborted,
       its destination slots are zeroized and read back, and the other contexts carry on.
     - ``test-keygen`` (``test_part_reset``: reset in mid-generation, the other partition's
       generation completes); ``test-sched`` (``test_subjobs``); ``test-top``
       (``kg_part_reset``)
   * - 15
     - A reset between dispatch and pair write-back leaves the blinding lock held.
     - serious
     - An abort releases the lock.
     - ``test-sched`` (``test_reset_crt``: partition reset while both halves run, then the same
       key again)
   * - 16
     - ECDSA verify with u1 G + u2 Q at infinity raises the alarm.
     - serious
     - A result at infinity is an invalid signature; output points are checked only for secret-key
       operations.
     - ``test-core-ecc`` (case ``P256 verify infinity``: Q = G and e = n - r, ``SIG_INVALID``);
       ``test-top`` (``ecc_verify_p256``: the same sum at infinity completes with ``SIG_INVALID``
       and no alarm)
   * - 17
     - t arrives too late to issue t p_2 on the three-stage path.
     - minor
     - A third single-cycle multiplier in the quotient unit, which forms the products of the
       quotient digit with p0, p1 and p2 side by side.
     - ``test-mmul`` (cycle counts)
   * - 18
     - Idle PEs of a short last pass still apply a reduction step.
     - minor
     - The result is taken from the last PE holding a digit.
     - ``test-mmul`` (m = 12, 17, 18)
   * - 19
     - Pass feedback needs 3.5 to 7 Kbit of flops per core at m = 128.
     - minor
     - The feedback queue lives in a result-bank register.
     - ``test-mmul`` (port checks)
   * - 20
     - A 512-bit Miller-Rabin round exceeds the fairness error budget.
     - minor
     - Open. No fix is in the design. The fairness mix holds no Miller-Rabin round, and a mix
       with 512-bit rounds misses the 5% rule, which is listed as a known failure. The 256-bit
       rounds that an RSA-512 generation issues as sub-jobs are in no fairness run.
     - ``test-sched`` (``test_fairness``: shares for weights 1:2:4:8 with stub job costs and no
       Miller-Rabin round); ``make test`` runs ``test-top-small-fair_rounds`` (``fair_rounds``)
       as a known failure: the mix of ``perf-fair`` on the two-core build with a private 512-bit
       round in place of each 2,048-bit job, shares within 5% over 3 million cycles. At commit
       ed38c79 it gives partition 0 a share 5.97% below its weight's. Outside CI, ``perf-fair``
       runs the mix of the default build, which holds no Miller-Rabin round.
   * - 21
     - The listed RSA-4096 record took 69 slots, so only seven keys fit.
     - minor
     - R^2 mod N is computed in the verify step, which brings the record to 61 slots.
     - ``test-core`` (record layout at 512 and 1,024 bits). The 61-slot RSA-4096 record is used
       only outside CI, by ``test-core-keys-full`` (4,096-bit imports and signatures) and
       ``test-top-keygen-long`` (``kg_light_load_rsa4096_long``).
   * - 22
     - Measured from the doorbell, the light-load bound cannot hold for 4,096-bit jobs.
     - minor
     - Both times are taken from the cycle the job is ready on chip, and a newly backlogged
       partition's fetch starts in the first cycle of its doorbell's write response when no
       other fetch waits (interface specification, Scheduling).
     - ``test-qmgr`` (fetch latency after a doorbell); ``test-sched`` (``test_light_load``)
   * - R2-1
     - One tenant's RSA-4096 key generation holds the single key-generation engine for about a
       second, so another tenant's P-256 key generation waits although cores are free.
     - serious
     - Each partition gets its own key-generation context, switched between sub-jobs in the
       scheduler's order, and ECC key generation runs as an ordinary core job.
     - ``test-keygen`` (``test_two_partitions``); ``test-top`` (``kg_light_load``,
       RSA-512 beside P-256); outside CI, ``test-top-keygen-long`` (``kg_light_load_long``,
       RSA-2048, and ``kg_light_load_rsa4096_long``, RSA-4096)
   * - R2-2
     - A slot handed to a new owner still holds the old tenant's valid key, and the new owner can
       sign with it.
     - serious
     - An owner change clears the record's valid bit at once, zeroizes and reads back the slots,
       and installs the new owner only afterwards.
     - ``test-keystore`` (``test_owner_change``) and ``test-regs`` (``test_key_owner``): an owner
       change zeroizes before the new owner takes effect
   * - R2-3
     - An entropy failure between the two CRT halves leaves the hand-over entry allocated, or frees
       it while the first half still runs.
     - serious
     - One record per CRT job covers both halves; an early end cancels the pending half, and the
       completion and the entry release wait until neither half is pending or running.
     - ``test-sched`` (``test_entropy_between``: entropy failure between the halves, entry freed
       once)
   * - R2-4
     - After a resume, a partition whose completion writes keep failing can overflow its
       completion overflow FIFO.
     - serious
     - Records in the FIFO count as jobs in flight until the host reads them.
     - ``test-top`` (``overflow_quota``: completion writes fail with a full quota in flight, the host
       resumes without reading the FIFO, no record is lost)
   * - R2-5
     - A zeroization can run while a half still uses the key and writes back its blinding pair,
       so it reports success on a key that is then rewritten, or raises a false alarm.
     - serious
     - Jobs using each record are counted from validation to completion; zeroization, import and
       owner change block new jobs and start when the count is zero.
     - ``test-keystore`` (``test_record_life``, ``test_owner_change``, ``test_no_window``);
       ``formal-keystore`` (``claim``: ``engine_after_users``); ``test-top``
       (``zeroize_queued_sign``, ``zeroize_waiting_import``)
   * - R2-6
     - A tenant imports a key with a composite p, then signs; verify-after-sign fails and raises
       the global alarm, which can stop every partition's dispatch.
     - serious
     - Import checks N = p q and runs one Miller-Rabin round on each prime; alarm causes are
       recorded per partition, and halt-on-alarm stops only the partition that raised it.
     - ``test-core`` (import of a composite p of exactly n/2 bits refused); ``test-top``
       (``composite_import``, and ``halt_on_alarm`` and ``verify_fault_halt`` for the
       per-partition halt, raised by a forced point fault and by a hand-over word corrupted so
       that verify-after-sign fails)
   * - K1
     - A host-supplied dp + 2, a wrong qinv or p = q passes the import checks, and the first
       signature fails verify-after-sign and raises the alarm at the tenant's will.
     - serious
     - Import ends with a fixed-cost consistency test (qinv q = 1 mod p, then a CRT signature of a
       random value verified against N). A failing key completes with ``KEY_INVALID``, its slots
       are written with zero, and no alarm is raised.
     - ``test-core`` (imports with dp + 2, a wrong qinv, p = q and a composite p)
   * - K2
     - A partition queues a signature on a record and then generates or imports a new key into the
       same slots. The signature loads a mix of old and new fields and raises the alarm.
     - serious
     - The validator's header lookup claims the record in the key store in one cycle. Users are
       counted, imports and generations hold the record for writing and wait for the count to reach
       zero (an import before staging, a generation before its clear), and zeroization marks it.
       New jobs on a held record complete with ``KEY_STATE``, on a record being zeroized with
       ``KEY_SLOT``.
     - ``test-keystore`` (``test_claims``, ``test_valid_after_last_write``,
       ``test_partition_clear``, ``test_zero_claim``, ``test_no_window``, ``test_stale_flag``);
       ``formal-keystore`` (``claim``, k-induction); ``test-qmgr`` (claims given back on every
       path); ``test-top`` (``kg_rewrite_generation``, ``kg_rewrite_import``,
       ``kg_rewrite_zeroize``, ``zeroize_held_record``, ``zeroize_held_generation``)
   * - K3
     - Divsteps need an odd modulus, so dp, dq and d cannot be inverted modulo p - 1, and with
       e = 3 half of all primes have no inverse of e modulo p - 1.
     - serious
     - y = (p - 1) mod e on the trial-division engine, rejection when gcd(y, e) is not 1, x = y^-1 mod
       e by a 32-bit divstep run, and dp = (1 + (p - 1)(e - x)) / e by exact division. Only qinv
       runs at full size, and no d is formed, because no operation reads it.
     - ``test-divstep`` (x and dp with e = 3 and 65537, p = 11, e = 3 gives dp = 7);
       ``test-keygen`` (generation with e = 3 and e = 65537); ``test-top`` (``kg_stream_e3``,
       ``kg_stream_e65537``, each key checked against libcrypto)
   * - K4
     - Scalar blinding k + r n gives wrong X25519 results for points outside the prime-order
       subgroup and on the twist.
     - serious
     - No scalar blinding for X25519. The ladder starts from (lambda u : lambda) with lambda from
       entropy.
     - ``test-core-ecc`` (RFC 7748 vectors and twist points with fresh entropy); ``test-top``
       (``ecc_x25519``); outside CI, ``test-top-ecc-full`` (``ecc_x25519_many``)
   * - K5
     - The cost of a Miller-Rabin round depends on s, so the charge of a generation leaks the low
       bits of its primes.
     - minor
     - One schedule for every candidate of a size: a window over the top n - 64 bits of w - 1, then
       64 single squarings with masked tests. A candidate with s > 64 is rejected.
     - ``test-core`` (private rounds with s from 1 to 100 at one cost, and s = 1 and 70 on public
       and private rounds); ``test-top`` (``kg_stream_*``, sub-jobs on candidates with s from 1
       to 5 and above 64 at one charge)
   * - L1
     - A tenant imports into a range whose later slots belong to another partition. The core's
       refused writes raise the ownership alarm at the tenant's will.
     - serious
     - Validation looks up every slot an import or generation will write.
     - ``test-qmgr`` (import ranges that end in another partition's slots)
   * - L2
     - A job stopped by a partition reset ends with ``FAULT``, which raised the point alarm.
     - serious
     - The point alarm is raised only for an ECC job that ends with ``FAULT`` and was not stopped
       by a reset.
     - ``test-guard`` (``test_point_alarm``); ``test-top`` (``reset_crt_in_flight``,
       ``ecc_part_reset``)
   * - L3
     - A released output slot kept its words, and the next job of another partition in that slot
       could leave some of them unwritten.
     - minor
     - A slot is zeroed when it is released and after reset, before it is free again.
     - ``test-guard`` (``test_slot_cleared``)
   * - L4
     - The queue manager relies on a partition reset being held until the partition is idle. A
       one-cycle reset in the cycle validation takes a job advances ``SQ_HEAD`` and pauses the
       ring with no completion.
     - minor
     - None needed in the block, because the register file holds the reset until the partition
       is idle.
     - ``test-regs`` (``test_partition_reset``: ``part_reset_o`` held until the partition
       reports idle); ``formal-qmgr`` (the harness of the queue manager assumes that hold, two
       cycles at least and then until idle). No run traces the one-cycle case.
   * - L5
     - On the fixed seed, p came out just above the bottom of its range, and q was drawn again until
       it lay below p. About one q candidate in 1,300 qualified, so an RSA-512 generation drew for
       millions of cycles and the test never saw it complete.
     - serious
     - q is kept on either side of p, subject only to the distance check, and an exchange step that
       always reads and writes both pairs puts the larger prime and its exponent first.
     - ``test-keygen`` (``low_p``, ``rsa_e65537``); ``test-top`` (``kg_rsa_e65537``,
       ``kg_part_reset``, ``kg_stream_*`` with q on both sides of p)
   * - L6
     - A draw held the key generator's executor while it waited for entropy, so every other
       partition's generation waited too.
     - minor
     - A draw is offered only while the key-generation FIFO holds a word, and it yields when the
       FIFO runs dry.
     - ``test-keygen`` (``slow_entropy``)
   * - L7
     - The staging ring's list of placements had one entry per job slot, but a released job kept its
       entry until older jobs were released. Behind a long job such as a key generation, later jobs
       were placed again, the list wrapped onto live entries and the used count underflowed, so
       operands could be staged over live words.
     - serious
     - Each slot keeps the ring position it was placed after and its age among the held slots, and
       the used room is the distance from the oldest held slot to the tail.
     - ``test-qmgr`` (a held key generation with P-256 verifies behind it); outside CI,
       ``test-top-keygen-long`` (``kg_light_load_one_key_long``) and ``test-top-sweep``
       (``ecc_verify_p256`` with eight partitions)
   * - L8
     - An ECC import wrote d and the public point at their exact lengths, so words of an earlier
       key stayed in the record's slots.
     - minor
     - Each field is followed by zeros to the end of its last slot, for import and for the public
       key of a generation.
     - ``test-core-ecc`` (import and public key over slots filled with a pattern)
   * - L9
     - The key-owner read of the register file, addressed from ``PADDR`` in the access phase, missed
       setup at the slow corner of the layout by 0.271 ns.
     - minor
     - The write checks are made in the APB setup phase. A key-owner access registers its
       slot in the setup phase, and the read and the owner write's check read the owner table in
       the access phase, so no path runs from ``PADDR`` through the table into a register.
       PREADY stays high in the first access cycle.
     - ``test-regs``; ``test-top`` (``reset_access``, run under Verilator). Outside CI,
       ``make pnr`` at commit 611f816 meets setup
       on every APB input at the slow corner, the worst path (``apb_paddr_i`` to the owner table
       ``owner_q``) keeping 0.33 ns. At commit a8c82d0, before the owner table moved to the access
       phase, the path from ``apb_paddr_i`` to ``read_q`` missed by 0.466 ns.
   * - L10
     - An ``RSA_KEYGEN`` kept its staged e word until the generation completed. Staging is freed
       in placement order, so while a generation ran, the partition's later jobs could stage only
       191 of the region's 192 words, and a job that needs the whole region waited for the
       generation to end.
     - minor
     - The context copies e when it takes the request, and the staged word is freed in the same
       cycle. An ``ECC_KEYGEN`` stages nothing.
     - ``test-keygen-fetch`` (release in the cycle the context takes the request, with the job's
       partition and id, and none after a partition reset); ``test-top`` (``kg_staging_full``)
   * - L11
     - A partition holds a P-521 record at H with a signature running on it and imports a record
       at H + 2. The writer's claim finds no user on H + 2, so the import writes slots that the
       signature still reads, and a later zeroization of either record clears words of the other.
     - serious
     - A write claim is refused with ``KEY_SLOT`` when its range meets another record that is
       valid, written, zeroized or still read by counted users, tested in the claim cycle by one
       comparator per header and one each for the grant and install not yet in the table. A writer
       is also kept off the slot of a waiting owner change and off the range the engine works on.
     - ``test-keystore`` (``test_overlap``); ``formal-keystore`` (``records_apart``, by induction);
       ``test-top`` (``kr_overlap_ecc_user_first``, ``kr_overlap_ecc_writer_first``,
       ``kr_overlap_rsa_user_first``, ``kr_overlap_rsa_writer_first``, ``kr_overlap_zeroize``)
   * - L12
     - Validated ``KEY_ZEROIZE`` jobs queued in a four-entry FIFO, and the key store's engine waited
       on the head's record until its users ended. One partition's zeroization behind an RSA-4096
       signature held back every other partition's, and a full FIFO stalled the validator.
     - serious
     - Each validated ``KEY_ZEROIZE`` waits in its own job entry. The queue manager offers them in
       round robin by partition, and the key store takes one, the owner change first, only when
       its record has no user and no writer.
     - ``test-keystore`` (``test_zero_beside``); ``test-qmgr`` (zeroizations beside a waiting
       one); ``test-top`` (``kr_zeroize_beside``)
   * - L13
     - A job refused at validation or staging pauses the ring at once, and its completion record
       paused it again when written. A host that resumed in between found the ring paused with no
       new failure. An ``ECC_KEYGEN`` refused with ``KEY_SLOT`` beside a signature was resumed
       before its record's write response, so the next signature was never fetched.
     - minor
     - The ring keeps a bit for each job that has paused it, and that job's record does not pause
       it again. A record sent to the overflow FIFO still does.
     - ``test-qmgr`` (resume with the record of a bad descriptor held on the bus); ``test-top``
       (``kr_overlap_ecc_user_first``)
   * - L14
     - An import waits for a signature counted on its record. The queue manager fetched nothing
       more for a partition while one of its jobs waited to be staged, so every later job of the
       partition waited for the signature too (about 890,000 cycles behind a P-256 signature, and
       millions behind RSA-4096), a writer refused for its range included.
     - serious
     - A writer that waits for its record's users holds no fetch. Staging places a partition's
       jobs in validation order, and a waiting writer joins that order once its record's count
       has reached zero. Waiting writers are tested one a cycle in turn, so a writer behind a long
       user never holds back another.
     - ``test-qmgr`` (later jobs beside a waiting import, a partition reset beside one, the
       staging order checked on every placement); ``formal-qmgr-once`` (with writers that wait);
       ``test-top`` (``kr_overlap_ecc_writer_first``, ``kr_overlap_rsa_writer_first``,
       ``writer_wait_beside``, ``writer_wait_reset``)
   * - L15
     - In ``kr_overlap_rsa_writer_first`` the signature with the imported key failed its
       libcrypto check. Under the fetch stop of L14 the writers refused behind the waiting import
       were validated late, so a ``RESUME`` of the test came before the pause it was meant for and
       the ring stayed paused. The generation and the refused import behind it were fetched only at
       the next ``RESUME``, and that import's ``KEY_SLOT`` paused the ring again with the signature
       unfetched. The check then read a result buffer that was never written. No signature was
       released with another key than the one its record held at its validation.
     - minor
     - The fix of L14. The libcrypto checks of the key-record tests read a signature's result
       buffer only once its completion has arrived with ``OK``, and report a missing completion
       as lost.
     - ``test-top`` (``kr_overlap_rsa_writer_first``)
   * - L16
     - With the validator's request registered in the key store, the third layout of the one-core
       build still misses slow-corner setup by 0.824 ns from ``request_q`` and ``claim_end_q``
       through the 512 overlap comparators and their OR to ``lookup_q`` and ``grant_q``. The owner
       change's search (``cover_target_q`` to ``cover_header_q``, -0.478 ns) and the zeroization
       offer (``owner_record_q`` to the queue manager's ``offer_slot_q``, -0.286 ns) miss too.
     - minor
     - Each path has one more register stage. The overlap comparators run in the request's cycle
       on the validator's own registers, against the table and the grant and install of that
       cycle, and their results are registered in groups of four. The claim cycle ORs the groups
       with the grant and install of its own cycle. No record can become live or longer between
       the two cycles except through those registers, which an assertion and the claim proof
       check against the one-cycle test. The owner change's search registers its tree at the
       level of 32 nodes, so the mark comes three cycles after the request. The marked record's
       free state is registered, because it can only become freer. The offered job's record is
       looked up in a registered free state of every slot, which is safe for the same reason,
       because a ``KEY_ZEROIZE`` has claimed the record. The job's path thus keeps only a
       one-bit multiplexer, and the queue manager's offer is unchanged.
     - Outside CI, ``make pnr`` at commit 611f816 shows the miss. ``test-keystore``,
       ``formal-keystore``
       (``overlap_kept``, ``owner_taken_free``, ``job_taken_free``) and the key-record,
       owner-change and zeroization tests of ``test-top`` cover the change. Outside CI, ``make
       synth-keystore SYNTH_MARGIN=0.5`` at commit d719c4e meets the margin with 0.07 ns to
       spare. ``make pnr`` at commit b5ff026 misses slow-corner setup by 0.01 ns at the
       grant bit of the lookup answer, which the claim cycle sets (case L21), and by 0.02 ns in
       the register file (case L20).
   * - L17
     - The full synthesis of the default build at commit 611f816 misses 96 MHz by 0.29 ns by the
       estimate on the validator's window check, from ``part_q`` through the multiplexer of the
       partition's windows and the range comparators to ``window_ok_q``. ``make synth-qmgr`` met
       0.5 ns of margin on the same RTL.
     - minor
     - The validator registers the windows of the job's partition, the range lengths and the range
       ends every cycle, so the multiplexer, the decoder and the range adders each end in a
       register ahead of the comparators. Validation takes no more cycles. A window write reaches
       the check up to two cycles later, and every burst is checked again against the windows in
       force (interface specification, "Requests that meet").
     - Outside CI, ``make synth`` at commit 599c8dc meets 96 MHz with the 0.5 ns of margin and
       0.03 ns beyond it, and no path of the validator is among its 16 latest paths. ``make
       synth-qmgr SYNTH_MARGIN=0.5`` at the same RTL meets the margin with 0.08 ns beyond it, with
       the window check's latest paths 0.13 ns beyond it. ``test-qmgr`` and ``test-top``
       (``malformed``, run under Verilator) run ``a_window_ranges_current``, which checks that the
       registered lengths and ends are the descriptor's own in the last cycle of ``V_READ``.
   * - L18
     - With the owner change's free state registered, a ``KEY_ZEROIZE`` offered in the cycle after
       the owner change's mark is taken ahead of it. Records 440 (one slot) and 444 (two slots) of
       partition 1 each hold a granted ``KEY_ZEROIZE``, and the engine takes the first. An owner
       change of slot 451, in record 450 of partition 0, comes in the engine's first drain cycle,
       so its mark falls in the engine's last cycle. In the first idle cycle both records are
       free, but the owner change's registered free state is still low and the zeroization of 444
       is taken first.
     - minor
     - The owner change's free state is also taken in the mark cycle, from the record that the mark
       finds. A request whose record becomes free in the same cycle as the owner change's may still
       go first, because every request is judged by its record's state in the cycle before, and
       the specification says so.
     - ``test-keystore`` (``test_owner_first_at_mark``, ``make test-keystore-owner-mark``)
   * - L19
     - A writer is granted on a record while an owner change of one of its slots is searched for.
       A P-521 record at slot 500 (six slots) is valid, and an owner change of slot 504 comes in
       the cycle of a write claim at header 500 with length 3. The writer is kept off the owner
       change's slot by the range it asks for, 500 to 502, but its claim keeps the old length of
       six slots, so it is granted. The mark then finds the record, the writer's install is
       refused, and an import that completes with ``OK`` leaves no valid record.
     - serious
     - A writer is kept off the owner change's slot, and off the engine's range, over the slots
       that its claim will hold, which take the old record's length when that is longer.
     - ``test-keystore`` (``test_writer_in_owner_search``, ``make test-keystore-owner-writer``)
   * - L20
     - The APB read value was chosen from every register after the address decode in the setup
       phase, and the fourth layout missed setup at the slow corner at the register file's
       ``read_q[0]`` by 0.02 ns.
     - minor
     - The address decode is registered in the setup phase. Only the registers that the hardware
       changes (status, alarm causes, partition reset and the low halves of the charge counters)
       are read there, matched on the address bits without the decode's priority chain. Settings,
       windows and the kept high halves of the counters cannot change between a read's two phases
       and are read in the access phase from the registered decode, where the written value is
       merged too. PREADY and the read values are unchanged.
     - ``test-regs`` (assertions that the settings and high halves hold from setup to access);
       ``test-top`` (``reset_access`` and ``charges``, run under Verilator, and
       ``halt_on_alarm``). Outside CI, synthesis of the layout build
       (``make build/pnr/synth/srg_top.v SYNTH_ENDPOINTS=u_regs.read_q*``) at commit 113ffcb
       leaves ``read_q`` 2.96 ns by ideal clocks (``read_q[0]`` 3.13 ns), against 1.23 ns
       (1.42 ns) for the RTL of commit 527d1a5, and ``make pnr`` at commit c6fcc05 meets
       slow-corner setup with +0.489 ns.
   * - L21
     - The key store's claim cycle set the grant and busy bits of the lookup answer from 512-way
       multiplexers of the record table at the requested slot, the claim length's adder and the
       zeroization range test, and the overlap bit from the range tests of that cycle's grant and
       install. The fourth layout missed slow-corner setup by 0.01 ns at the grant bit
       (``lookup_q[11]``).
     - minor
     - The requested slot's valid bit, use count and length are read in the request cycle, as the
       table update of that cycle writes them, and the range tests of the grant and install that
       enter their registers at the end of the request cycle are registered with them. The claim
       cycle only compares its own grant and install on registers. No port changes its cycle.
     - ``test-keystore`` (``a_request_state``, ``a_request_length``, ``a_claim_overlap_early``
       against the claim cycle's table, and ``a_overlap_kept``), ``formal-keystore`` (``claim``),
       and the key-record tests of ``test-top`` (``kr_overlap_*``, ``kr_zeroize_beside``).
       Outside CI, ``make pnr`` at commit c6fcc05 meets slow-corner setup with +0.489 ns.
   * - L22
     - Each CRT half writes its squared blinding pair back with two key-store transfers, r^e R
       first and r^-1 R second, and the sequencer took an abort at every step boundary.
       Partition 1 signs with a 512-bit key at slot 64 and is reset 302 to 330 cycles after the
       first half's dispatch. The abort lands between the two writes, the record keeps r^2e R
       beside the old r^-1 R, and every later signature with the key ends with ``VERIFY_FAIL``
       and raises the alarm.
     - serious
     - The r^-1 write carries a held bit, and the sequencer takes no abort at the step boundary
       before a held step, so a started pair update is finished first and the abort waits for
       one more half-size key write ("Exponentiation core", Job timing and scrub).
     - ``test-core`` (aborts ``first_pair`` and ``second_pair`` inside the r^e write, the pair
       checked whole, then a signature on the same record); ``test-top`` (``part_reset_pair`` on
       the two-core, one-core and default builds, resets at 290 to 380 cycles after each half's
       dispatch, each placed against the pair write-back the test observes, 318 to 366 cycles
       after the dispatch, with resets before, inside and after it). Outside CI, ``make
       test-top-reset-pair-long`` resets at every second cycle from 280 to 380.
   * - L23
     - A partition was newly backlogged whenever a job reached its empty queue. The queue
       manager stages a busy partition's jobs one at a time, so its queue runs empty after each
       dispatch and its next job marked it again while the earlier one ran. On the one-core
       build with four 33,000-cycle jobs of partition 0 queued behind one ring write, partition
       1's single job started 33,450 cycles after the core freed, behind partition 0's next job.
     - serious
     - A job that reaches the empty queue marks its partition newly backlogged only while none of
       the partition's jobs holds a core or a CRT hand-over entry.
     - ``test-sched`` (``test_light_staged`` on the one-core and four-core benches, both ring
       orders); ``test-top`` (``light_fetch_*`` on the minimum and default builds, jobs fetched
       through the ring, measured from the first core to free)
   * - L24
     - The synthesis targets failed only on a tool error or a missing result note. The note
       reports a missed clock in the same form as a met one, so ``make synth`` passed with the
       clock missed by 0.79 ns, and a dropped constraint only warned.
     - serious
     - The synthesis and unit synthesis targets fail unless the result note reports the clock
       met with the setup margin applied, and on any dropped constraint other than the expected
       notes on the port delays' reference pins.
     - ``make synth`` and the ``synth-*`` targets (outside CI)
   * - L25
     - The fix of L23 left three ways for a busy partition to be marked newly backlogged. A key
       generation's sub-jobs reach the empty queue one after another with no core held between
       them, so each marked its partition. With partition 0 generating an RSA-512 key and a light
       job of partition 3 later in ring order, the generation's next round took the first core to
       free and the light job waited the whole round (20,498 cycles on the default build and
       23,428 on the minimum build). A job that reached the queue in the cycle its partition's
       sub-job was dispatched was marked too, because the run record is loaded only at the end of
       that cycle. The generation's hold could not be taken from the context's free signal,
       because that is low for every partition while one request is fetched.
     - serious
     - A partition also holds from the dispatch cycle of its job and while it has a key generation
       in progress, from the fetch of the request until the generation ends (``kg_active``). A
       job handed over on frame phase 3 or 4 is first seen by the next frame's pick, which the
       specification now states.
     - ``test-sched`` (``test_light_generation`` and ``test_light_same_cycle`` on the one-core and
       four-core benches, and ``fresh_holds_nothing`` checked on every cycle); ``test-top``
       (``light_generation`` on the minimum and default builds); ``formal-sched``
       (``fresh_holds_nothing`` and ``held_context_not_fresh``, by induction)
   * - L26
     - The quantum step counts a partition as waiting only while a job of it is at the head of its
       queue. A partition of weight 8 whose next job is handed over 10 cycles after each of its
       dispatches has credit but no head when the others are in debt, so the step comes and it
       gets 0.361 of the core cycles against its share of 0.533 (at commit ed38c79).
     - moderate
     - Open. No fix is in the design. ``perf-fair``, whose partitions keep their rings full
       through the queue manager, meets 5% at weights 1, 2, 4 and 8.
     - ``test-sched-fair-staged``, a known failure in ``make test``
   * - L27
     - The deficit was capped at one quantum after every update, refunds included. A partition
       took its quantum at a step while its public jobs ran, so their refunds arrived at the cap
       and were cut. On the default build a partition of weight 8 whose ring held only 512-bit
       public exponentiations (charged 5,099 to 6,331 cycles, refunded at least 2,239) took
       0.501 of the core cycles against its share of 0.533 over 3 million cycles, and the others
       7% more than theirs (``make perf-fair-public`` on the design of commit fbf7df5). Moving the
       cap to the step alone let a partition that a step had set to its quantum keep the refunds
       of its jobs in flight as well. One public job charged 60,000 cycles and using 30,000 left
       its idle partition at 31,000 against a quantum of 1,000 (``test_idle_bank`` on the design
       of commit 819eefc).
     - serious
     - A step acts on the deficit before the charge and refund of its cycle, and neither is cut.
       A step that finds the deficit not negative marks the partition's jobs in flight, whose
       refunds then go to ``CHARGED`` only. A partition that holds nothing in a cycle and is above
       its quantum is set to that quantum in the next cycle, whatever arrives then, so a job
       handed over in its first empty cycle finds no banked credit and a ``WEIGHT`` write cannot
       raise it. The deficit register holds a quantum plus the refunds of one job per core and per
       hand-over entry.
     - ``test-sched`` runs ``test_fair_public``, ``test_idle_bank``, ``test_refund_burst``,
       ``test_idle_handover`` and ``test_idle_weight``, with ``credit_bound``,
       ``refund_absorbed_by_rule`` and ``cap_lowers`` checked on every cycle. ``formal-sched``
       proves ``credit_bound``, ``refund_absorbed_by_rule``, ``next_deficit_by_rule``,
       ``quiet_when_drained``, ``cap_sets_quantum``, ``cap_lowers``, ``step_within_quantum`` and
       ``drained_within_quantum`` by induction. Outside CI, ``make perf-fair-public`` runs the
       top-level case over 3 million cycles.
   * - L28
     - The refunds of jobs in flight at a step that found their partition in debt are added to
       the deficit whole. Charging by use would cut what exceeds the debt when the partition had
       no job at the head of its queue at that step, so such a partition keeps up to those refunds
       above what it is owed, until the next quantum step sets its deficit to the quantum or it
       holds nothing and the idle cap takes the excess.
     - moderate
     - Open. No fix is in the design. A backlogged partition is owed these refunds in full.
       ``make perf-fair-public`` and ``make perf-fair`` meet 5% at commit ed38c79 (README,
       Release runs).
     - ``perf-fair-public``, ``perf-fair`` (outside CI)
   * - L29
     - ``make pnr`` passed once the layout routed and met timing. The equivalence proof, the
       gate-level test and the reset check were targets of their own, so a layout could pass the
       sign-off target with a routed netlist that none of them had checked.
     - serious
     - ``make pnr`` runs the checks after the layout, on the synthesized and on the routed
       netlist, and fails on the first that fails. The layout step deletes the previous routed
       netlist, so the checks never read one of an earlier layout.
     - ``make pnr`` (outside CI), passed at commit 83d0e80
   * - L30
     - ``make -j4 pnr`` stopped at the floorplan. The flow's makefile makes its floorplan
       constraints only by the rule of another file, and a parallel job asked for them before that
       rule had run.
     - minor
     - The flow's makefile runs one job at a time, whatever ``-j`` the caller gave.
     - ``make -j4 pnr`` (outside CI), passed at commit bafdf31
   * - L31
     - The layout's checks could pass a layout that misses: a slack just below zero was printed as
       -0.000 and read as not negative, a corner with no timed path gave a slack far beyond the
       period and passed, a port without a minimum delay or an untimed endpoint was never looked
       for, and the port checks took the clock at two reference pins that lay up to 0.098 ns
       inside our registers' tree ends. A netlist whose synthesis check failed stayed and was laid out by the
       next call, and the reset check would pass if the simulator started the registers known.
     - serious
     - The summary gives the clock's period, the constraint check's warnings, the wiring check,
       supply pins off their net and each corner's port slacks less the distance from the
       reference pins to the register ends, and the layout fails on a period other than 96 MHz,
       any warning, any negative or untimed slack, any missing checked line and any repeated
       result line. A failed synthesis removes its netlist, the checks start only from the netlist that the flow read,
       and the reset check first requires an unknown control output with every input at zero. The
       synthesis check fails on any dropped constraint, a margin not applied and a clock other than
       the constraints'.
     - ``make pnr`` (outside CI), passed at commit 83d0e80 with every new line in its summary
   * - R3-1
     - An owner change finds its record by a search over valid and written headers only. Partition
       1 holds a P-521 record at slot 480 with a signature counted on it, and its ``KEY_ZEROIZE``
       is granted and waits for the signature. Management moves slot 483 to partition 0. The
       search finds no record, so the engine takes the owner change three cycles later and
       zeroizes slot 483 while the signature still reads the record. The new owner then takes
       effect and the signature's next read of slot 483 raises the ownership alarm. A
       ``KEY_ZEROIZE`` granted in the two cycles of the search has the same effect, because the
       mark then finds the record no longer valid. The record left by a writer turned down after
       its claim (an import at 490 whose range ends in a slot it does not own), while a signature
       still runs on the old key, is missed the same way, and that route is older than this change.
     - serious
     - The search and the mark take every live record (valid, written, zeroized, taken by the
       engine or still read by counted users), so the owner change waits for the users of the
       record that holds its slot.
     - ``test-keystore`` (``test_owner_in_zeroized_record``,
       ``test_owner_after_refused_writer``, and ``a_engine_spares_users`` on every case);
       ``formal-keystore`` (``engine_spares_users``, by induction)
   * - R3-2
     - The owner change is served first, so a ``KEY_ZEROIZE`` whose record holds the moved slot
       runs after the new owner has taken effect. In the case of R3-1, once the signature has
       ended, the engine writes slots 480 to 482, is refused at slot 483 and stops. Slots 484 and
       485 keep their key words, the job completes with ``KEY_SLOT``, and the record is no longer
       valid, so no later ``KEY_ZEROIZE`` can name it.
     - serious
     - A waiting ``KEY_ZEROIZE`` of the record that holds the owner change's slot is taken before
       the owner change, so the record is cleared whole before the slot moves. The key store
       holds the owner change back while the record's zeroization mark is set.
     - ``test-keystore`` (``test_owner_in_zeroized_record``, slots 4 and 5 of the record read
       back); ``formal-keystore`` (``owner_after_job_zero``, by induction)
   * - R3-3
     - A partition reset drops the partition's waiting ``KEY_ZEROIZE`` jobs, and the reset ends
       their claims. The claim has already cleared the record's valid bit, so after the reset the
       record is neither valid nor zeroized, and a new ``KEY_ZEROIZE`` of it completes with
       ``KEY_SLOT``. Only an import over the same slots or an owner change of each slot clears the
       key.
     - minor
     - A validated ``KEY_ZEROIZE`` keeps its request and its record's mark through the reset
       without holding the reset back. The reset ends the record's users, and the engine then runs
       the request with no completion. Its job entry is not given to a new descriptor until the
       request has run. The partition reset section states it.
     - ``test-qmgr`` (reset beside a waiting zeroization); ``test-keystore``
       (``test_partition_clear``, a zeroization claim kept through the reset)
   * - R3-4
     - The specification says a free zeroization waits at most for the record the engine is on.
       Partitions 1 and 2 each hold a ``KEY_ZEROIZE`` of an RSA-4096 record whose last user ends
       while the engine zeroizes partition 0's RSA-4096 record. The round robin takes partition
       1 next, so partition 2 waits for two records of 61 slots (2 x 4,880 cycles), not one.
     - minor
     - The specification now gives the bound as every other waiting request served ahead of it. Records never
       overlap, so this is at most the 512 slots at 80 cycles a slot plus about 10 cycles and one
       offer round of up to 64 cycles a run, about 46,000 cycles (0.48 ms at 96 MHz).
     - ``test-top`` (``zeroize_bound``, with RSA-1024 records of 16 slots on the two-core build:
       partition 2's zeroization completed 3,664 cycles after its record was free, within the
       bound of 4,072 for three records, in ``make test-top-small-zeroize_bound``)
