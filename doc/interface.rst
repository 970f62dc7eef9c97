Sarangi-PKA interface specification
===================================

Sarangi-PKA is a public-key accelerator shared by up to eight tenant partitions. Each partition
submits 64-byte descriptors through a ring in host memory and receives 16-byte completion records
through a second ring. The block fetches descriptors, stages their operands on chip, schedules the
jobs on its exponentiation cores by weighted deficit, and writes results and completion records back
with its own AXI4 manager. A management processor configures the block through an APB4 port.

This document is the reference for the block's behaviour at its ports and registers. The reference
model and the top-level tests are written from it. Where it and the RTL disagree, this document
decides which is fixed.

Build parameters
----------------

One configuration struct (``srg_pkg::srg_cfg_t``) is given to ``srg_top`` as its parameter ``CFG``.

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Default
   * - ``num_cores``
     - 1 to 4
     - 4
   * - ``num_pe`` (processing elements per multiplier)
     - 2 to 8
     - 8
   * - ``num_partitions``
     - 2 to 8
     - 8
   * - ``max_operand_bits``
     - 2,048 or 4,096
     - 4,096
   * - ``num_key_slots``
     - 512
     - 512
   * - ``num_windows`` (AXI windows per partition)
     - 4
     - 4

The layout build (``SRG_LAYOUT_CFG``) has one core and two partitions, other fields as the default.
The ``BUILD`` register reports the parameters, so software can discover them.

Clock and reset
---------------

The block has one clock (``clk_i``, 96 MHz) and one active-low asynchronous reset (``rst_ni``),
released synchronously to ``clk_i`` by the integrator. There is no clock crossing inside the block.
Reset behaviour is given in `Resets`_.

Every input and output is taken to be registered on the far side, by logic on the same clock tree
as the block. The far side launches each input at most 3.0 ns after its clock edge and keeps it
for at least 0.2 ns after the edge, and it needs each output 3.0 ns before its capturing edge and
held until 0.2 ns after it. The constraints give these budgets against the tree's insertion delay
at the slow corner for setup and at the fast corner for hold.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 completer, management
   * - ``apb_paddr_i``
     - in
     - 12
     - byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     -
   * - ``apb_pstrb_i``
     - in
     - 4
     - write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 1
     -
   * - ``apb_prdata_o``
     - out
     - 32
     -
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite completer for the partition pages, 15-bit byte address (bits 14:12 select the
       partition), 32-bit data, ``*prot`` ignored, one read and one write outstanding
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 manager, 40-bit address, 64-bit data, 4-bit ID, INCR bursts of up to 16 beats,
       ``AxSIZE`` 3, ``AxCACHE`` 0b0011, ``AxPROT`` 0b010, no locked or exclusive access
   * - ``entropy_valid_i``, ``entropy_ready_o``
     - in, out
     - 1
     - entropy intake handshake
   * - ``entropy_data_i``
     - in
     - 64
     - random word, taken when valid and ready are both high
   * - ``entropy_health_fail_i``
     - in
     - 1
     - health-test failure of the source, latched while high for one cycle or more
   * - ``irq_o``
     - out
     - ``num_partitions``
     - one level interrupt per partition
   * - ``alarm_o``
     - out
     - 1
     - sticky alarm, high while any alarm cause is set

Host memory formats
-------------------

Host memory holds the two rings of every partition, the operand buffers and the result buffers. All
of it is reached through the AXI4 manager and must lie inside the partition's windows
(`Windows`_).

Big numbers are arrays of little-endian 64-bit words, least significant word first. An operand of
``b`` bits occupies ``ceil(b / 64)`` words. Bits above ``b`` in the last word must be zero for
moduli and keys. Operand and result addresses must be 8-byte aligned.

Descriptor
~~~~~~~~~~

A descriptor is eight 64-bit words (64 bytes). Its ring entry address is the ring base plus 64 times
the entry index. Fields marked reserved must be zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 16 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``opcode``
     - operation (`Opcodes`_)
   * - 0
     - 15:8
     - ``flags``
     - bit 8 ``PUBLIC``, bits 15:9 reserved
   * - 0
     - 23:16
     - ``curve``
     - curve of an ECC operation, zero for RSA
   * - 0
     - 31:24
     - reserved
     -
   * - 0
     - 47:32
     - ``size_bits``
     - operand size in bits (modulus size for RSA)
   * - 0
     - 56:48
     - ``key_slot``
     - first slot of the key record, 0 to 511
   * - 0
     - 63:57
     - reserved
     -
   * - 1
     - 31:0
     - ``tag``
     - returned unchanged in the completion record
   * - 1
     - 47:32
     - ``exp_bits``
     - exponent length in bits (``RSA_MODEXP`` only, otherwise zero)
   * - 1
     - 63:48
     - reserved
     -
   * - 2, 3, 4
     - 39:0
     - ``src0``, ``src1``, ``src2``
     - operand addresses, bits 63:40 reserved; zero where the operation has no such operand
   * - 5, 6
     - 39:0
     - ``dst0``, ``dst1``
     - result addresses, bits 63:40 reserved; zero where unused
   * - 7
     - 63:0
     - reserved
     -

Completion record
~~~~~~~~~~~~~~~~~

A completion record is two 64-bit words (16 bytes), written with one burst at the completion ring's
tail entry (ring base plus 16 times the index).

.. list-table::
   :header-rows: 1
   :widths: 10 14 16 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - ``tag``
     - the descriptor's tag
   * - 0
     - 39:32
     - ``status``
     - `Status codes`_
   * - 0
     - 47:40
     - ``opcode``
     - the descriptor's opcode byte
   * - 0
     - 55:48
     - ``result``
     - result code: 1 for a probable prime (``RSA_MR_ROUND``) or a valid signature
       (``ECDSA_VERIFY``), otherwise 0
   * - 0
     - 63:56
     - reserved, zero
     -
   * - 1
     - 47:0
     - ``charged``
     - core-cycles charged to the partition for this job (`Charging`_)
   * - 1
     - 63:48
     - reserved, zero
     -

Opcodes
~~~~~~~

Sizes: ``n`` is ``size_bits``. An RSA size must be a multiple of 64 from 512 to
``max_operand_bits``. A result buffer receives exactly the words listed, and nothing is written to
it unless the status is ``OK``.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Operands and result
   * - 0x01
     - ``RSA_MODEXP``
     - ``src0`` base (``n`` bits, any value below 2^n), ``src1`` exponent (``exp_bits``, 2 to
       ``n``), ``src2`` odd modulus (``n`` bits, top bit not required). ``dst0`` receives
       base^exponent mod modulus (``n`` bits). Requires ``PUBLIC``.
   * - 0x02
     - ``RSA_MR_ROUND``
     - ``src0`` odd candidate ``w`` of exactly ``n`` bits (a shorter one completes with
       ``OUT_OF_RANGE``), ``src1`` witness ``a`` with 1 < a < w - 1. One Miller-Rabin round. No result buffer; the result code is 1 when the round
       passes. A candidate whose w - 1 is divisible by 2^65 always gets result code 0
       (`Miller-Rabin limit`_). With ``PUBLIC`` the round may stop as soon as the outcome is
       known.
   * - 0x03
     - ``RSA_CRT_SIGN``
     - ``key_slot`` an RSA record of size ``n``, ``src0`` message ``x`` (``n`` bits). ``dst0``
       receives x^d mod N, computed by CRT with exponent and message blinding and checked by
       verify-after-sign. A message at or above N completes with ``OUT_OF_RANGE``.
   * - 0x04
     - ``RSA_IMPORT``
     - ``key_slot`` first slot of the record to write, ``src0`` the key blob: p, q, dp, dq, qinv
       (ceil(n / 128) words each, ``n/2`` bits) and e (one word), back to back, 5 ceil(n / 128) + 1
       words (161 at 4,096 bits). The core computes N = p q and prepares the record
       (`RSA key record`_). d is not imported, and the record's d field is written as zero.
   * - 0x05
     - ``RSA_KEYGEN``
     - ``key_slot`` first slot of the record to write, ``size_bits`` the modulus size, ``src0`` e
       (one word, odd, 3 <= e < 2^32). ``dst0`` receives N (``n`` bits). Every slot of the record
       must be owned by the partition, as for ``RSA_IMPORT``. The record is generated and prepared
       on chip (`Key generation`_), and its d field is written as zero. An e at or below 2^16
       gives a key outside FIPS 186-5.
   * - 0x10
     - ``ECDSA_SIGN``
     - ``key_slot`` an ECC record of ``curve`` (P-256, P-384 or P-521), ``src0`` the hash value
       e (`ECC operations`_). ``dst0`` receives r and ``dst1`` receives s. When r or s is zero
       the job completes with ``RETRY`` and writes nothing.
   * - 0x11
     - ``ECDSA_VERIFY``
     - ``curve`` (P-256, P-384 or P-521), ``src0`` the hash value e, ``src1`` the public key Q (x
       then y), ``src2`` the signature (r then s). No result buffer. A valid signature completes
       with ``OK`` and result code 1, any invalid one with ``SIG_INVALID`` and result code 0.
       Public: charged an upper bound and refunded.
   * - 0x12
     - ``ECDH``
     - ``key_slot`` an ECC record of ``curve`` (P-256, P-384 or P-521), ``src0`` the peer's
       point (x then y). ``dst0`` receives the x coordinate of d times the peer's point.
   * - 0x13
     - ``X25519``
     - ``key_slot`` an X25519 record, ``curve`` X25519, ``src0`` the peer's u coordinate (four
       words). ``dst0`` receives the shared u coordinate (four words). An all-zero result
       completes with ``POINT_INVALID`` and writes nothing.
   * - 0x14
     - ``ECC_KEYGEN``
     - ``key_slot`` first slot of the record to write, ``curve`` (any of the four). ``dst0``
       receives the public key, x then y (2w words), or u for X25519 (four words). Every slot of
       the record must be owned by the partition. The private scalar is drawn on chip (`Key
       generation`_).
   * - 0x15
     - ``ECC_IMPORT``
     - ``key_slot`` first slot of the record to write, ``curve``, ``src0`` the private scalar d
       (1 <= d < n for the P curves, 32 bytes for X25519). The core computes the public key and
       writes the record (`ECC key record`_). A P-curve scalar outside [1, n - 1] completes with
       ``KEY_INVALID``.
   * - 0x20
     - ``KEY_ZEROIZE``
     - ``key_slot`` first slot of a record owned by the partition. Every slot of the record is
       written to zero and read back, and the record's valid bit is cleared. No core is used.

Curves (``curve`` field): 0x01 P-256, 0x02 P-384, 0x03 P-521, 0x04 X25519. An ECC operand of a
curve of ``b`` bits occupies ``ceil(b / 64)`` words, and a point is its x coordinate followed by its
y coordinate.

Any other opcode completes with ``BAD_OPCODE``.

Miller-Rabin limit
^^^^^^^^^^^^^^^^^^

Let w - 1 = 2^s d with d odd. A round compares its value with 1 and with w - 1 only during the last
64 squarings of a^(w-1), and takes the bits of w - 1 above them by a fixed window. Public and
private rounds run this one schedule and are charged one cost per size ("RSA operation costs",
section RSA_MR_ROUND). A candidate with s above 64 is therefore never seen to pass, and its round
gets result code 0 even when w is prime, with or without ``PUBLIC``. Among random odd candidates
this happens with probability 2^-64. A host that must test a candidate of the form 2^s d + 1 with s
above 64 has to use another method.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 64

   * - Code
     - Name
     - Pauses
     - Cause
   * - 0x00
     - ``OK``
     - no
     - success
   * - 0x01
     - ``UNSUPPORTED``
     - no
     - opcode of the first release that this build does not implement (none at present)
   * - 0x02
     - ``BAD_OPCODE``
     - yes
     - unknown opcode
   * - 0x03
     - ``BAD_FIELD``
     - yes
     - a reserved bit is set, an address is unaligned, ``PUBLIC`` is missing where required, or
       ``curve`` is not one the operation takes
   * - 0x04
     - ``BAD_SIZE``
     - yes
     - ``size_bits`` or ``exp_bits`` outside its range, or a key of another size
   * - 0x05
     - ``KEY_SLOT``
     - yes
     - key slot beyond the store, a slot of the record not owned by the partition, no valid record
       of the right type, the record is being zeroized or reassigned, or an import or generation
       would write a slot of another record (`Record state and users`_)
   * - 0x06
     - ``WINDOW``
     - yes
     - a burst of the job would leave the partition's windows
   * - 0x07
     - ``READ_ERROR``
     - yes
     - SLVERR or DECERR on a descriptor or operand read
   * - 0x08
     - ``WRITE_ERROR``
     - yes
     - SLVERR or DECERR on a result write
   * - 0x09
     - ``OUT_OF_RANGE``
     - no
     - the message is at or above N, or a Miller-Rabin candidate is shorter than ``n`` bits
   * - 0x0A
     - ``ENTROPY``
     - no
     - the job needs entropy and the health latch is set
   * - 0x0B
     - ``KEY_INVALID``
     - no
     - an imported key failed validation
   * - 0x0C
     - ``VERIFY_FAIL``
     - no
     - verify-after-sign failed on a valid input; the result is withheld and the alarm is raised
   * - 0x0D
     - ``POINT_INVALID``
     - no
     - an ECC input point is off its curve, has a coordinate at or above p, or is the point at
       infinity, or an X25519 result is all zero; no alarm
   * - 0x0E
     - ``FAULT``
     - no
     - an output point of a secret-key ECC operation is off its curve, or a zeroization read-back
       failed; the result is withheld and the alarm is raised
   * - 0x0F
     - ``RETRY``
     - no
     - ``ECDSA_SIGN`` drew a nonce that gives r = 0 or s = 0; the host submits the job again
   * - 0x10
     - ``KEY_STATE``
     - no
     - an import or a key generation holds the key record (`Record state and users`_)
   * - 0x11
     - ``SIG_INVALID``
     - no
     - ``ECDSA_VERIFY`` found the signature invalid

The ``PUBLIC`` flag is ignored by operations that do not use it, and so are address fields an
operation does not use and the ``size_bits`` of ``KEY_ZEROIZE``. A nonzero ``exp_bits`` outside
``RSA_MODEXP`` gives ``BAD_SIZE`` and a nonzero ``curve`` on an RSA opcode gives ``BAD_FIELD``.

The ECC operations ignore ``size_bits`` and take their size from ``curve``. Validation checks
them as follows:

- ``curve`` must be P-256, P-384 or P-521 for ``ECDSA_SIGN``, ``ECDSA_VERIFY`` and ``ECDH``,
  X25519 for ``X25519``, and any of the four for ``ECC_IMPORT``. Zero or any other value gives
  ``BAD_FIELD``.
- ``ECDSA_SIGN``, ``ECDH`` and ``X25519`` need a valid record of the curve's type at
  ``key_slot``. A record of another type, RSA included, gives ``KEY_SLOT``.
- An import (``RSA_IMPORT`` or ``ECC_IMPORT``) needs every slot of the record it will write inside
  the store and owned by the partition, with no zeroization or owner change running on its first
  slot. Otherwise it completes with ``KEY_SLOT``. When another import or a generation holds the
  record, it completes with ``KEY_STATE``.
- Every buffer the operation reads or writes must be aligned and lie in a window, ``dst1`` of
  ``ECDSA_SIGN`` included.

The key-slot check comes before any check that depends on the record, so a partition never learns
the size or type of a record it does not own. A descriptor whose opcode is
unknown is checked for nothing else. When the descriptor itself cannot be read (window or read
error), its record carries tag 0 and opcode 0, because neither field can be trusted. Otherwise the checks run in the
order of the table and the first failing one gives the status. A job that fails a descriptor check
(codes 0x02 to 0x06), or whose descriptor or operand read fails, is accepted, uses no core, and
is charged zero.

Rings
-----

Each partition has one submission ring and one completion ring in host memory. Sizes are powers of
two from 2 to 4,096 entries, set as log2 in ``SQ_SIZE`` and ``CQ_SIZE``. The submission ring base
must be 64-byte aligned and the completion ring base 16-byte aligned. Ring base and size registers may
be changed only while the ring is disabled (``CTRL.ENABLE`` = 0). A write to them while it is
enabled answers SLVERR and has no effect.

Indices run from 0 to size - 1 and wrap. The host owns ``SQ_TAIL`` and ``CQ_HEAD``, the block owns
``SQ_HEAD`` and ``CQ_TAIL``. The submission ring is empty when head equals tail, so it holds at most
size - 1 descriptors. The completion ring is full when ``CQ_TAIL`` + 1 equals ``CQ_HEAD``.

- The host writes descriptors, then writes the new tail to ``SQ_TAIL`` (the doorbell).
- The block fetches descriptors in ring order. ``SQ_HEAD`` advances when a descriptor has been read
  and validated, so the host may reuse entries behind it. Its operands may still be read later.
  ``SQ_HEAD`` also advances past a descriptor whose read failed or that lies outside the windows,
  so fetching after ``RESUME`` goes on with the next entry.
- Jobs of one partition may complete out of order. Each completion record is written at
  ``CQ_TAIL``, then ``CQ_TAIL`` advances, then the completion interrupt status bit is set. Several
  records of one partition can be on the bus at once, at consecutive entries from ``CQ_TAIL``, and
  ``CQ_TAIL`` advances past each when its write has completed. A record is written only after every
  result write of its job has its write response.
- The block fetches a descriptor only when the partition has fewer jobs in flight than its quota
  and the completion ring has room for a record for every job in flight plus this one (records in
  the ring + jobs in flight + 2 <= ring size). A completion therefore never waits for ring space.
- A partition's descriptors are read and validated one at a time. The next one is fetched once
  the previous one has left validation, except that a job waiting for staging room holds the
  fetch until it is placed. An import or a generation that waits for its record's users (`Record
  state and users`_) does not hold it.
- Each partition has a staging region of 192 words of 64 bits in every build, used as a ring. A
  job's operands are placed back to back at the ring's tail, or at word 0 when they do not fit
  before the end of the region, and the words skipped at the end then count as used until the job
  is freed. A job that stages more than 192 words completes with ``BAD_SIZE``.
- A validated job whose operands do not fit in the free part of its partition's staging region
  waits until older jobs of the partition release theirs. Staging is freed in placement order.
  A job's staged words are freed when its result reaches the queue manager, or when it ends
  without a core. An ``RSA_KEYGEN`` copies e into its context when the context takes the request
  and frees its staged word in the same step, so a generation holds no staging while it runs.
- A partition's jobs are placed in the order they were validated, and while the first of them
  waits for room no later one is placed. An import or a generation whose record still has users
  is the exception. It joins this order only once the record's use count has reached zero, so
  jobs validated after it can be placed and run before it, and it is then placed ahead of any of
  them that still wait for room. The queue manager tests one waiting writer of each partition per
  cycle, in turn, so a writer joins at most nine cycles after the count has reached zero. The
  order between writers that join in the same cycles is free.
- A partition's jobs in flight are those fetched and not yet completed, plus the records waiting in
  its completion overflow FIFO (`Errors`_).

Windows
-------

Each partition has four AXI windows set by management. A window has a 40-bit base, a 40-bit
inclusive limit, a read permission and a write permission. A window with base above limit is empty.
A burst is allowed when every byte it touches lies in one window of the burst's partition that has
the matching permission. A burst that is not allowed is never issued, and its job completes with
``WINDOW`` and pauses the ring. Descriptor reads, operand
reads, result writes and completion record writes are all checked, so every beat the manager issues
lies in a window of the partition that owns it.

The rules below decide which job fails, and when:

- Each operand buffer and the result buffer of a job must lie whole in one window with the
  matching permission. Validation checks this before the job reaches a core. A job that fails the
  check completes with ``WINDOW``, is charged zero and pauses the ring. A buffer that spans two
  adjacent windows fails even though each of its bursts would be allowed. We keep the stricter rule
  because validation then compares each buffer once with each window, and a job that passes can
  fail later only if management changes a window while it runs.
- The check is repeated on every burst. A job whose window is changed by management while it runs
  completes with ``WINDOW`` and is charged the cycles it used.
- The completion ring is not checked against the windows when it is enabled. Each record write is
  checked on its own, and a record write that is not allowed is handled as a failed completion
  write (`Errors`_). The ring base and size are set on the partition page while the windows are set
  by management, at any time and in any order, so the write itself is the only point at which the
  check has a meaning. A ring that lies partly outside the windows therefore works until a record
  falls outside them.

Key store and key records
-------------------------

The key store has 512 slots of 512 bits. A key record occupies consecutive slots owned by one
partition, starting with a header slot. There is no path to read key words from the host.

Slot ownership is set by management through the ``KEY_OWNER`` registers. A slot has an owner
partition and an assigned bit. A key record is usable when every slot of it is assigned to the
requesting partition and its header marks it valid. Every access by a core carries the job's
partition and is refused (zero data, error) when the slot's owner differs. A refused core access
raises the alarm (cause ``OWNERSHIP``), because the validator has already checked the record.

When management changes the owner of an assigned slot or unassigns it, the slot's key becomes
unusable at once: the valid bit of every record touching the slot is cleared, new jobs naming the
record complete with ``KEY_SLOT``, and after the jobs already using the record have completed, the
slot is zeroized and read back. Only then does the new owner take effect and ``BUSY`` clear.

Record state and users
~~~~~~~~~~~~~~~~~~~~~~

Every record, named by its header slot, has a state and a count of the jobs that use it. The
state is valid, being written (held by an import or a key generation), being zeroized (by
``KEY_ZEROIZE`` or an owner change), or empty. The users are ``RSA_CRT_SIGN``, ``ECDSA_SIGN``,
``ECDH`` and ``X25519``. No other operation reads a key record.

The validator's lookup of the header slot is a claim that the key store grants or denies in one
cycle, together with the test of the record. The key store registers the request first, so the
claim happens in the cycle after the request and the answer reaches the validator two cycles after
it. The overlap test of a writer starts in the request's own cycle and ends in the claim's cycle.
Every rule below holds in the cycle of the claim:

- A user is granted on a valid record that no writer holds and no zeroization names, and is then
  counted. It stays counted until its completion record is written or sent to the overflow FIFO,
  whatever its status (``OUT_OF_RANGE``, ``RETRY``, ``VERIFY_FAIL``, ``FAULT``, and a staging
  ``READ_ERROR`` or ``WINDOW`` included).
- An import (``RSA_IMPORT``, ``ECC_IMPORT``) or a generation (``RSA_KEYGEN``, ``ECC_KEYGEN``) is
  granted on a record that no writer holds and no zeroization names, valid or not. From that
  cycle the record is being written and its valid bit is clear.
- ``KEY_ZEROIZE`` is granted on a valid record that no writer holds and no zeroization names. From
  that cycle the record is being zeroized and its valid bit is clear. An owner change marks the
  record three cycles after the key store takes the request, once it has found the record's
  header. A user granted in those three cycles is counted and waited for like any other. The
  record found is the one that holds the slot while it is valid, being written, being zeroized
  or still read by counted users, so an owner change also waits for the users of a record whose
  valid bit a ``KEY_ZEROIZE`` or a writer turned down after its claim has already cleared.

A job that is turned down after its claim (a key of another type or size, a slot of the range not
owned, a window) gives the claim back as it completes. The claims of a partition's jobs end when
its reset completes, because none of its jobs is left. The mark of a validated ``KEY_ZEROIZE`` is
the exception, because its request still runs (`Partition reset`_).

A writer waits for the count to reach zero before its first write. An import or a generation
waits in the queue manager before its operands are staged, so it holds no core, no staging space,
no validator and no fetch (`Rings`_), and a generation's context checks the count again before
its clear step. The zeroization engine waits for the count to reach zero and for any writer of
the record to end. Users counted before the claim therefore run to completion on the old key, and
no user is counted after it.

Records never overlap. The slots of a record run from its header through its length, and a
writer is granted only when none of the slots it will write belongs to another record that is
valid, being written or being zeroized. The record at the writer's own header, whatever its old
length, is not another record. While a writer holds a header whose old record was longer than the
new one, the record reaches over the old length until the new record is installed or the writer
ends, so the old record's users keep their slots. A writer whose range meets another record completes with
``KEY_SLOT`` at validation, pauses the ring like any ``KEY_SLOT``, uses no core, writes nothing and
raises no alarm. The test sees every record of the claim's cycle, the grant of the cycle before
included, so a writer and a job on a neighbouring record can never both be granted over one slot.
A record that ends in the cycle of the request can still turn the writer down. Because no two
records overlap, a writer never writes a slot that a counted user reads, and a ``KEY_ZEROIZE``
(which covers exactly its own record) or an owner change (which covers the one record that holds
its slot) never clears words of a second record. A host that wants to place a record over slots of
an old one zeroizes the old record first.

A record becomes valid only after its last write: an import when its completion with ``OK`` is
written, a generation when its context has installed the record and both the context and the
request have ended. Any writer that does not install the record leaves no valid record, a writer
turned down by the validator included.

A job naming a record completes, with no alarm, as follows. The checks run in this order.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Record at the job's validation
     - Status
   * - a slot of the record not owned by the partition
     - ``KEY_SLOT``
   * - being zeroized, or an owner change of one of its slots is waiting
     - ``KEY_SLOT``
   * - held by an import or a generation
     - ``KEY_STATE``
   * - a writer whose range meets another record that is valid, being written or being zeroized
     - ``KEY_SLOT``
   * - empty, or not of the job's type (users and ``KEY_ZEROIZE``)
     - ``KEY_SLOT``
   * - an RSA record of another size (``RSA_CRT_SIGN``)
     - ``BAD_SIZE``

RSA key record
~~~~~~~~~~~~~~

For a modulus of ``n`` bits, let ``H`` = ceil(n / 1024) slots (a half-size field) and
``F`` = n / 512 rounded up (a full-size field). Fields start on slot boundaries, in this order:

.. list-table::
   :header-rows: 1

   * - Field
     - Slots
     - Content
   * - header
     - 1
     - word 0: bits 7:0 type (1 = RSA), bits 23:8 ``n``, bits 63:32 ``e``; word 1: record
       length in slots; other words zero
   * - p, q
     - H each
     - the primes, each exactly ``n/2`` bits
   * - dp, dq, qinv
     - H each
     - CRT exponents and coefficient
   * - d
     - F
     - private exponent, zero in a record written by ``RSA_IMPORT``
   * - N
     - F
     - modulus, exactly ``n`` bits
   * - R^2 mod p, R^2 mod q
     - H each
     - Montgomery constants, R = 2^(n/2)
   * - p pair, q pair
     - 2 H each
     - blinding pairs (r^e, r^-1) in Montgomery form, updated by every signature

The record is 1 + 11 H + 2 F slots: 14 at 512 bits, 16 at 1,024, 31 at 2,048 and 61 at 4,096.

ECC key record
~~~~~~~~~~~~~~

An ECC record is a header slot (word 0: bits 7:0 type, 2 for P-256, 3 for P-384,
4 for P-521 and 5 for X25519, bits 23:8 the curve size in bits; word 1: record length in slots)
followed by the private scalar d and the public point (x then y back to back, or u for X25519),
each field starting on a slot boundary. The record is 3 slots for P-256 and X25519, 4 for P-384
and 6 for P-521. An import writes every word of the record, and the words of a slot after the
value of its field are zero, so no word of an earlier key stays in the slots. A key generation
writes the public point and the header the same way.

ECC operations
~~~~~~~~~~~~~~

The P curves are P-256, P-384 and P-521 of FIPS 186-5 (a = -3), and X25519 is the function of RFC
7748 over p = 2^255 - 19. Let ``L`` be the bit length of the group order n (256, 384 or 521) and
``w`` the words of one coordinate or scalar (4, 6, 9, and 4 for X25519). A point is x followed by
y, 2 w words. Operands are staged back to back in the order ``src0``, ``src1``, ``src2``.

- The hash value e of ``ECDSA_SIGN`` and ``ECDSA_VERIFY`` is w words, of which the engine takes the
  low L bits. The host truncates a longer hash to its leftmost L bits as in FIPS 186-5 before
  submitting it.
- Every input point of a P curve is checked: both coordinates below p and y^2 = x^3 - 3 x + b mod
  p. A point that fails, including the encoding (0, 0), completes the job with ``POINT_INVALID``
  and raises no alarm.
- The output point of every secret-key scalar multiplication (the nonce point of a signature, the
  shared point of ``ECDH``, the public key of an import) is checked the same way before anything is
  released. A point that fails completes the job with ``FAULT``, writes nothing and raises the
  alarm with cause ``POINT``.
- Secret scalars of the P curves are blinded as k + t n, where t is the 64-bit blinding word of
  the job's entropy, and the scalar multiplication runs over L + 64 bits with the same sequence of
  operations for every bit.

``ECDSA_SIGN`` takes entropy words 0 to w' - 1, with w' = ceil((L + 64) / 64), as one integer E
(word 0 least significant) masked to L + 64 bits, and uses the nonce k = E mod n. Word w' is the
blinding word. With R = k G, r = x(R) mod n and s = k^-1 (e + r d) mod n, where k^-1 is formed by
Fermat inversion. A nonce of zero counts as r = 0. When r or s is zero the job completes with
``RETRY`` at the full cost, so the cost does not depend on the nonce.

``ECDSA_VERIFY`` completes with ``SIG_INVALID`` when r or s lies outside [1, n - 1], when u1 G +
u2 Q is the point at infinity, or when its x coordinate mod n differs from r, with u1 = e s^-1 and
u2 = r s^-1 mod n. A public key that fails its point check completes with ``POINT_INVALID``.

``ECDH`` checks the peer's point and returns x of d P in w words.

``X25519`` ignores bit 255 of the peer's u and accepts values at or above p as RFC 7748 (section
5) requires. The scalar is clamped as in RFC 7748. The ladder starts from the projective point
(lambda u : lambda), where lambda = (V mod 2^254) OR 1 and V is the 256-bit integer of entropy
words 0 to 3, so the scalar is not blinded. The result is reduced below p. An all-zero result
completes with ``POINT_INVALID`` and writes nothing.

``ECC_IMPORT`` of a P curve checks 1 <= d < n, computes Q = d G with a blinded scalar, checks Q
and writes the record. An X25519 import stores the clamped scalar and its public u (the function
applied to u = 9). The record's header is written last, and the record becomes usable only then.

Import validation: p and q are both exactly ``n/2`` bits, N = p q is exactly ``n`` bits, e is odd
with 3 <= e < 2^32, and each prime passes one Miller-Rabin round whose witness is its entropy word.
A consistency test follows: qinv q = 1 mod p, and the CRT signature of x = r + 2 (r the third
entropy word) raised to e mod N gives x back. A key that fails completes with ``KEY_INVALID``,
leaves no valid record, and raises no alarm. When it fails the round or the consistency test,
every slot of the record has been written with zero before the job completes. The blinding pairs
use r from entropy and r^-1 by Fermat inversion.

Zeroization
~~~~~~~~~~~

``KEY_ZEROIZE`` and an owner change zeroize a record. New jobs naming the record complete with
``KEY_SLOT`` from the cycle the claim is granted or the owner change is taken (`Record state and
users`_). The zeroization starts when every job that was already using the record has completed
and no writer holds it, writes zero to every word of every slot, and reads every word back. A
nonzero read raises the alarm (cause ``ZEROIZE``) and completes the job with ``FAULT``.

A zeroization that waits for its record's users holds nothing that another request needs. Every
validated ``KEY_ZEROIZE`` and the pending owner change wait beside each other, and the validator
goes on with other descriptors meanwhile. The one zeroization engine takes a waiting request only
once its record is free, and serves the free ones in round-robin order of their partitions, with
the owner change first. It judges each request by its record's state in the cycle before, so a
``KEY_ZEROIZE`` whose record became free one cycle before the owner change's record did can be
taken first. The exception is a ``KEY_ZEROIZE`` that has claimed the record holding the
owner change's slot. It is taken before the owner change, so the record is cleared whole before
the slot moves. The engine zeroizes one record at a time, in 80 cycles a slot plus about ten. A
request whose record is free waits at most for the free requests served ahead of it in the
round-robin order, and for one offer cycle for each other waiting request. Records never overlap,
so the requests ahead of it cover at most the 512 slots of the store, and the wait is below about
46,000 cycles (0.48 ms at 96 MHz). The order in which zeroizations of different records complete
is free. A partition can have as many ``KEY_ZEROIZE`` jobs waiting as its quota allows.

Key generation
--------------

``RSA_KEYGEN`` and ``ECC_KEYGEN`` write a new key record into slots of the requesting partition and
return its public part. Each partition has one key-generation context, so the generations of
different partitions run independently. A request is one job in flight against the quota until
its completion. It starts when it reaches the head of its partition's queue and the partition's
context is free. A second request of the same partition waits there, together with the jobs
queued behind it.

A context keeps only the state of its request. Candidates, primes and every intermediate value
live in the slots of the record being written, which the context reaches on the shared phase of
the key-store frame with the partition's ownership checked on every access. The core work runs as
sub-jobs of the partition: Miller-Rabin rounds (``KG_MR_ROUND``, 0x80), and a final sub-job
(``KG_RSA_PREP``, 0x81, or ``KG_ECC_PUBLIC``, 0x82) that prepares the record, checks it, writes the
header last and leaves the public part in its output slot. The final sub-job carries the
request's job id, so its result words become the request's result. Sub-jobs are never accepted
from a descriptor, and they do not count against the quota.

The request holds its record from its validation until its context is free again, and jobs
naming the record complete with ``KEY_STATE`` in that time. The request is staged, and its context
starts the clear, only when no job uses the record, and the record is marked valid only when the
final sub-job has ended with ``OK`` (`Record state and users`_).

RSA
~~~

For a modulus of ``n`` bits, each prime has ``n/2`` bits and is drawn as ``ceil(n / 128)`` words of
the key-generation entropy, most significant word first, with its top two bits and bit 0 set.
This makes every prime at least 1.5 times 2^(n/2 - 1), above the bound of FIPS 186-5 (Appendix
A.1.3). The steps are:

#. Every word of the record is written with zero. A slot that the partition does not own ends the
   generation with ``KEY_SLOT``.
#. p is drawn into the p field.
#. Trial division by the 53 odd primes from 3 to 251. A candidate with such a factor is drawn again.
   The same pass forms y = (p - 1) mod e.
#. x = y^-1 mod e by a 32-bit inversion. A candidate with gcd(y, e) not 1 is drawn again, so
   gcd(e, p - 1) = 1.
#. Miller-Rabin rounds as sub-jobs, each on the full non-public schedule. A candidate that fails a
   round, or whose p - 1 has more than 64 factors of two, is drawn again.
#. dp = (1 + (p - 1)(e - x)) / e by exact division.
#. q goes through steps 2 to 6 into the q and dq fields. In step 3, q is also drawn again when it
   lies too close to p (next paragraph).
#. When q lies above p, p is exchanged with q and dp with dq, so the p field holds the larger
   prime. Both pairs are read and written back whether or not they are exchanged.
#. qinv = q^-1 mod p.
#. Header word 0 (type, ``n``, e), then ``KG_RSA_PREP``, which forms N, R^2 mod p and q and the
   blinding pairs and runs the consistency test of an import.

The distance check compares the top words of p and q. With a 64-bit top word it compares the top
128 bits and requires a difference above 2^28, and with a 32-bit top word it compares the top 96
bits and requires a difference above 1. Both imply ``|p - q| > 2^(n/2 - 100)`` of FIPS 186-5
(Appendix A.1.3). The same comparison gives the order of p and q for the exchange, which lets
qinv run with q below its modulus.

The number of rounds follows Table B.1 of FIPS 186-5 (Appendix B) at the error probability of the
key's security strength. The table starts at 1,024-bit primes, and we run 7 rounds below it.

.. list-table::
   :header-rows: 1

   * - Prime bits (``n/2``)
     - Rounds
   * - below 1,024
     - 7
   * - 1,024 to 1,535
     - 5
   * - 1,536 and above
     - 4

The key is kept in its CRT form (p, q, dp, dq, qinv), and the record's d field is zero, as after
an import. No operation reads d: the signature path uses dp, dq and qinv, and the consistency
test and verify-after-sign use e. Because d is not formed, the check d > 2^(n/2) of FIPS 186-5
(Appendix A.1.1) is not made.

Every odd e from 3 to 2^32 - 1 is accepted. FIPS 186-5 requires 2^16 < e < 2^256, so a key
generated with e at or below 2^16 (e = 3 among them) is outside FIPS 186-5. This is a documented
exception, and the key's e is in header word 0. An even e, an e below 3 or a ``src0`` word of
2^32 or above completes with ``KEY_INVALID`` and writes nothing.

ECC
~~~

The record is cleared as in step 1, then d is drawn into the d field from ``w`` words of
key-generation entropy, most significant word first. For the P curves the top word of P-521 is cut
to 9 bits, and a draw is repeated until 1 <= d < n. An X25519 scalar is drawn once and clamped as
in RFC 7748 (bits 2:0 and 255 cleared, bit 254 set). ``KG_ECC_PUBLIC`` then computes the public
key, checks it as the output point of a secret-key operation, writes it and the header.

Entropy
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Use
     - 64-bit words
     - Source
   * - each RSA prime candidate
     - ``ceil(n / 128)``
     - key-generation FIFO, in one or more turns of the executor
   * - each ECC scalar draw
     - ``w``
     - key-generation FIFO, in one or more turns of the executor
   * - ``KG_MR_ROUND`` (the witness)
     - min(ceil(n / 128), 16)
     - the core's FIFO, at dispatch
   * - ``KG_RSA_PREP`` (blinding factors for p and q, then the value of the consistency test)
     - 3
     - the core's FIFO, at dispatch
   * - ``KG_ECC_PUBLIC``
     - 1 for a P curve, 4 for X25519
     - the core's FIFO, at dispatch

A draw takes the words the key-generation FIFO holds. When the FIFO runs dry, the draw hands the
executor to the other contexts and goes on from its next word once words arrive, so a context
that waits for entropy never holds up another context's steps.

Statuses
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Cause
   * - ``OK``
     - the record is valid and ``dst0`` holds its public part
   * - ``KEY_SLOT``
     - a slot of the record is not owned by the partition
   * - ``ENTROPY``
     - the health latch was set during a draw, or when a sub-job that needs entropy was due
   * - ``KEY_INVALID``
     - e is even, below 3 or not below 2^32, or the final sub-job's check failed
   * - ``FAULT``
     - the zeroization after a failure read back a nonzero word (alarm cause ``ZEROIZE``)

After any status other than ``OK`` every word of the record is zeroized and read back before the
context takes a new request. When the final sub-job fails, its completion is written as it ends and
the zeroization follows. A partition reset stops the context at the end of its current step, drops
or aborts its sub-job like any job of the partition, zeroizes the record and writes no completion.
The partition's reset completes only after that.

Charge
~~~~~~

Each sub-job is charged at dispatch with the cost function of its opcode ("RSA operation costs",
sections Key-generation sub-jobs and ECC operations) and refunded like any job. The completion's
``charged`` field is the sum of the cycles the request's sub-jobs held cores. The clear, draws,
trial division, inversions, the product and the record accesses use no core and are not charged.

Steps on the shared engines
~~~~~~~~~~~~~~~~~~~~~~~~~~~

All steps other than the sub-jobs run on one executor that serves the contexts in turn, one step at
a time. A record access takes one frame (5 cycles). With ``W = ceil(n / 128)`` words of a prime,
the steps of an RSA-4096 key take at most:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles, RSA-4096 (W = 32)
   * - clear, or zeroization with read-back
     - 2,440, or 4,880
   * - trial division of a candidate
     - 1,500
   * - exchange of p, q, dp and dq
     - 1,300
   * - qinv inversion (2,048 bits)
     - 38,100

The figures follow from the frame and the divstep engine's cycle counts, and ``make test-keygen``
prints the measured length of every step at 512 and 576 bits. The qinv step is the longest: 2 W
record reads, the 37,410 cycles of a 2,048-bit inversion, W writes and the engine's scrub.
Between two of its steps a context waits for at most seven other contexts' steps, about 267,000
cycles (2.8 ms). No step waits for entropy, so the time a generation spends outside its sub-jobs
is bounded by its steps, these waits, the issue of each sub-job and the time the entropy input
takes to deliver ``ceil(n / 128)`` words for each candidate. The executor uses no core, and every
core cycle of a generation is a sub-job dispatched under the scheduler's rules. Only the first
sub-job of a generation can take the light-load priority, so the light-load bound and the weights of
`Scheduling`_ hold while generations run.

Scheduling
----------

Jobs whose operands are on chip are dispatched to free cores by a weighted deficit scheduler over
partitions. A core is free when it is idle, has a free output slot, and the entropy unit holds the
job's entropy words for it. Dispatch happens only on phase 0 of the five-cycle key-store frame, so a
job's duration never depends on when it was dispatched.

Each core has two output slots. A slot that a job leaves (its result read and released by the
queue manager, or no result kept) is zeroed before it is free again, one word a cycle for 64 cycles,
and longer while the core writes a result into its other slot. Every slot is zeroed after reset. No
word of one job's result is therefore left for the next job that takes the slot.

Each partition has a signed deficit in core-cycles and a quantum of ``WEIGHT`` times
``BASE_QUANTUM``. At each dispatch opportunity the scheduler serves, in this order:

#. a newly backlogged partition, if its deficit is not negative;
#. a pending second half of an RSA-CRT job, whatever its partition's deficit;
#. round robin from the partition after the last one served, the first backlogged partition with a
   non-negative deficit.

A quantum step is taken on frame phases 2 to 4, in a cycle in which at least one ready partition
is in debt and no partition that is ready, or whose next head is being loaded into the
scheduler's queue, has a non-negative deficit. A partition is ready when its head could go on a
free core that suits it, by the view the scheduler registered in the previous cycle, so a
partition that waits for a blinding-pair lock or a CRT hand-over entry keeps no one else waiting.
The pick is made on frame phase 4, so a debt of several quanta is repaid at up to three steps a
frame. The round-robin pointer moves only on round-robin dispatches.

A partition holds nothing in a cycle when the scheduler has no job of it queued, no waiting
sub-job, no core, no CRT hand-over entry and no key generation. Jobs that the queue manager is
still fetching or staging do not count. In each cycle a partition's deficit is updated in this
order:

#. A quantum step sets a deficit that is not negative to the quantum and adds the quantum to a
   negative one, for every partition, idle or not.
#. Without a step, a deficit that was above its quantum in the previous cycle, in which the
   partition held nothing, is set to that quantum (the idle cap). The partition has no charge or
   refund in that cycle, whatever arrives in it.
#. The charge of a dispatch is subtracted in full. A step never falls in a dispatch cycle.
#. A refund is added in full, unless it is absorbed (`Charging`_).

The quantum of a cycle is ``WEIGHT`` times ``BASE_QUANTUM`` as the registers held them in the
previous cycle, and a deficit above a lowered quantum is kept until the next step or idle cap. The
deficits are zero after reset, and a partition reset leaves them as they are. A partition that
goes idle therefore keeps no credit above its quantum, while a debt left by its last job is repaid
at its weighted rate. A partition whose alarm cause is set stops being served while
``CTRL.HALT_ON_ALARM`` is set. Other partitions are not affected.

A partition becomes newly backlogged when a job or a key-generation sub-job reaches its empty queue
while the partition holds none of the following:

- a core, from the dispatch cycle of one of its jobs until the scheduler takes that job's end
  report;
- a CRT hand-over entry, from the dispatch of a job's first half until the job completes;
- a key generation, from the cycle after the scheduler hands the request to the key generator
  until the generation ends.

A job that arrives in the cycle in which the last hold ends does not count. The queue manager stages
a partition's jobs one at a time and a generation issues its sub-jobs one at a time, so a busy
partition's queue runs empty between them, but its next job arrives during a hold and gains no
priority. A partition that was idle therefore takes the first core to free ahead of partitions that
stay backlogged, if its deficit is not negative. Several newly backlogged partitions are served in
ring order from the partition after the last round-robin pick. The state ends at the partition's
next dispatch, at an entropy reject of its head or at a reset of the partition. A partition that is
in debt or halted keeps it.

The light-load bound is taken from the cycle a job is ready on chip, in which the queue manager
hands it to the scheduler with its operands staged. From that cycle, a job of a newly backlogged
partition whose deficit is not negative is dispatched within the remaining run time of the first
core to free, up to that core's end report (job and scrub done), plus 200 cycles. A core that frees
while the job is still being fetched or staged does not count. The busy partitions may take that
core, and the bound then runs from the next core to free. The pick reads registered state, so a
job handed over on frame phase 3 or 4 is first seen by the pick of the next frame. A core that the
dispatch in between takes is not free for it, and its bound runs from the next core to free after
that dispatch.

The fetch engine starts the fetch of a partition whose ring has just become non-empty in the first
cycle of the response to its ``SQ_TAIL`` write, when no other fetch waits. Each partition whose
fetch waits ahead of it in round robin delays the start by at most two cycles plus any ``ARREADY``
stall. The descriptor read is on the AR channel two cycles after the start when no other read
waits.

An RSA-CRT job runs as two halves on two different cores (on the same core in a one-core build). A
first half is dispatched only when a CRT hand-over entry is free, and its second half is served with
the priority above. If either half ends early, the other is cancelled if it has not started, and the
job completes once, when neither half is pending or running. Two halves that use the same key and
prime never run at the same time, because each updates the prime's blinding pair.

The core work of a key generation runs as sub-jobs of its partition (`Key generation`_). A
partition's waiting sub-job goes ahead of its queued jobs and follows the same deficit rules. The
first sub-job of a generation keeps the light-load priority that its request took on arrival, and
later sub-jobs arrive while the context is held and take none. After its first sub-job, a long RSA
key generation is therefore served as a partition that stays backlogged, and another tenant's newly
backlogged request goes ahead of it.

Charging
~~~~~~~~

Each job is charged at dispatch with its cost. An RSA-CRT job is charged the cost of both halves
when its first half is dispatched. The cost of a private operation (``RSA_CRT_SIGN``
halves, ``RSA_IMPORT``, ``ECDSA_SIGN``, ``ECDH``, ``X25519``, ``ECC_IMPORT``) is exact and
depends only on the operation and its size or curve. Public operations (``RSA_MODEXP``,
``RSA_MR_ROUND``, ``ECDSA_VERIFY``) are charged an upper bound, and the unused part is refunded
when they complete. A job that ends early (message out of range, partition reset) is refunded
likewise.

A refund is absorbed, and goes to ``CHARGED`` only, when a step found the partition's deficit not
negative in any cycle from the one after the job's dispatch (for RSA-CRT, that of its first half)
to the cycle of the refund, both included, because that step has already set the deficit to the
quantum. A deficit never falls below minus the largest cost of one job. Apart from a lowered
quantum, it exceeds its quantum only by the refunds of jobs that were in flight at a step that
found the partition in debt.

The ``charged`` field of the completion record is the number of cycles the job held cores, which
for RSA-CRT is the sum of both halves and for a key generation the sum of its sub-jobs. Every cycle
a core holds a job, from its dispatch cycle to the cycle it reports the end of its scrub, is
charged to exactly one job.

The cost functions are given in `Cost functions`_.

Cost functions
~~~~~~~~~~~~~~

Let ``m`` be the operand length in 32-bit words (``n / 32``, or ``n / 64`` for a CRT half) and ``P``
the number of processing elements. A Montgomery product takes T(m) cycles, counted from the cycle
its request is accepted to the cycle it reports its result, both included. With
``R = ceil(m / P)`` passes and ``d = m - (R - 1) P`` digits in the first pass:

.. code-block:: text

   R = 1:  T(m) = 4 m + 9
   R > 1:  T(m) = max(m + 1, 3 d + 3) + (R - 2) max(m + 1, 3 P + 3) + 3 P + m + 9

With eight PEs this gives 41, 60, 76, 95, 164, 552 and 2,096 cycles for m = 8, 12, 16, 17, 32, 64
and 128. The constant q of a new modulus takes 12 cycles and the clear of the multiplier's
registers 3.

The per-operation costs are built from T(m), the ALU and transfer cycles and the scrub, and are
listed in "RSA operation costs" (sections Cost and ECC operations), which is part of this
specification.

Errors
------

Errors of one partition fail only the job concerned and pause only that partition's ring. Other
partitions keep fetching, computing and completing throughout.

- A malformed descriptor, a window violation, a read error on a descriptor or operand, or a write
  error on a result completes the job with the status of the table and pauses the ring.
- While paused the partition fetches nothing. Jobs already fetched run to completion and write their
  records. ``STATUS.PAUSED`` is set with the status code that caused the first pause.
- Writing 1 to ``RESUME`` while paused clears the pause; fetching restarts at ``SQ_HEAD``. Writing
  ``RESUME`` while not paused has no effect. Doorbells written while paused are kept.
- When a completion record write fails (error response or window), the record goes to the
  partition's completion overflow FIFO, ``CQ_TAIL`` does not advance, the ring pauses with
  ``WRITE_ERROR``, and every later record of the partition
  also goes to the FIFO until the host has emptied it and resumed. The FIFO is eight entries deep.
  Its records count as jobs in flight until they are read, so it never overflows and every
  accepted descriptor yields exactly one record. A record sent to the FIFO pauses the ring again.
  Records return to the ring only when the ring is not paused, the FIFO is empty and no record is
  still on the bus.
- A read error response on one beat of a multi-beat read fails the job once. Beats of a failed
  read are discarded.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - doorbell while a descriptor fetch is in flight
     - the new tail is used for the next fetch decision; the fetch in flight is unaffected
   * - management writes a window while a descriptor of the partition is being validated
     - the check may use the windows from before or after the write, because a window write
       reaches it up to two cycles later. A job that passes against the old windows still has every
       burst checked against the windows in force, and completes with ``WINDOW`` when a burst is
       not allowed
   * - ``RESUME`` in the cycle a new pause is raised
     - the pause wins and the ring stays paused
   * - ``RESUME`` while not paused
     - no effect
   * - page write to a ring base or size register while the ring is enabled
     - SLVERR, no effect
   * - page read and write of one register in the same cycle
     - the read returns the old value
   * - owner change of a slot while a job uses its record
     - the record is unusable for new jobs at once; the running jobs finish with the old key;
       zeroization starts after they complete
   * - owner change of a slot of a record that a validated ``KEY_ZEROIZE`` has claimed
     - the ``KEY_ZEROIZE`` runs first and clears the whole record with the old owner; the owner
       change then zeroizes its slot, and the new owner takes effect when it ends
   * - a signature (or any user) validated before an import, a generation or a ``KEY_ZEROIZE`` of
       its record, and still queued or running
     - the signature completes normally with the old key; the import, the generation's clear or
       the zeroization waits for it
   * - a signature validated after an import or a generation of its record was validated, until
       the import completes or the generation's context is free
     - ``KEY_STATE``, no alarm, nothing written
   * - a signature validated after a ``KEY_ZEROIZE`` of its record was validated, or after an owner
       change of one of its slots was taken
     - ``KEY_SLOT``, no alarm, nothing written
   * - an import or a generation naming a record that another import or generation holds
     - ``KEY_STATE``; the first writer is not disturbed
   * - ``KEY_ZEROIZE`` of a record that an import or a generation holds
     - ``KEY_STATE``
   * - two owner writes to one slot while the first zeroization runs
     - the second write answers ``PSLVERR`` and has no effect; the first written owner takes
       effect when zeroization has finished
   * - ``KEY_ZEROIZE`` of a record in use
     - new jobs on it fail with ``KEY_SLOT``; the zeroization waits for the running ones
   * - ``KEY_ZEROIZE`` of a record in use, then a ``KEY_ZEROIZE`` of an idle record (of any
       partition)
     - the second zeroization runs and completes while the first still waits
   * - an import or a generation whose range meets a record that is valid, being written or being
       zeroized, with a header elsewhere (before or after that record's users were counted)
     - ``KEY_SLOT`` for the writer, no alarm, nothing written; the other record and its users are
       not disturbed
   * - a writer validated first, then an import or a generation whose range meets the first
       writer's record
     - ``KEY_SLOT`` for the second writer; the first is not disturbed
   * - partition reset while a burst of the partition is in flight
     - the burst completes on the bus; read data is discarded; a write beat already presented
       keeps its strobes, as AXI requires, and the remaining beats go out with ``WSTRB`` zero; no
       completion record is written for the partition's jobs
   * - jobs of a partition validated after its import or generation that waits for the record's
       users
     - they are fetched, validated, staged and run while the writer waits; one naming the writer's
       record completes with ``KEY_STATE``, and a writer whose range meets it with ``KEY_SLOT``
   * - partition reset while an import or a generation of the partition waits for its record's
       users, beside later jobs of the partition that are staged or running
     - every job of the partition ends once with no completion, the writer and the record's users
       included, and the writer's claim ends when the reset completes
   * - partition reset while a validated ``KEY_ZEROIZE`` of the partition waits for the record's
       users
     - the reset ends the users and completes without waiting for the zeroization; the record
       stays marked, and the engine zeroizes it afterwards with no completion
   * - partition reset while its CRT halves run on two cores
     - both halves stop as a partition reset stops a running job (`Partition reset`_), both cores
       scrub, the hand-over entry is freed, and no completion is written
   * - APB access and page access in the same cycle
     - independent; their order is free
   * - two partitions' doorbells in the same cycle
     - both are served; the fetch order between them is round robin
   * - health failure while a job that holds its entropy words runs
     - the job runs to completion; only jobs not yet dispatched see ``ENTROPY``
   * - health failure while a first RSA-CRT half runs and its second half waits for a core
     - the second half is cancelled, and the job completes once with ``ENTROPY`` when the first
       half ends, charged the first half's cycles
   * - alarm clear in the cycle a new cause arrives
     - the new cause stays set

Resets
------

Global reset
~~~~~~~~~~~~

While ``rst_ni`` is low every port is idle: ``apb_pready_o`` is low, every AXI4-Lite and AXI4 valid
and ready output is low, ``entropy_ready_o`` is low, interrupts and the alarm are low. Every
register, table, queue and RAM control takes its reset value. RAM contents are not cleared by reset
and are never read before being written by a job. Every port accepts transfers from the
first cycle after ``rst_ni`` rises. The windows are empty, every key slot is unassigned and invalid, every weight
is 1, every quota is 8, and every ring is disabled.

Partition reset
~~~~~~~~~~~~~~~

Management writes 1 to the partition's bit of ``PART_RESET``. From that cycle:

- the partition fetches nothing more, its staged jobs and pending CRT halves are dropped;
- its running jobs stop at their next step boundary, their cores scrub and become free, and its
  CRT hand-over entries and blinding locks are released. The boundary, its worst case and the
  blinding-pair write-back that is finished first are given in "Exponentiation core", section Job
  timing and scrub;
- AXI transactions already issued complete on the bus; read data is discarded and the remaining
  beats of write bursts go out with ``WSTRB`` zero; an output slot stays allocated until every
  burst that reads it has its write response;
- no completion record is written for any of its jobs;
- a validated ``KEY_ZEROIZE`` that waits for the engine keeps its request and its record's mark,
  and does not hold the reset back. The engine runs it once the record is free, as it does any
  waiting request, and no completion is written for it. Until then it takes one of the
  partition's job entries, so the partition has one job fewer in flight than its quota allows;
- its page answers every access with SLVERR.

When all of this has drained, the page returns to its reset values (rings disabled, indices zero,
pause and interrupt state clear, overflow FIFO empty), the partition's bit in ``PART_RESET_DONE``
is set and the page accepts accesses again. Windows, weight, quota and key ownership belong to
management and are kept. Other partitions are not disturbed at any time.

Alarm
-----

The alarm is sticky. Its causes are recorded globally in ``ALARM_CAUSE`` and per partition in
``ALARM_PART``:

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0 ``VERIFY``
     - verify-after-sign failed on a valid input
   * - 1 ``POINT``
     - an output point of a secret-key ECC operation is off its curve
   * - 2 ``ZEROIZE``
     - a zeroization read-back found a nonzero word
   * - 3 ``OWNERSHIP``
     - a core access to the key store was refused

The failing job completes with an error and its result is never released. A job that a partition
reset stops is not checked, so it raises no cause. ``alarm_o`` is high while any cause bit is set.
Writing 1 to a bit of ``ALARM_CLEAR`` clears that cause everywhere. Writing 1 to a bit of
``ALARM_PART`` clears that cause for its partition only, and ``ALARM_CAUSE`` and ``alarm_o`` keep
it until ``ALARM_CLEAR`` is written. With ``CTRL.HALT_ON_ALARM`` set, a partition with a recorded
cause in ``ALARM_PART`` is not dispatched until the cause is cleared there.

Entropy
-------

The entropy input takes a 64-bit word when ``entropy_valid_i`` and ``entropy_ready_o`` are both
high. Words are dealt round robin to one buffer per core and one for key generation, in the order
core 0, core 1 and so on, then key generation, and a full buffer is skipped. After reset and while
the health latch is set, the next word goes to core 0. Each buffer holds 16 words. A job is
dispatched to a core only when that core's buffer holds the job's words, and takes them in arrival
order as its words 0, 1 and so on, which become its own at dispatch. A job uses the following words:

.. list-table::
   :header-rows: 1

   * - Operation
     - 64-bit words
   * - ``RSA_CRT_SIGN`` (each half)
     - 1 (the exponent blinding factor)
   * - ``RSA_IMPORT``
     - 3 (the witness and blinding factor r for p, the same for q, then the value of the
       consistency test)
   * - ``ECDSA_SIGN``
     - w + 1, with w = ceil((L + 64) / 64) and L the bit length of n: 6 for P-256, 8 for P-384
       and 11 for P-521 (the nonce, then the scalar blinding factor)
   * - ``ECDH``, ``ECC_IMPORT`` of a P curve
     - 1 (the scalar blinding factor)
   * - ``X25519``, ``ECC_IMPORT`` of X25519
     - 4 (the projective randomizer)
   * - ``RSA_KEYGEN``, ``ECC_KEYGEN``
     - drawn from the key-generation FIFO and by their sub-jobs (`Key generation`_)
   * - ``ECDSA_VERIFY``, other RSA operations
     - 0

``entropy_health_fail_i`` high in any cycle sets the health latch (``ENTROPY_STATUS.FAIL``). While it
is set, intake stops, every word not yet given to a job is discarded, and jobs that need entropy
complete with ``ENTROPY`` instead of being dispatched. Writing 1 to ``ENTROPY_CLEAR`` clears the
latch.

Registers
---------

APB management registers
~~~~~~~~~~~~~~~~~~~~~~~~

All registers are 32 bits. Reserved bits read as zero and are ignored on write. An access to an
address not listed, or to a partition or window beyond the build, completes with PSLVERR and no
effect. A write to a read-only register is ignored and answers OKAY. PREADY is high in the access
phase of every transfer, so each transfer takes two cycles. A read returns the register as it
stands in the setup phase, except ``KEY_OWNER[s]``, which returns the slot's state in the access
phase.

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5352_4701
   * - 0x004
     - ``BUILD``
     - RO
     - 3:0 ``num_cores``, 7:4 ``num_pe``, 11:8 ``num_partitions``, 15:12
       ``max_operand_bits / 1024``
   * - 0x008
     - ``CTRL``
     - RW
     - 0 ``HALT_ON_ALARM``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0 alarm, 1 entropy health latch, 2 owner change in progress, 8 + p partition p in
       reset, 16 + p partition p halted by its alarm
   * - 0x010
     - ``ALARM_CAUSE``
     - RO
     - cause bits of `Alarm`_
   * - 0x014
     - ``ALARM_CLEAR``
     - W1C
     - cause bits
   * - 0x018
     - ``ENTROPY_STATUS``
     - RO
     - 0 ``FAIL``
   * - 0x01C
     - ``ENTROPY_CLEAR``
     - W1C
     - 0 clears the health latch
   * - 0x020
     - ``PART_RESET``
     - W1S
     - bit p starts the reset of partition p; reads as the partitions in reset
   * - 0x024
     - ``PART_RESET_DONE``
     - RW1C
     - bit p set when partition p's reset has completed
   * - 0x028
     - ``BASE_QUANTUM``
     - RW
     - 23:0 base quantum in core-cycles, reset value 4,096; writing 0 answers PSLVERR
   * - 0x02C
     - ``ALARM_PART``
     - RW1C
     - bits 4p+3:4p the cause bits recorded for partition p
   * - 0x030
     - ``CHARGE_CLEAR``
     - W1C
     - bit p clears both charge counters of partition p
   * - 0x040 + 4p
     - ``WEIGHT[p]``
     - RW
     - 7:0 weight, 1 to 255, reset value 1; writing 0 answers PSLVERR
   * - 0x060 + 4p
     - ``QUOTA[p]``
     - RW
     - 3:0 jobs in flight, 1 to 8, reset value 8; writing 0 or a value above 8 answers
       PSLVERR
   * - 0x100 + 64p + 16w
     - ``WIN_BASE_LO[p][w]``
     - RW
     - window base bits 31:0
   * - +0x4
     - ``WIN_BASE_HI[p][w]``
     - RW
     - 7:0 window base bits 39:32
   * - +0x8
     - ``WIN_LIMIT_LO[p][w]``
     - RW
     - inclusive limit bits 31:0
   * - +0xC
     - ``WIN_LIMIT_HI[p][w]``
     - RW
     - 7:0 limit bits 39:32, 16 read permission, 17 write permission
   * - 0x300 + 16p
     - ``BUSY_LO[p]``
     - RO
     - bits 31:0 of the core-cycles during which a core held a job of partition p, counted from
       each dispatch cycle to the core's end report, both included
   * - 0x304 + 16p
     - ``BUSY_HI[p]``
     - RO
     - 15:0 bits 47:32 of the same count
   * - 0x308 + 16p
     - ``CHARGED_LO[p]``
     - RO
     - bits 31:0 of the core-cycles charged to partition p by the scheduler, charges at dispatch
       less refunds at completion
   * - 0x30C + 16p
     - ``CHARGED_HI[p]``
     - RO
     - 15:0 bits 47:32 of the same count
   * - 0x800 + 4s
     - ``KEY_OWNER[s]``
     - RW
     - 2:0 owner, 7 assigned, 8 a valid record starts at this slot (RO), 31 busy (RO). Only
       one owner change can be in progress: an owner write while one is busy, or an owner
       beyond ``num_partitions``, answers PSLVERR

The charge counters are cleared by the global reset and by ``CHARGE_CLEAR``, and are kept
through a partition reset, because the cycles an aborted job used stay charged. Both count
without wrapping in normal use (2^48 cycles is 34 days at 96 MHz). A read of the high half returns
the bits of the same count as the last read of the low half, so software reads LO then HI. When no
job of the partition is dispatched or running, ``BUSY`` and ``CHARGED`` are equal. A clear while
such a job runs leaves them unequal, because its dispatch charge is cleared and its refund is not,
and ``CHARGED`` can then read as a negative 48-bit two's complement value until the next clear.

Partition page
~~~~~~~~~~~~~~

Each partition's page is 4 KiB at byte offset 4,096 p of the AXI4-Lite port. Reserved bits read as
zero. An access to an address not listed, or to a partition beyond ``num_partitions``, or to a page
whose partition is in reset, completes with SLVERR and no effect. A page write takes effect in the
cycle in which the block raises ``BVALID`` for it, before the host takes the response.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``SQ_BASE_LO``
     - RW
     - submission ring base bits 31:0 (bits 5:0 ignored, read as zero)
   * - 0x004
     - ``SQ_BASE_HI``
     - RW
     - 7:0 base bits 39:32
   * - 0x008
     - ``SQ_SIZE``
     - RW
     - 3:0 log2 of the entries, 1 to 12, reset value 1
   * - 0x00C
     - ``SQ_TAIL``
     - RW
     - 11:0 tail index, the doorbell, masked to the ring size
   * - 0x010
     - ``SQ_HEAD``
     - RO
     - 11:0 head index
   * - 0x018
     - ``CQ_BASE_LO``
     - RW
     - completion ring base bits 31:0 (bits 3:0 ignored, read as zero)
   * - 0x01C
     - ``CQ_BASE_HI``
     - RW
     - 7:0 base bits 39:32
   * - 0x020
     - ``CQ_SIZE``
     - RW
     - 3:0 log2 of the entries, 1 to 12, reset value 1
   * - 0x024
     - ``CQ_HEAD``
     - RW
     - 11:0 head index, written by the host after consuming records, masked to the ring
       size
   * - 0x028
     - ``CQ_TAIL``
     - RO
     - 11:0 tail index
   * - 0x02C
     - ``CTRL``
     - RW
     - 0 ``ENABLE``
   * - 0x030
     - ``STATUS``
     - RO
     - 0 ``PAUSED``, 15:8 status code of the pause, 19:16 jobs in flight
   * - 0x034
     - ``RESUME``
     - WO
     - writing 1 to bit 0 resumes a paused ring
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0 completion, 1 pause, 2 overflow
   * - 0x044
     - ``IRQ_STATUS``
     - RO
     - same bits, set by the events
   * - 0x048
     - ``IRQ_CLEAR``
     - W1C
     - same bits
   * - 0x050
     - ``OVF_COUNT``
     - RO
     - 3:0 records in the overflow FIFO
   * - 0x054 to 0x060
     - ``OVF_DATA0`` to ``OVF_DATA3``
     - RO
     - the oldest overflow record as four 32-bit words, least significant first; reading
       ``OVF_DATA3`` removes it. Reading an empty FIFO returns zero.

``irq_o[p]`` is high while ``IRQ_STATUS & IRQ_ENABLE`` of partition p is nonzero.
