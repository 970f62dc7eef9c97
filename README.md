# Sarangi-PKA

Sarangi-PKA is a multi-tenant public-key accelerator in SystemVerilog for a network HSM ASIC. Up to
eight tenant partitions submit RSA and ECC jobs through rings in host memory. A weighted deficit
scheduler places them on up to four exponentiation cores, each built around a word-serial
Montgomery multiplier with 32-bit digits, and a 256-Kbit key store holds the tenants' private keys
with per-slot ownership. A key generator makes RSA and ECC keys on chip. The target is the IHP
SG13G2 process at 96 MHz.

```
 APB4 mgmt ─┐          AXI4-Lite pages            AXI4 manager (64-bit data, 40-bit address)
            v                v                            ^
   +-----------------------------+       +-------------------------------------+
   | srg_regs                    |<----->| srg_qmgr                            |
   | tables, pages, interrupts,  |       | fetch, windows, validation, staging,|
   | overflow FIFO, charge count |       | cost unit, result and completion    |
   +-----------------------------+       +-------------------------------------+
          |  weights, quotas                 | staged jobs        ^ results
          v                                  v                    |
   +-----------------------------+   dispatch   +-------------+   |
   | srg_sched                   |------------->| srg_core    |---+--> srg_guard
   | deficit, CRT halves, locks, |              | x NUM_CORES |       output slots,
   | key-generation sub-jobs     |              | mmul, bnalu,|       CRT hand-over,
   +-----------------------------+              | expseq,     |       gate, alarm
          ^ sub-jobs         ^ entropy counts   | eccseq      |
   +-------------+   +-------------+            +-------------+
   | srg_keygen  |   | srg_entropy |--words at dispatch--^   ^
   | sieve,      |   +-------------+                         |
   | divsteps    |-------------------+  +--------------+     |
   +-------------+   shared phase    +->| srg_keystore |-----+  five-cycle key port
                                        +--------------+
```

## Features of this release

- Eight isolated partitions, each with its own 4 KiB register page, submission and completion
  rings in host memory, four AXI windows, key slots and an in-flight quota. Malformed descriptors,
  window violations and bus errors fail only their job and pause only their ring. Failed
  completion writes go to a per-partition overflow FIFO, so every accepted descriptor yields
  exactly one completion record.
- Partition reset from the management port. Fetching stops, and running jobs stop at the next step
  boundary of their sequencer, after any blinding-pair write-back they have begun. Cores are
  scrubbed, bursts in flight drain with `WSTRB` zero, and output slots are zeroed before they are
  free again.
- Weighted deficit scheduler with exact charging at dispatch and refunds, the light-load rule
  for newly backlogged partitions, RSA-CRT halves on two cores through hand-over entries,
  blinding-pair locks, and key-generation sub-jobs charged like any job. Management reads each
  partition's busy and charged core-cycles.
- Cores with a scalable word-serial Montgomery multiplier (32-bit digits, 2 to 8 processing
  elements, three-stage bulk multipliers, a single-cycle quotient unit, the final subtraction
  fused into the last pass), a word-serial ALU, and two microprogrammed sequencers, one for RSA
  and one for ECC.
- RSA: public modular exponentiation with the k-ary window of "Modular Exponentiation by
  2^k-Numeral System" (Table 3), Miller-Rabin rounds (early exit on public jobs only, one fixed
  schedule otherwise), key import at every size with a consistency test, and constant-time
  RSA-CRT signatures with exponent and message blinding, Garner recombination and
  verify-after-sign.
- ECC: ECDSA sign and verify and ECDH on P-256, P-384 and P-521 with complete projective formulas,
  regular blinded scalar multiplication and point checks of inputs and secret-key outputs; X25519
  with a randomized projective ladder; ECC key import.
- Key generation: one context per partition, draws that yield when entropy runs short, trial
  division, Miller-Rabin sub-jobs on the cores, and a constant-time divstep engine for the CRT
  exponents and coefficient.
- Key store of 512 slots of 512 bits on a five-cycle frame, with per-slot ownership, zeroization
  checked by read-back, and owner changes that zeroize before the new owner takes effect. Every
  keyed job claims its record at validation, records never overlap, and imports, generations and
  zeroizations wait for the record's users to finish before they write it. Zeroizations wait side
  by side, and the one engine takes whichever record is free.
- Entropy intake with a health-failure latch and per-core buffers; sticky alarm with global and
  per-partition causes.

The specification is `doc/interface.rst`, and the cost of every operation is in `doc/cost.rst`.
Design notes are in `doc/core.rst` and `doc/keygen.rst`, the test plan in `doc/test_plan.rst` and
the design review in `doc/design_review.rst`.

## Building and testing

`make ci` is the test command. It runs lint, the test suite, elaboration by synthesis, line and
branch coverage, the mutants and the formal proofs side by side, and prints each one's result,
wall time and processor time. Coverage starts when the test suite has ended, because it only
merges and checks the data of the suite's Verilator runs. The unit testbenches and the coverage
set of the top-level tests run under Verilator with coverage on, one build for each testbench and
configuration shared by all of its runs, and the tests take their verdict from those runs. The
simulator runs the other configurations of the units, the rest of the top-level tests (the known
failures among them, beside the others) and the CI cases of the two core testbenches, whose
coverage runs repeat a part of those cases (Test plan, sections Coverage and CI). CI runs
`.ci/run`, which installs the packages it needs (make, a C compiler, Perl, OpenSSL's headers,
Python and its cryptography package, `time` and ccache), calls `make -j$(nproc) ci` and prints
the wall and processor time of the whole run. Every simulation and Verilator build keeps its wall
and processor seconds beside its log, and `make ci` lists the slowest steps in
`build/ci/steps.txt` (`python3 dv/coverage/steps.py build` prints the same table for any build
folder). The EDA tools, their versions and how the Makefile reaches them are described in the
notes in `tools/`.
Longer runs are separate targets: `make test-core-full`, `make test-core-keys-full`, `make
test-core-ecc-full`, `make test-top-full`, `make test-top-ecc-full`, `make test-top-keygen-full`,
`make test-top-keygen-long`, `make test-divstep-long`, `make test-top-sweep`, `make perf-sign`,
`make perf-fair`, `make perf-fair-public`, `make perf-fair-private`, `make synth`
(and the unit targets `make synth-mmul`, `synth-sched`, `synth-keystore`, `synth-qmgr`,
`synth-keygen`, `synth-divstep` and `synth-eccseq`), `make pnr`, `make pnr-gds`, `make pnr-drc`,
the key store's split proof `make equiv-keystore-split` and the stage proofs of the completion bound
`make formal-qmgr-completion`. The flooding run (`make
perf-flood`) is part of `make test`, while the signature rate and fairness runs take about 8 and
6 minutes of wall time (Release runs) and stay outside CI (Test plan, section CI). `make
coverage` alone makes the Verilator builds and runs that `make test` would make, and reuses those
that are already made.

`make pnr` is the layout's sign-off. It lays out the layout build (`make pnr-layout`), whose
summary must show every net routed and its wires joining every pin, no router DRC violation,
every supply pin on its net and the grid connected, a 96 MHz clock, no constraint check warning,
and no negative slack at either corner, at the ports also against our registers' clock tree ends,
and then runs
the layout's checks in turn (`make pnr-checks`): the routed netlist is proved equal to the RTL
(`pnr-equiv`), and the top-level gate test (`pnr-gate`) and the reset check (`pnr-reset-check`) run
on the synthesized and on the routed netlist. It fails on the first step that fails, and each step
can also be run alone. The layout build is laid out whole, synthesized from the same configuration
struct and constraints (`syn/srg_top.sdc`) as `make synth`, which times the full four-core build.
It holds every unit of the design and differs from the default build only in its one core and two
partitions, so the units that are repeated per core or per partition have fewer copies. Every unit
keeps the default build's sizes, with 4,096-bit operands, eight processing elements, 512 key slots
and four windows. `make pnr` can run under `-j`, because the flow's own makefile always runs one
job at a time, and `PNR_CORES` (2 by default) sets the router's threads.

## Measured results

Every figure below names the make target that measured it.

| Figure | Target of the specification | Result | Measured by |
| --- | --- | --- | --- |
| 1,024-bit Montgomery product, 8 PEs | at most 170 cycles | 164 cycles | `make test-mmul` |
| 4,096-bit Montgomery product, 8 PEs | at most 2,300 cycles | 2,096 cycles | `make test-mmul` |
| RSA-2048 CRT signatures per second, four partitions, blinding and verify on | at least 700 | 724.4 (32 signatures in 4,240,673 cycles; 721.4 after the first four completions), at commit ed38c79 | `make perf-sign` |
| Shares for weights 1:2:4:8 over 3 million cycles, on a mix of RSA-512 signatures and public exponentiations of 512 to 2,048 bits with exponents of 17, 64 and 128 bits (no job holds a core above 26,406 cycles, and an RSA-512 signature holds 46,666 over its two halves) | within 5% | 0.0684, 0.1348, 0.2674, 0.5294 (+2.55%, +1.12%, +0.29%, -0.74% of the weighted share), at commit ed38c79 | `make perf-fair` |
| The same with private jobs added to that mix, one kind in each test: RSA-2048 CRT signatures, ECDSA P-256 signatures, private 512-bit Miller-Rabin rounds | within 5% | missed with signatures. RSA-2048: 0.0530, 0.1629, 0.3005, 0.4835 (-20.46%, +22.19%, +12.70%, -9.34% of the weighted share). P-256: 0.1060, 0.2252, 0.2622, 0.4066 (+58.95%, +68.90%, -1.68%, -23.76%). Miller-Rabin rounds met: 0.0697, 0.1338, 0.2689, 0.5277 (+4.54%, +0.32%, +0.83%, -1.06%). At commit ed38c79 | `make perf-fair-private` (`perf-fair-private-rsa2048`, `-p256`, `-rounds`) |
| Shares for weights 1:2:4:8 over 3 million cycles with the weight-8 partition's ring holding only 512-bit public exponentiations with exponents of 2 to 11 bits (charged 5,099 to 6,331 cycles, refunded at least 2,239), beside 512-bit exponentiations of 2 to 159 bits, shares from `BUSY` | within 5% | 0.0669, 0.1333, 0.2666, 0.5333 (+0.32%, -0.06%, -0.03%, -0.01%), at commit ed38c79. The design of commit fbf7df5 gave 0.0713, 0.1425, 0.2850, 0.5012 (+6.99%, +6.89%, +6.86%, -6.03%) | `make perf-fair-public` |
| Light-load job start after the first core frees | at most 200 cycles | every one of 72 light-load jobs of `perf-fair` within the bound, the latest 8 cycles after the first core freed; behind a partition whose backlog is fetched through its ring (`light_fetch_*`), 6 to 8 cycles on the minimum build and 4 to 6 on the default build; beside a partition that runs a key generation alone (`light_generation`), 3 to 8 cycles on the minimum build and 3 to 5 on the default build; all at commit ed38c79 | `make perf-fair`, `make test-top` |
| Victim results and share with a flooding partition | results and share unchanged | victim results identical with and without the flood (448 checks); victim share 0.4756 of 0.5 (-4.87%), within the test's tolerance of 5%, at commit ed38c79 | `make perf-flood` |
| Private RSA operations of one size take equal core-busy cycles, equal to the cost function | at least 50 keys and messages | equal over 50 keys at 512 bits, with e = 3, 2^32 - 5 and 65537 in turn (first half 20,363, second half 26,303, import 113,223) | `make test-core` |
| The same at 2,048 and 4,096 bits | at least 50 keys and messages | equal over 50 keys at 2,048 bits and 50 at 4,096 bits, with e = 3, 2^32 - 5 and 65537 in turn, each key with its own import and CRT signature, every signature equal to Python's and every key record to the model (import 1,412,903, first half 234,968, second half 278,609 at 2,048 bits; 8,952,143, 1,486,772 and 1,649,313 at 4,096 bits), at commit ed38c79. Private Miller-Rabin rounds equal to the cost function over the rounds of `make test-core-full`, at commit ed38c79 | `make test-core-keys-full`, `make test-core-full` |
| Private ECC operations of a curve take equal core-busy cycles, equal to the cost function | at least 50 keys and messages | 423 of 423 jobs passed, sign and ECDH (X25519) equal over 50 to 54 keys and messages on every curve, imports of P-384 and P-521 equal to the cost function, at commit ed38c79 | `make test-core-ecc-full` |
| Inversions of one size on the divstep engine take equal cycles, equal to the cost function | none (our own check of constant time, over 50 random inputs at 1,024 and 2,048 bits) | equal over 50 inputs at each size (12,488 and 37,410 cycles, as the closed form of the key generation notes gives, section Cycle counts), every result equal to Python's `pow`, at commit ed38c79 | `make test-divstep-long` |
| Line and branch coverage of the RTL, every cover point of the test plan hit | at least 90% each, every point hit | 97.7% of lines (2,571/2,632), 98.6% of branches (1,738/1,762), 52 of 52 cover points, at commits bdf8099 and b9ac732 | `make coverage` |
| Each job's charge equals the cycles it held cores | exact | exact on every completion of the top-level set, and BUSY equals CHARGED at quiet points | `make test-top` |
| Default build (four cores) at 96 MHz, slow corner, SRAM macros | meets 96 MHz | meets with 0.5 ns of setup margin and 0.02 ns beyond it at high effort (synthesis estimate of the layout), 1,204,816 cells, 129,476 registers, 22.6 mm², at commits ed38c79 and bafdf31. At commit bafdf31 the latest paths run inside a core's multiplier into its quotient unit (0.020 to 0.046 ns) and from a core's operand RAM macro to the RSA sequencer's digit register (0.049 ns), and no path of the scheduler is among the 16 latest | `make synth` |
| Multiplier alone at 96 MHz, slow corner | meets 96 MHz | meets, 0.35 ns slack (synthesis estimate), 124,140 cells, at commit f76c540, the same at commit 5a098c0 | `make synth-mmul` |
| Scheduler alone at 96 MHz, slow corner, SRAM macros | meets 96 MHz | meets with 0.5 ns of setup margin and 0.23 ns beyond it (synthesis estimate), the latest path from the frame phase input to the deficit registers; 51,986 cells, 5,845 registers, at commit ed38c79, the same at commit 5a098c0 | `make synth-sched SYNTH_MARGIN=0.5` |
| Key store alone at 96 MHz, slow corner, SRAM macros | meets 96 MHz | meets 96 MHz but misses the 0.5 ns margin by 0.06 ns (estimate of the layout) on the port-to-port path from `job_zero_req_i` to `job_zero_ready_o`, whose delays the unit's own constraints set; 127,742 cells, 10,470 registers, at commit 3a344be, the same at commit 5a098c0 | `make synth-keystore SYNTH_MARGIN=0.5` |
| Queue manager alone at 96 MHz, slow corner, SRAM macros | meets 96 MHz | meets with 0.5 ns of setup margin and 0.08 ns beyond it (synthesis estimate), 106,486 cells, 14,023 registers, at commit bdd5482, the same at commit 5a098c0 | `make synth-qmgr SYNTH_MARGIN=0.5` |
| Scheduler service bound | proved | proved by induction at 2 cores, 3 partitions, with the hand-over of key-generation requests and their sub-jobs; so are the light-load rule's holds (a newly backlogged partition holds no core and no CRT entry, and no arrival marks a partition with a key generation in progress) and the deficit rules (every deficit against a model of the step, the idle cap, the charge and the refund unless absorbed, the absorption of refunds, and the bound of a deficit by its quantum and the charges in flight at the last step), at commit ed38c79 | `make formal-sched` |
| Queue manager exactly-once, key store ownership and record claims | proved | queue manager exactly-once per job table entry and per partition and its write burst length proved by induction at 2 partitions and 4 windows, its read burst, hold and reset rules by PDR, window and write order by induction at 4 windows with one partition active (`make formal-qmgr-window`); key store ownership, record claims and non-overlapping records by induction, zeroization bounded to depth 40 | `make formal` |
| Queue manager completes every accepted descriptor within a bound | proved | not proved: stated stage by stage as 48,771 cycles plus twice the job's run time on the cores, at 2 partitions, 4 windows, a quota of two and the 2,048-bit build with neighbours answering within 2 cycles; the fetch, validation, staging, hand-off, zeroization and writer stages' bounds are proved by induction, the read side's induction does not close in one query, and the writer's bound, the wait for the partition's other job and the total are sums of stage bounds (Test plan, section Completion bound of the queue manager) | `make formal-qmgr-completion` |
| RSA-512 key generation, two-core build, fixed seed | | 443,451 cycles, of which a sub-job was out for 433,340 (433,136 on cores), 25 candidates drawn, at commit ed38c79 | `make test-top-small-kg_rsa_e65537` |
| RSA-2048 and RSA-4096 key generation from chosen entropy, default build | | 3,782,771 and 20,838,109 cycles, 8 candidates each, at commit ed38c79 | `make test-top-keygen-long` |
| A second partition's P-256 generation during an RSA generation | first sub-job within the light-load bound | dispatched 5 cycles after a core freed (RSA-512 beside it); beside RSA-2048, 5,893 cycles after its request, before the latest cycle at which its sub-job can be ready (40,000 cycles after the request), which the test counts as within the bound; 159 cycles after its request reached the scheduler beside RSA-4096; all at commit ed38c79 | `make test-top` (`kg_light_load`), `make test-top-keygen-long` (`kg_light_load_long`, `kg_light_load_rsa4096_long`) |
| Layout build (one core, two partitions, 4,096-bit operands), laid out whole | every net routed, no router DRC, no negative slack at slow and fast corners, separate minimum and maximum delays on all ports, 96 MHz | met at commit 83d0e80 (RTL of ed38c79): 681,655 cells and 11 SRAM macros on a 4.78 mm die, all 682,172 nets routed and every pin joined, 0 router DRC, every supply pin on its net, power grid connected, 96 MHz, no constraint check warning, slow corner setup +0.268 ns and hold +0.552 ns, fast corner setup +2.817 ns and hold +0.310 ns; port slacks less the distance from the reference pins to the register ends +0.170 ns (slow setup), +0.454 ns (slow hold), +2.649 ns (fast setup) and +0.172 ns (fast hold); the layout of `make -j4 pnr` at commit bafdf31 gave the same cell, net, DRC, grid, corner slack and clock tree figures, before its summary had the other lines | `make pnr` (`pnr-layout`) |
| Routed layout netlist equal to the RTL of the same design | proved | proved in two steps on the layout of commit 83d0e80: routed against synthesized, register by register (31 s), and synthesized against RTL with unknown RTL values as don't-care (1,186 s) | `make pnr` (`pnr-equiv`) |
| Synthesized and routed layout netlists run a top-level test | passes | passes on both netlists of commit 83d0e80 (27 checks each) | `make pnr` (`pnr-gate`) |
| Every control output known after reset from unknown values | known | 15 of the 17 control outputs unknown before reset with every input at zero, then all 17 known in every one of 5,001 checks, and the 19 data outputs of `dv/gate/data_outputs.txt` known while qualified, on the synthesized and the routed netlist of commit 83d0e80 | `make pnr` (`pnr-reset-check`) |
| Key store split into units proved equal to its single-module form | proved | proved sequentially, registers free, at the default build, for the split of commit ff9e4d6 against commit 527d1a5, in 716 s of proof and 13 minutes in all at 3.2 GB, run at commit 4f3edba. The claim-cycle change of commit 3a344be (review case L21), made after the split and kept since, is covered by the key store's tests and proofs and not by this check | `make equiv-keystore-split` | proved, at commit 4f3edba, for the split of commit ff9e4d6 against commit 527d1a5; the later claim-cycle change (review case L21) is covered by tests and proofs | 754 s |

Core-busy cycles of the ECC operations at the default build, scrub included. P-256 and X25519
are measured by `make test-core-ecc`, P-384 and P-521 by `make test-core-ecc-full`.

| Curve | ECDSA sign | ECDH or X25519 | Import | ECDSA verify (z nonzero joint digits) |
| --- | --- | --- | --- | --- |
| P-256 | 890,124 | 868,628 | 868,978 | 333,202 + 1,484 z |
| P-384 | 1,752,968 | 1,706,638 | 1,707,107 | 704,960 + 2,070 z |
| P-521 | 3,314,999 | 3,219,027 | 3,219,659 | 1,402,389 + 2,960 z |
| X25519 | | 212,639 | 212,911 | |

The RSA operation costs and the key generation notes give the other costs. An RSA-2048 CRT
signature holds cores for 513,577 cycles (`make test-core-keys-full`), a 512-bit Miller-Rabin
round for 60,968 (`make test-core`), and a 2,048-bit inversion on the divstep engine takes 37,410
cycles (`make test-divstep`).

## Release runs

Every release run below was made on commit ed38c79, the design with the deficit rules of the
design review's cases L27 and L28, except the synthesis and layout runs. `make synth` and `make
-j4 pnr` were run at commit bafdf31, `make pnr` and `make pnr-gds` at commit 83d0e80 with the
checks of cases L29 to L31, and the unit syntheses at commit 5a098c0. These commits change make
targets, checks and the reset testbench, not the RTL, and later commits change the gate checks'
result patterns (which the logs of 83d0e80 meet) and documents only. Wall times are those of runs
that shared eight processors with each other.

| Target | Result | Wall time |
| --- | --- | --- |
| `make perf-sign` | passed, 724.4 signatures a second | 415 s |
| `make perf-fair` | passed, every share within 5%, 72 light-load jobs within the bound | 331 s |
| `make perf-fair-public` | passed, every share within 0.4% of its weight's share | 258 s |
| `make perf-fair-private` | failed as listed (Known issues): the RSA-2048 and P-256 mixes miss 5%, the Miller-Rabin mix meets it | 895 s |
| `make test-core-full` | passed, 3,938 checks | 1,012 s |
| `make test-core-keys-full` | passed, 50 keys at each of 2,048 and 4,096 bits with e = 3, 2^32 - 5 and 65537 in turn, 47,700 checks | 1,765 s |
| `make test-core-ecc-full` | passed, 423 of 423 jobs | 1,974 s |
| `make test-divstep-long` | passed, 101 checks | 1 s |
| `make test-top-keygen-long` | passed, 7 tests | 3,279 s |
| `make test-top-keygen-full` | passed, 13 tests and the model's checks | 566 s |
| `make test-top-ecc-full` | passed, 19 tests on P-256, P-384, P-521 and X25519 and the model's checks | 2,955 s |
| `make test-top-full` | passed, 86 simulator tests (`part_reset_pair_sweep` on the two-core, one-core and default builds among them) and the 21 tests of the top level's Verilator coverage set | 3,160 s |
| `make test-top-sweep` | passed, 85 tests (17 on each of the min, layout, two_pe, half_bits and default builds) | 3,114 s |
| `make coverage`, `make formal`, `make mutants` | passed in the `.ci/run` of commit b9ac732, whose RTL is that of ed38c79: 97.7% of lines, 98.6% of branches, 52 of 52 cover points; 13 proof tasks; 54 mutant rows, 52 killed, 1 proved equal, 1 waived | 3 s, 923 s and 351 s on eight processors |
| `make synth` | passed at high effort, 96 MHz met with the 0.5 ns margin and 0.02 ns beyond it, 1,204,816 cells, at commit bafdf31 from a clean clone; its log also passes the stricter synthesis check of commit 83d0e80 | 1,384 s |
| `make synth-sched SYNTH_MARGIN=0.5` | passed, 0.23 ns beyond the margin, at commit 5a098c0 | under a minute |
| `make synth-mmul`, `synth-qmgr SYNTH_MARGIN=0.5`, `synth-keygen`, `synth-divstep`, `synth-eccseq` | passed at commit 5a098c0 (0.35 ns to spare, 0.08 ns beyond the margin, then 0.22, 0.05 and 0.02 ns to spare) | under a minute each |
| `make synth-keystore SYNTH_MARGIN=0.5` | failed as listed (Known issues), the 0.5 ns margin missed by 0.06 ns, at commit 5a098c0 | under a minute |
| `make pnr` | passed at commit 83d0e80 from a clean clone: the layout met (Measured results), the routed netlist was proved equal to the RTL, and the gate test and the reset check passed on the synthesized and the routed netlist. `make -j4 pnr` at commit bafdf31, before the checks of design review case L31 were added, passed from another clean clone with the same layout | 3,004 s; 3,159 s for `make -j4 pnr` |
| `make pnr-gds` | GDS written, on the layout of commit 83d0e80 | 305 s |
| `make pnr-drc` | not run (Known issues) | |
| `make equiv-keystore-split` | proved, at commit 4f3edba, for the split of commit ff9e4d6 against commit 527d1a5; the later claim-cycle change (review case L21) is covered by tests and proofs | 754 s |

## Known issues

- This commit is a release candidate. Every release run of its design passed (Release runs),
  except `make perf-fair-private` and `make synth-keystore SYNTH_MARGIN=0.5`, which fail as listed
  below, and `make pnr-drc`, which has not run.
- `make synth` meets 96 MHz with 0.5 ns of setup margin and 0.02 ns beyond it (commits ed38c79 and bafdf31)
  only at high effort. At the default effort the design of commit b11b3a0 missed the margin by
  0.41 ns, so 0.09 ns of it was left, on paths from the cores' operand RAM macros to the RSA sequencer's
  exponent scan and digit registers and on the validator's window check. The estimate moves by
  up to 0.4 ns between changes and by up to 0.8 ns between a unit alone and the whole design, so
  the margin is thin.
- `make synth-keystore SYNTH_MARGIN=0.5` fails, because it misses the 0.5 ns margin by 0.06 ns
  (commits 3a344be and 5a098c0), on the path from `job_zero_req_i` to `job_zero_ready_o`, whose port delays the unit's own
  constraints assume. In the layout and the full synthesis that path meets its margin.
- The layout repairs setup to 0.25 ns and hold to 0.3 ns, and repairs once more after detailed
  routing on extracted wires (`pnr/config.mk`). The hold margin cost 61,097 hold buffers in the
  layout of commit 83d0e80. It was chosen because a margin of 0.2 ns, before the repair on
  extracted wires existed, left a fast-corner hold miss of 0.10 ns. A smaller margin with that
  repair has not been tried.
- The port delays are given against two clock pins of the engine's own tree (`syn/srg_top.sdc`),
  one for the early end of the tree and one for the late end. In the layout of commit 83d0e80 the
  registers' clock arrives between 1.488 and 1.595 ns at the slow corner and between 0.740 and
  0.860 ns at the fast corner. The pin meant for the early end arrives at 1.586 and 0.811 ns and
  the pin meant for the late end at 1.541 and 0.763 ns, so both lie inside the registers' range
  and the early one is the later of the two. The port checks against the pins are therefore up to
  0.17 ns optimistic. The layout's summary gives every port slack also less the distance from its
  pin to the registers' end that the check stands for, and `make pnr` fails when that is negative.
  It is +0.170 ns at the slow corner for setup and +0.172 ns at the fast corner for hold (Measured
  results). The reference pins stand for the bus fabric's registers, so they are compared with
  the ends of our registers, not of the macros.
- `make pnr-drc` has not run to its end on any layout of the full design, so the layout is checked
  for DRC by the router alone. The deck's deep mode spends most of its time in the flat top cell,
  so its threads gain little. A run of the rule tables on the layout of commit b11b3a0 read the
  GDS and its 303 layers in about 18 minutes and was still deriving layers after 46 minutes, at
  15 GB and before its first rule, when it was stopped because the design changed. Runs of both
  parts of the deck on a 400 um window of that layout (1/97 of its cells, with its hierarchy)
  took 196 s for the tables and 770 s for the extra rules on one thread. Scaled to the whole die,
  that is about 6 to 7 hours for the tables and over a day for the extra rules, more than the
  layout's release runs can give it. The deck's tiled mode is not used: on the window it lost rule
  NW.b1 and split markers at tile edges, and on a small block it reported false pSD.d markers.
  LVS has not been run, because the flow has no LVS step for this PDK and the SRAM macros have no
  netlists.
- CI misses its aim of half an hour on eight processors and the 75 minutes on two. The `.ci/run`
  of commit b9ac732 on a clean clone with an empty `HOME`, on eight processors that ran nothing
  else, passed in 2,060 s of wall time and 15,523 s of processor time (`make test` 2,051 s, `make
  formal` 923 s, `make lint` 480 s, `make mutants` 351 s). The same suite of commit bdf8099 took
  1,030 s and 7,584 s on the eight processors of another machine, and the suite has not changed
  since, which points to the machine. It has not been run pinned to two processors at this
  commit. The last such run, of commit 419619d (`taskset -c 0,1`, processors that ran nothing
  else), passed in 5,283 s of wall time and 10,498 s of processor time, about an hour and a half,
  and the suite's processor time of 7,600 to 15,500 s needs over an hour on two processors by
  itself.
- `kg_light_load_long` (`make test-top-keygen-long`) counts a dispatch within 40,000 cycles of the
  P-256 request as within the light-load bound, because its sub-job can be ready no later than
  that, and does not observe the cycle it was ready. Beside RSA-2048 the sub-job was dispatched
  5,893 cycles after its request, so the bound itself was not measured there.
- `test-top-small-fair_rounds`, the fairness run with a private 512-bit Miller-Rabin round in
  place of each RSA-2,048 job, fails: the partition of weight 1 gets 5.97% less than its share
  (commit ed38c79), because one such round (60,968 core cycles) is more than 5% of that share. It
  runs in `make test` as a known failure. `perf-fair`'s mix has no Miller-Rabin round.
- `test-sched-fair-staged`, the scheduler testbench's fairness run at weights 1, 2, 4 and 8 with the
  weight-8 partition's jobs handed over one at a time, 10 cycles after each of its dispatches,
  fails: over 2 million cycles that partition gets 0.361 of the core cycles against its share of
  0.533 (32.4% less), and the others 0.092, 0.183 and 0.365 (about 37% more), at commit ed38c79. It runs in `make
  test` as a known failure. The quantum step counts a partition as waiting only while a job of it
  is at the head of its queue, so a partition whose next job is still being staged misses it.
  `perf-fair`, whose partitions keep their rings full through the queue manager, meets 5%, and the
  testbench's `fairness` keeps every queue filled (Design review, case L26). The flooding run's
  victim, whose jobs are staged the same way, gets 0.4756 of the cores beside an equal flooding
  partition (-4.87% against one half, `make perf-flood` at commit ed38c79), inside the test's 5%
  but closer to it than the 0.4894 of the design before the deficit change (commit 1b89572).
- The refunds of jobs that were in flight at a quantum step that found their partition in debt
  are added to the deficit whole (Design review, case L28). A backlogged partition is owed them,
  but a partition with no job at the head of its queue at that step keeps up to those refunds
  above what charging by use would leave it, until the next quantum step sets its deficit to the
  quantum or it holds nothing and the idle cap takes the excess. `perf-fair` and
  `perf-fair-public` meet 5% at commit ed38c79. No test measures the size of such an excess.
- No simulation test is built to reach the refund of a plain job in the cycle of a quantum step
  that finds its partition's deficit not negative, and the testbench has no cover of it, so only
  `make formal-sched` (`refund_absorbed_by_rule`, `next_deficit_by_rule`) is known to check that
  such a refund is absorbed. The proof runs at two cores and three partitions with fixed weights
  and base quantum. The only quantum change tested is `test_idle_weight`'s raise of a weight from
  1 to 8 after a refund and its return 20 cycles later, under the assertions `cap_lowers`,
  `idle_within_quantum` and `step_within_quantum`.
- `make perf-fair-private` fails at commit ed38c79, because with RSA-2048 or P-256 signatures in
  the mix the shares miss 5%. With RSA-2048 signatures the partition of weight 1 gets 20.46% less
  than its share and the partition of weight 2 22.19% more. With P-256 signatures the partitions
  of weights 1 and 2 get 58.95% and 68.90% more and the partition of weight 8 23.76% less. One
  signature holds cores for 513,577 or 890,124 core-cycles, while the whole share of the weight-1
  partition over the window is 800,000. With private 512-bit Miller-Rabin rounds beside the mix on
  four cores every share is within 5% (+4.54% at weight 1).
- Coverage is measured on the unit testbenches and the two-core top-level coverage set only. The
  top level's ECC, key-generation and performance tests and the other builds run on the
  simulator, which counts no coverage (Test plan, section Coverage).
- Verilator does not count an `if` or `case` arm that ends in `return`, so functions are written
  with one `return` at the end.
- The queue manager's window and write-order properties are proved with one partition active at a
  quota of one (`make formal-qmgr-window`).
- The queue manager's completion bound (48,771 cycles plus twice the job's run time) is not
  proved, because the read side's induction (`make formal-qmgr-read`) does not close, so `make
  formal-qmgr-completion` fails. The bound holds only at two partitions, a quota of two, no
  partition reset and a read memory that answers in address order within two cycles, which is a
  rule of the proof's environment and not of the AXI4 port. The writer's bound, the wait for the
  partition's other job and the total are sums of stage bounds, and the job table rules they rest
  on are read from the RTL (Test plan, section Completion bound of the queue manager).
- The stage bounds that rest on the stage environment's memory, key store or response rules have
  no concurrent twin in simulation, because the unit testbench's memory reorders read IDs and it
  runs more partitions.
- The scheduler's proofs run at two cores and three partitions with a model of the key generator,
  and rely on a key-generation request having no entropy words. The key store's zeroization proof
  is bounded to depth 40 with the frame phase left free.
- The queue manager's order proof is bounded to depth 26, which reaches a ring record's write
  burst but no job run on a core, and the key store's word model with traffic on every port is
  bounded to depth 24 (Test plan, section Limits of the proofs).
- The model predicts the keys of a generation only from chosen entropy (`kg_stream_*`,
  `kg_long_*`). Generations from random entropy are checked through their use, because which words
  reach the key-generation FIFO depends on the cores' buffers.
- The key generator stores no d, so the check d > 2^(n/2) of FIPS 186-5 (Appendix A.1.1) is not
  made. It accepts e at or below 2^16 (needed for e = 3), outside FIPS 186-5, as the specification
  states.
- The exchange of p and q makes the same record accesses either way, but its cycle count depends on
  the phase of the five-cycle frame at which it starts.
- The key generator's executor runs one step of one context at a time, the divsteps of a batch do
  not overlap the pass that applies them, and the divstep engine's working RAM (14,528 bits) is in
  flops. `DIV_EXACT` requires c < e.
- The witness of a key-generation Miller-Rabin round comes from at most 16 entropy words and does
  not cover all of [2, w - 2] (Exponentiation core).
- A Miller-Rabin round gives result code 0 for a candidate whose w - 1 is divisible by 2^65, as the
  specification states (Miller-Rabin limit).
- A 512-bit Miller-Rabin round costs 60,968 core-cycles (`make test-core`), so the fairness mix has
  no Miller-Rabin round.
- Staging is freed in placement order, so behind an RSA-4096 signature a partition's later jobs
  wait for room, and hold its fetch, once the region wraps round to the signature's 64 words.
- A job's key is not checked again at dispatch or at the core's first read, because a counted job
  always finds its record unwritten, which `srg_top` asserts in simulation.
- A `KEY_ZEROIZE` validated before its partition's reset still runs after it, with no completion,
  and holds its job entry until then, so the partition has one job fewer than its quota for that
  time (the specification, section Partition reset).
- The queue manager offers one waiting `KEY_ZEROIZE` a cycle, so a zeroization of a free record may
  wait one cycle for each other waiting zeroization.
- `FAULT`, the point alarm and a verify-after-sign failure are provoked only by forcing the ECC
  sequencer's compare flag or flipping one hand-over word (`ecc_fault`, `halt_on_alarm`,
  `verify_fault`, `verify_fault_halt`). No fault in the coordinate data or the cores' arithmetic is
  simulated, the model costs the `FAULT` end of ECDH and signatures only, and no test times an
  alarm clear to the cycle of a new cause.
- A partition reset stops a running job at the next step boundary of its sequencer, not at the
  next Montgomery product boundary that the specification asks for, because the sequencer takes
  an abort only between steps and keeps a key's blinding pair whole (review case L22). An abort
  can therefore wait for a half-size long multiplication, which the signing halves, imports and
  key preparation run (4,104 cycles at 4,096 bits, about twice a full-size product), and then for
  the held r^-1 R write (171 cycles at 4,096 bits). These counts follow from the cost functions
  (RSA operation costs).
- A job whose partition is reset while it runs raises no point alarm, even for a genuine point
  fault, and its result is dropped.
- A partition reset that stops an `RSA_IMPORT` or `ECC_IMPORT` leaves the key words it has already
  written in the record's slots. The record never becomes valid and the slots stay with the
  partition, so no job reads them, but they are cleared only by the next import, generation or
  `KEY_ZEROIZE` over those slots.
- The top-level light-load tests on the default build (`light_fetch_*`) do not show the fault of
  review case L23: on the design before its fix (commit 9b848b6) the light job started at most 166
  cycles after the first core freed, within the bound, with seven jobs of the busy partition
  fetched (`make test-top-default-light_fetch_0_150`). The minimum build's tests and the
  scheduler's four-core bench show it (`make test-sched`, `test_light_staged`, 1,556 cycles at
  commit 23895ab, which holds the test without the fix).
- `part_reset_pair` places every reset against the pair write-back it observes (318 to 366 cycles
  after a half's dispatch at 512 bits) and needs resets before, inside and after it, but runs at
  512 bits only. The held write's worst case at 4,096 bits (171 cycles) is computed from the cost
  functions, not simulated at the top level.
- `light_generation` reaches the case of review case L25, a light job handed over just before a
  generation's next round is dispatched, only because the test's bus answers without wait states
  and the hand-off follows the doorbell by a fixed delay. A change of one or two cycles in the
  executor or the hand-off path can move the hand-off out of that window, and the test then still
  passes without testing the case (its log prints where each hand-off fell).
- The ECC sequencer selects registers by the secret scalar bit, so RAM addresses follow the bits
  while the cycle count does not. Products and ALU operations never overlap, so a P-256 signature
  takes about 9.3 ms at 96 MHz.
- The import's consistency test runs without exponent blinding (its input is random and never
  released), and the cost of a failing import shows which check failed.
- Public jobs are charged an upper bound at dispatch and refunded the unused part at completion. A
  public Miller-Rabin round that exits early is refunded nearly all of its charge (`make
  test-core` prints each public job's cycles beside its charge).
- The scrub zeroes every core RAM word, 1,025 cycles at the default build, whatever the job size.
- The performance runs use the simulator, because Verilator's build of the default configuration
  takes longer than the runs. `make test-top-verilator` builds the two-core configuration only.
- Mutant M020 (a scheduler drop flag) survives its test and is waived on an argument from the reset
  protocol that no tool has checked. M036 survives too and is proved equal to the design by `make
  mutant-proof-M036` under the pass's own input rules.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, with one file list per build (`rtl/srg_top.f`) |
| `dv/` | unit and top-level testbenches, the C reference model, test inputs |
| `doc/` | the specification (`doc/interface.rst`), the review table, design notes, cost functions, test plan |
| `syn/` | timing constraints |
| `pnr/` | layout settings of the one-core build |
| `formal/` | formal proofs |
| `sw/include/` | the C register header for software |
| `lint/` | lint waivers with their reasons |
| `mutants/` | the mutant table and its scripts (deliberate test bugs) |
| `tools/` | everything that names the team's EDA tools |
