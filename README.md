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
- Partition reset from the management port: fetching stops, running jobs stop at the next
  Montgomery product boundary, cores are scrubbed, bursts in flight drain with `WSTRB` zero, and
  output slots are zeroed before they are free again.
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
- Key generation: one context per partition, trial division, Miller-Rabin sub-jobs on the cores,
  and a constant-time divstep engine for the CRT exponents and coefficient.
- Key store of 512 slots of 512 bits on a five-cycle frame, with per-slot ownership, zeroization
  checked by read-back, and owner changes that zeroize before the new owner takes effect.
- Entropy intake with a health-failure latch and per-core buffers; sticky alarm with global and
  per-partition causes.

The specification is `doc/interface.rst`, and the cost of every operation is in `doc/cost.rst`.
Design notes are in `doc/core.rst` and `doc/keygen.rst`, the test plan in `doc/test_plan.rst` and
the design review in `doc/design_review.rst`.

## Building and testing

`make ci` runs lint, the test suite, elaboration by synthesis and the mutants, as CI does
(`.ci/run` installs the packages it needs first: make, a C compiler, OpenSSL's headers and Python's
cryptography). The EDA tools and how the Makefile reaches them are described in `tools/README.rst`.
Longer runs are separate targets: `make test-core-full`, `make test-core-ecc-full`, `make
test-top-full`, `make test-top-ecc-full`, `make test-top-keygen-full`, `make test-top-sweep`,
`make perf-sign`, `make perf-fair`, `make perf-flood`, `make formal`, `make coverage`, `make
synth` and `make pnr`.

## Measured results

Every figure below names the make target that measured it.

| Figure | Target of the specification | Result | Measured by |
| --- | --- | --- | --- |
| 1,024-bit Montgomery product, 8 PEs | at most 170 cycles | 164 cycles | `make test-mmul` |
| 4,096-bit Montgomery product, 8 PEs | at most 2,300 cycles | 2,096 cycles | `make test-mmul` |
| RSA-2048 CRT signatures per second, four partitions, blinding and verify on | at least 700 | 724.4 (32 signatures in 4,240,678 cycles; 721.4 after the first four completions) | `make perf-sign` |
| Shares for weights 1:2:4:8 over 3 million cycles, mixed job sizes | within 5% | 0.0695, 0.1383, 0.2671, 0.5251 (+4.29%, +3.75%, +0.15%, -1.55% of the weighted share) | `make perf-fair` |
| Light-load job start after the first core frees | at most 200 cycles | every one of 71 light-load jobs within the bound, the latest 8 cycles after the first core freed | `make perf-fair` |
| Victim results and share with a flooding partition | identical, share within 5% | victim results identical with and without the flood; victim share 0.4849 of 0.5 (-3.02%) | `make perf-flood` |
| Private RSA operations of one size take equal core-busy cycles, equal to the cost function | over 50 keys | equal over 50 keys at 512 bits (first half 20,363, second half 26,303, import 113,223) | `make test-core` |
| The same at 2,048 and 4,096 bits | exact | Miller-Rabin, import and both halves equal to the cost table | `make test-core-full` |
| Private ECC operations of a curve take equal core-busy cycles, equal to the cost function | over 50 keys | equal over 50 keys and messages per operation on every curve | `make test-core-ecc-full` |
| Each job's charge equals the cycles it held cores | exact | exact on every completion of the top-level set, and BUSY equals CHARGED at quiet points | `make test-top` |
| Default build (four cores) at 96 MHz, slow corner, SRAM macros | meets 96 MHz | meets, 0.14 ns slack (synthesis estimate of the layout), 1,146k cells, 124k registers, 21.8 mm² | `make synth` |
| Multiplier alone at 96 MHz, slow corner | meets 96 MHz | meets, 0.35 ns slack (synthesis estimate), 124k cells | `make synth-mmul` |
| Scheduler service bound | proved | proved by induction at 2 cores, 3 partitions | `make formal-sched` |
| Queue manager exactly-once, key store ownership | proved | bounded to depth 24 (queue manager), ownership by induction; the zeroization proof is undecided | `make formal` |
| Layout build (one core, two partitions), laid out whole | every net routed, no router DRC, no negative slack at slow and fast corners | 555,124 cells and 11 SRAM macros on a 4.6 mm die, all 555,695 nets routed, 0 DRC, slow corner setup +0.107 ns and hold +0.175 ns, fast corner setup +2.710 ns and hold +0.120 ns | `make pnr` |

Core-busy cycles of the ECC operations at the default build, scrub included (`make
test-core-ecc` and `make test-core-ecc-full`):

| Curve | ECDSA sign | ECDH or X25519 | Import | ECDSA verify (z nonzero joint digits) |
| --- | --- | --- | --- | --- |
| P-256 | 890,124 | 868,628 | 868,946 | 333,202 + 1,484 z |
| P-384 | 1,752,968 | 1,706,638 | 1,707,054 | 704,960 + 2,070 z |
| P-521 | 3,314,999 | 3,219,027 | 3,219,571 | 1,402,389 + 2,960 z |
| X25519 | | 212,639 | 212,849 | |

Other costs are in `doc/cost.rst`: an RSA-2048 CRT signature holds cores for 513,577 cycles, a
512-bit Miller-Rabin round 60,968, and a 2,048-bit inversion on the divstep engine takes 37,410
cycles (`make test-divstep`).

## Known issues

- An RSA-512 key generation with e = 65537 on the fixed seed stops after its Miller-Rabin
  sub-jobs and never completes (`test-top-small-kg_rsa_e65537`, and `kg_part_reset` through it).
  Other generations complete but can be slow: one RSA-512 generation on the two-core build took
  24.6 million cycles while its sub-jobs held cores for 1.03 million, with gaps of millions of
  cycles and no sub-job. Neither is explained yet.
- The transaction-level model predicts only the statuses of key generation and checks each new key
  through its use (signatures verified with libcrypto against the returned public part), because
  the keys depend on the entropy words the key generator draws.
- A key generation, an import or a zeroization does not yet mark its record as being written, and
  only RSA-CRT, ECDSA sign, ECDH and X25519 jobs count as users of their record (review case K2).
  A zeroization or owner change waits for those jobs only, and the key store trusts a zero use
  count only after a 16-cycle window in which the validator must have reported its accept.
- The key generator forms d = e^-1 mod (p - 1)(q - 1), not mod lcm(p - 1, q - 1) as FIPS 186-5
  asks. Every such d satisfies e d = 1 mod lcm(p - 1, q - 1). It accepts e below 2^16 (needed for
  e = 3), which FIPS 186-5 does not allow.
- The key generator's executor runs one step of one context at a time, and a draw waits for
  entropy while it holds the executor. The divsteps of a batch do not overlap the pass that
  applies them, and the divstep engine's working RAM (14,528 bits) is in flops. `DIV_EXACT`
  requires c < e.
- The witness of a key-generation Miller-Rabin round comes from at most 16 entropy words and does
  not cover all of [2, w - 2] (`doc/core.rst`).
- A public `RSA_MR_ROUND` also reports 0 for a candidate whose w - 1 is divisible by 2^65,
  because public and private rounds share one charge in the cost unit.
- A 512-bit Miller-Rabin round costs 60,968 core-cycles (`make test-core`), above the 45,000 the
  plan assumed for the fairness mix.
- The `FAULT` status and the point alarm of ECC are never provoked by a test, because an output
  point off its curve needs a fault in the core. Their cost formulas are checked only on a copy of
  the word-level model that forces the check to fail, and the reference model charges them a full
  run.
- A job whose partition is reset while it runs raises no point alarm, even for a genuine point
  fault. Its result is dropped.
- An ECC import writes d and the public point at their exact lengths. The rest of each slot keeps
  its old contents, where the RSA import writes whole slots.
- The ECC sequencer selects registers by the secret scalar bit, so RAM addresses follow the bits
  while the cycle count does not. Products and ALU operations never overlap, so a P-256 signature
  takes about 9.3 ms at 96 MHz.
- The import's consistency test runs without exponent blinding (its input is random and never
  released), and the cost of a failing import shows which check failed.
- Public jobs are charged an upper bound of up to 1.6 times their use (refunded at completion).
- The scrub zeroes every core RAM word, 1,025 cycles at the default build, whatever the job size.
- The default build meets 96 MHz by the synthesis estimate with 0.14 ns to spare (`make synth`),
  measured before the key generator's host path (validation of the two requests and the fetch of
  e) was added. The validation path had 0.05 ns in an earlier run. The latest paths run from a core's operand RAM to the RSA sequencer's `zeros_q` and into the
  multiplier's quotient unit. The estimate moves by about 0.1 ns from one change of the RTL to
  the next, and the ECC sequencer alone has 0.03 ns (`make synth-eccseq`).
- The layout figures (`make pnr`) were measured before the key generator's host path was added,
  like the synthesis figure above.
- `make pnr-equiv` (the routed layout build against the RTL) was undecided after 2,040 s on the
  design before the ECC sequencer joined, and has not been run since, so no routed netlist is
  proved equal to the RTL. The synthesized layout netlist of that earlier design was proved
  equal, with unknown RTL values taken as don't-care. The GDS merge, KLayout DRC and LVS, the gate-level
  top test and the start-from-X reset check of the netlist have not been run. The macro pins are
  off the Metal2 grid, and 64 power stripes graze a macro supply pin without a via (no
  power-grid connectivity check was run).
- `make formal` fails, because the key store's zeroization proof is undecided. The queue
  manager's proofs are bounded (depth 24, and 10 for windows) and do not reach a record on the
  ring. The scheduler's bounded check of depth 20 after the sub-job changes did not finish.
- `make coverage` fails on branches: it measures 90.5% of lines and 88.0% of branches against
  90% (`doc/test_plan.rst`). The key generator (25.9% of lines, 27.9% of branches) is not run
  under Verilator, because there a top-level key generation takes hours and the key generator's
  testbench divides 8,192-bit numbers, which Verilator refuses. The core's RAM selection
  functions leave it at 81.9% of lines. The top level is measured on the two-core build with
  its RSA and host tests only, and the whole target takes longer than the half hour of CI.
- The performance runs use the simulator, because Verilator's build of the default configuration
  takes longer than the runs.
- On every build with eight partitions (the default, `half_bits` and `two_pe`) the staging
  assertion `a_room` of the queue manager fails for hundreds of cycles while partition 0 has 16
  P-256 verify jobs queued with a quota of 8 (`test-top-default-ecc_verify_p256` and the same test
  of the two other builds in `make test-top-sweep`). Every record and result of the test is still
  correct.
- `srg_qmgr_writer.sv`, `srg_sched.sv` and `srg_keygen_exec.sv` have more than 600 lines of logic
  and are not yet split.
- After a zeroization, a later zeroization refused for its range leaves a stale flag for one
  cycle, in which a lookup of the earlier record's header reports it busy.
- Mutants M020 (a scheduler drop flag) and M036 (a reset value in the divstep pass) survive their
  unit tests and are waived with their reasons in `mutants/waivers.tsv`. M041 (the ECC
  sequencer's bank tracking after a transfer into a result register) survives because no program
  makes such a transfer, and is listed in `mutants/known_survivors.tsv` until a proof or test
  covers it.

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
