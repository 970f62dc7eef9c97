Test plan
=========

Each unit that carries risk has its own testbench, and the block is tested end to end through
``srg_top`` against the transaction-level model. Expected values come from the C reference model,
which is cross-checked against OpenSSL's libcrypto, and from keys made by Python's cryptography at
test time. Every test runs on a fixed seed and ends with a cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Scope
   * - ``test-model``
     - the C model against libcrypto: Montgomery products, exponentiation, inverses, CRT
       signatures on generated keys
   * - ``test-mmul``
     - the multiplier at 2, 3, 5 and 8 PEs, m = 1 to 128, exact cycles, the Montgomery invariant
       on every product, port rules, reset in mid-product
   * - ``test-bnalu``
     - every ALU operation at m = 1 to 128 with exact cycles
   * - ``test-core``
     - RSA operations on two core instances at 512 and 1,024 bits, corner cases, equal cycles over
       50 keys, cycles equal to the cost functions (``test-core-full`` adds 2,048 and 4,096 bits)
   * - ``test-qmgr``, ``test-regs``, ``test-keystore``, ``test-sched``, ``test-guard``,
       ``test-common``
     - each unit with models of its neighbours, errors, backpressure and resets in mid-traffic
   * - ``test-core-ecc``
     - ECC operations on one core (P-256 and X25519 in CI, every curve in ``test-core-ecc-full``):
       results against Python's cryptography, exact r and s, the corner cases, equal cycles equal
       to the cost functions (ten keys a private operation in CI, fifty in the full run), imports
       over slots that hold another key's words, and the last point check forced to fail;
       ``check-programs`` and ``check-early-ends`` run the programs and the early-end formulas on
       the word-level model
   * - ``test-divstep``
     - the divstep engine: inverses, gcds and exact divisions up to the largest size against
       Python, equal cycles over 50 inputs a size, the scrub, release and reset in mid-operation
   * - ``test-keygen``
     - the key generator with models of the scheduler, cores and key store: RSA-512, P-256 and
       X25519 generation, two partitions at once, partition reset and entropy failure in
       mid-generation, slots not owned, e = 3 and 65537, a p at the bottom of its range, slow
       entropy with draws that yield, every key checked with Python
   * - ``test-model-ecc``, ``test-top-tlm``, ``test-top-tlm-ecc``
     - the ECC curve model against libcrypto (RFC 7748 vectors, twist and low-order points,
       ECDSA and ECDH on every curve), and the transaction-level model's cost figures
   * - ``test-top``
     - RSA and ECC end to end through ``srg_top`` on a two-core, four-partition build, the
       default build, the minimum build and the one-core build (below), with the charge
       counters checked and the charge, CRT-reset and known-nonce tests
       (``test-top-ecc-full`` adds P-384, P-521 and many X25519 jobs)
   * - ``test-top-sweep``
     - a small RSA-512 set on every shipped build, so that every parameter is tested at both
       ends of its range (outside CI)
   * - ``perf-sign``, ``perf-fair``, ``perf-flood``
     - the performance and fairness targets on the default build (outside CI)

Top-level checks
----------------

The transaction-level model predicts every completion record from the descriptor and the data
it points to, the ``charged`` field included. Private jobs are charged their exact cost, and
public jobs the cycles they use, which the cost functions give from the data (zero digits of a
modular exponentiation, a modulus shorter than its size, the early exit of a public Miller-Rabin
round). A signature whose message is at or above N is charged once for each half that started.

The testbench also checks on the observation points:

- every core's hold, from its dispatch cycle to its end report, equals the cycles it reports,
  and each record's charge equals the sum of the holds of its job,
- every core key-store request comes from the partition that owns the slot,
- the alarm stays low in every test that does not expect it. ``ecc_fault`` forces the last point
  check of one ``ECDH`` to fail in its core and expects ``FAULT``, no output-slot write, the
  ``ECDH`` ``FAULT`` charge, the ``POINT`` cause for that partition alone, and the other
  partition's job on the other core completing as usual,
- at quiet points, ``BUSY`` and ``CHARGED`` of each partition equal the sum of its records'
  charges plus the cycles of its aborted jobs (``charges``).

Each build is selected in the testbench with ``TB_BUILD_CFG``, set to the name of the build's
constant in the build table of the Makefile.

Performance runs
----------------

``perf-sign`` imports an RSA-2048 key on each of four partitions and then queues 8 signatures on
each, 32 in all. The rate is the number of signatures over the simulated cycles from the first
doorbell to the last completion record, at 96 MHz.

``perf-fair`` keeps partitions 0 to 3 backlogged with weights 1, 2, 4 and 8 and the default base
quantum of 4,096, and counts the cycles each partition holds the cores over a window of 3 million
cycles that starts after 300,000 cycles of warm-up. Each partition cycles through this job mix,
with the costs of the default build:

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

A share passes when it is within 5% of its weight's share of the four partitions' cycles. The
mix has no Miller-Rabin round, because a round of the smallest RSA size costs 71,813 cycles. A
fifth partition of weight 4 submits one RSA-512 modular exponentiation at a time, with 20,000 to
60,000 idle cycles between them, and each of its jobs must be dispatched within 200 cycles of the
end of the first core to free after the cycle the job was ready on chip.

``perf-flood`` runs 48 jobs of the same mix on one partition alone and then again beside a
partition of equal weight that keeps the engine backlogged. The victim's records and results must
be identical in both runs, and its share beside the flood within 5% of one half.

Formal proofs
-------------

We prove at small sizes what simulation misses most easily: ordering, exclusive ownership, nothing
lost or duplicated, and progress within a bound. Each proof is a SymbiYosys run on a harness that
drives only the unit's ports. The neighbours are free inputs that keep to their handshakes, and
the settings from management are free constants. ``make formal`` runs every task of every unit
and fails on any failed or undecided task, and ``make formal-sched``, ``make formal-qmgr`` and
``make formal-keystore`` run one unit. Each unit writes the run time of every task to
``times.txt`` in its build folder.

Each property is also written as concurrent SVA in a checker module that is bound into the unit's
testbench (``dv/qmgr/qmgr_props.sv`` and ``dv/keystore/keystore_props.sv``), so ``make test``
checks it on every simulated cycle and the checker's cover points count towards coverage.

.. list-table::
   :header-rows: 1
   :widths: 20 22 14 44

   * - Task
     - Size
     - Kind
     - Properties
   * - ``sched`` bound
     - 2 cores, 3 partitions
     - induction, depth 8
     - while a partition waits, round robin serves other partitions at most twice
   * - ``sched`` bmc, cover
     - 2 cores, 3 partitions
     - bounded, depth 20 (cover 30)
     - deficit range, dispatch on phase 0 only, one dispatch a cycle, CRT halves on two cores
   * - ``qmgr`` once
     - 1 core, 2 partitions, rings of 2 or 4 entries, quota 1 or 2
     - bounded, depth 24
     - per partition, completions (ring records and overflow pushes) never outnumber accepted
       descriptors (``SQ_HEAD`` steps), accepted less completed never exceeds the jobs in flight,
       jobs in flight plus overflow records stay within the quota, ``SQ_HEAD`` steps by one, no
       completion after a partition reset, AXI address held until ready, bursts of at most 16
       beats inside one 4 KiB page
   * - ``qmgr`` order
     - as above, one partition active, quota 1
     - bounded, depth 10
     - the above, every read and write burst lies whole in one window of the active partition
       with the matching permission, and a ring record is issued only when every earlier write
       burst has its response
   * - ``qmgr`` cover
     - as ``once``
     - cover, depth 24
     - a descriptor is accepted, and a completion reaches the overflow FIFO
   * - ``keystore`` own
     - 2 cores, 4 slots
     - induction, depth 6
     - every core and shared-port response comes exactly three cycles after its request, a request
       of a partition that owns the slot in neither its request cycle nor the next gets the error
       with zero data, and one that owns it in both gets no error
   * - ``keystore`` data, cover
     - 2 cores, 4 slots
     - bounded, depth 24
     - a read by the owner returns the last write that landed, where a write lands only when its
       partition owns the slot (covers: a refused core read, a read of a written word)
   * - ``keystore`` zero
     - 2 cores, 4 slots, ranges of one slot, core and shared ports idle
     - bounded, depth 105, time limit 15 minutes
     - a zeroization that reports OK leaves every word of its range zero, a stuck nonzero word
       makes it fail, and a slot that its partition never owned keeps its contents

The run times below were measured on a shared machine under load, by ``make formal-qmgr`` for the
queue manager and task by task for the key store.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Run time
   * - ``qmgr`` once
     - passed, depth 24
     - 107 s
   * - ``qmgr`` order
     - passed, depth 10
     - 313 s
   * - ``qmgr`` cover
     - both covers reached (steps 19 and 23)
     - 176 s
   * - ``keystore`` own
     - passed, induction at depth 6
     - 4 s
   * - ``keystore`` data
     - passed, depth 24
     - 43 s
   * - ``keystore`` cover
     - both covers reached
     - 3 s
   * - ``keystore`` zero
     - undecided, past step 60 of 105
     - not finished in 4 minutes

A write that lands in a slot whose partition does not own it, planted in a copy of the key store,
fails ``read_returns_last_write`` of the ``data`` task in 3 seconds.

The harnesses keep to these rules of the environment:

- Global reset is held in the first cycle only. Partition resets come at any time and stay until
  the partition reports idle, as the register file holds them.
- The guard returns a result only for a job the scheduler took, once, and holds it until taken.
  The memory answers every read ID and write burst once, in any order across read IDs.
- Windows, ring bases and sizes, enables and quotas are held for the whole run.
- No port writes a key slot while a zeroization of its range runs, because its jobs have ended.
- The key store's RAM is replaced by a model that stores one word, at an address the solver
  picks, and reads every other word as zero. The solver may make that word stick at a nonzero
  value.

We note these limits:

- The AXI ports do not name a burst's partition. The window property is therefore proved with
  one partition active, and in simulation the checker only requires that each burst lies in some
  window with the matching permission.
- A completion record on the ring is first reachable after more than 32 cycles, beyond the depth
  that keeps the queue manager's runs within minutes (the first overflow record is reached at
  step 23). Within depth 24 the exactly-once properties are therefore proved over a complete job
  only on the overflow path. The ``order`` task carries the window arithmetic and slows to about
  two minutes a step past step 8, so it stops at depth 10, where only descriptor reads are
  issued. Its window property is thus proved for descriptor reads, and its write-window and
  write-order properties for no burst at all. Simulation checks all of them on every burst and
  record of the unit test (``ar_in_window``, ``aw_in_window`` and ``record_after_data`` in the
  checker).
- The key store's zeroization needs about 100 cycles for one slot (the 16-cycle accept window,
  then a write pass and a read-back pass on the shared phase). The ``zero`` task therefore keeps
  the core and shared ports idle. It is not decided yet: the bounded run slows sharply past step
  60, and a PDR run proved the other twelve outputs but left the three zeroization properties
  open, so ``make formal-keystore`` fails on it. In simulation the checker sets its copy of a
  range that reports OK to zero, so every later read of the range checks what the zeroization
  wrote, and the cover points ``zeroized_word_read``, ``zeroization_refused`` and
  ``zeroization_mismatch`` count the cases. The word model with traffic on every port is proved
  to depth 24 only.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench under Verilator with
line, branch and user coverage, runs each with its CI arguments from random register values, and
merges the data with ``verilator_coverage``. The check counts the points of ``rtl/`` merged over
instances and runs, reports them per unit and in total, and fails below 90% of lines or of
branches, when a testbench does not build or fails, or when a cover point of
``dv/coverage/cover_points.txt`` is not hit. Testbench files are not counted.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, each with its reason. Today they are
the behavioral models of the SRAM macros, which synthesis replaces by the macros. Code that no
build elaborates (the macro tiling of the RAM wrappers, generate branches of other
configurations) has no points and is not counted either.

Verilator counts a line point per block of statements and a branch point per arm of each
``if``, ``case`` and conditional operator. The figures below are from the first run of
``make coverage``. It fails today: the register file and guard testbenches fail under Verilator
from random register values (``regs``: 803 mismatches, among them ``BRESP`` on page writes;
``guard``: a result offered and the alarm seen in reset at cycle 0), the register file run stops
before it writes any data, and the top-level testbench had not finished building when the
figures were taken. ``srg_regs`` and ``srg_top`` therefore have no points yet, and the total
covers the other units only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - bnalu
     - 100.0% (44/44)
     - 100.0% (64/64)
   * - common
     - 100.0% (11/11)
     - 100.0% (30/30)
   * - core
     - 79.4% (50/63)
     - 96.7% (116/120)
   * - entropy
     - 100.0% (14/14)
     - 100.0% (26/26)
   * - expseq
     - 94.9% (444/468)
     - 96.6% (112/116)
   * - guard
     - 100.0% (24/24)
     - 94.7% (36/38)
   * - keystore
     - 93.5% (29/31)
     - 100.0% (68/68)
   * - mmul
     - 94.4% (85/90)
     - 94.9% (74/78)
   * - qmgr
     - 92.0% (161/175)
     - 94.5% (274/290)
   * - sched
     - 100.0% (81/81)
     - 97.1% (99/102)
   * - total without regs and top
     - 94.2% (943/1001)
     - 96.5% (899/932)

The largest gaps are the core's RAM block (``srg_core_rams``, 11 line points), the sequencer and
its decoder (20 line points), and the queue manager's cost unit and validator (6 line and 10
branch points). Nine of the ten cover points are hit. ``quota_reached`` (a ring with work that
waits at its quota) is hit by no run, so the queue manager test needs a case that holds a
partition at its quota while descriptors wait.

Cases not yet covered
---------------------

These cases come from the design review. The rule for each is in the design or in the
specification, and the directed test is still to be written.

- Two partitions request key generation while one runs an RSA-4096 key generation. The second
  request's first sub-job starts when the first core frees plus 200 cycles.
- A signature queued on slots that a generation, an import or a zeroization then rewrites (review
  case K2, whose record state is not built).
- A verify failure with ``HALT_ON_ALARM`` set must stop only its partition. A verify failure needs
  a fault in the core, so no top-level test raises one.
- Zeroization of a record while an import or a signature on it waits for a core.

The other review cases run at the top level: the overflow FIFO at a full quota
(``overflow_quota``), the import of a composite prime (``composite_import``), a partition reset
while both halves of a signature run and a record write is on the bus (``reset_crt_in_flight``),
and signatures on every partition of the default and one-core builds (``crt_all``).

Observation points
------------------

Most checks use the ports alone. A few figures of the specification are defined on internal events,
and the top-level testbench reads these signals of ``srg_top`` by name for them. They are part of
the test contract, so a change of name or meaning must be made in the testbench too.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Signal
     - Meaning
   * - ``job_valid``, ``job_ready``, ``job``
     - handshake of a job whose operands are all on chip, from the queue manager to the
       scheduler (``srg_pkg::job_t``); the reference point of the light-load bound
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
