// Build configuration, host-visible formats and the types passed between units.
package srg_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_cores;         // 1 to 4
    int unsigned num_pe;            // 2 to 8
    int unsigned num_partitions;    // 2 to 8
    int unsigned max_operand_bits;  // 2048 or 4096
    int unsigned num_key_slots;     // 512
    int unsigned num_windows;       // AXI windows per partition
  } srg_cfg_t;

  localparam srg_cfg_t SRG_DEFAULT_CFG = '{
      num_cores: 4,
      num_pe: 8,
      num_partitions: 8,
      max_operand_bits: 4096,
      num_key_slots: 512,
      num_windows: 4
  };

  // one core and two partitions, same RAM sizes as the default
  localparam srg_cfg_t SRG_LAYOUT_CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: 2,
      max_operand_bits: 4096,
      num_key_slots: 512,
      num_windows: 4
  };

  // parameter corners of the sweep
  localparam srg_cfg_t SRG_MIN_CFG = '{
      num_cores: 1,
      num_pe: 2,
      num_partitions: 2,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: 4
  };

  localparam srg_cfg_t SRG_MAX_CFG = SRG_DEFAULT_CFG;

  localparam srg_cfg_t SRG_HALF_BITS_CFG = '{
      num_cores: 4,
      num_pe: 8,
      num_partitions: 8,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: 4
  };

  localparam srg_cfg_t SRG_TWO_PE_CFG = '{
      num_cores: 4,
      num_pe: 2,
      num_partitions: 8,
      max_operand_bits: 4096,
      num_key_slots: 512,
      num_windows: 4
  };

  // NAMED WIDTHS
  // Fields sized for the largest build, so struct types do not follow the configuration.
  localparam int unsigned MAX_CORES = 4;
  localparam int unsigned MAX_PE = 8;
  localparam int unsigned MAX_PARTITIONS = 8;
  localparam int unsigned MAX_BITS = 4096;
  localparam int unsigned DIGIT_W = 32;
  localparam int unsigned HOST_WORD_W = 64;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned PAGE_ADDR_W = 15;  // eight 4 KiB pages
  localparam int unsigned CORE_ID_W = 2;
  localparam int unsigned PART_ID_W = 3;
  localparam int unsigned SLOT_ID_W = 9;
  localparam int unsigned SLOT_WORDS = 8;  // 64-bit words per key slot
  localparam int unsigned SLOT_WORD_W = 3;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned COST_W = 48;
  localparam int unsigned SIZE_W = 16;  // operand size in bits
  localparam int unsigned QUOTA_W = 4;  // 1 to 8 jobs in flight
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned FRAME_LEN = 5;
  localparam int unsigned FRAME_W = 3;
  localparam int unsigned STAGE_WORDS = 192;  // 64-bit words of staging per partition
  localparam int unsigned STAGE_ADDR_W = 8;
  localparam int unsigned ENTROPY_WORDS = 16;  // 64-bit words a job can take at dispatch
  localparam int unsigned ENTROPY_CNT_W = 5;

  typedef logic [CORE_ID_W-1:0] core_id_t;
  typedef logic [PART_ID_W-1:0] part_id_t;
  typedef logic [SLOT_ID_W-1:0] slot_id_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [HOST_WORD_W-1:0] host_word_t;
  typedef logic [DIGIT_W-1:0] digit_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [SIZE_W-1:0] size_bits_t;
  typedef logic [FRAME_W-1:0] frame_phase_t;
  typedef logic [STAGE_ADDR_W-1:0] stage_addr_t;

  // DERIVED SIZES
  function automatic int unsigned max_words(srg_cfg_t cfg);
    return cfg.max_operand_bits / DIGIT_W;
  endfunction

  function automatic int unsigned max_host_words(srg_cfg_t cfg);
    return cfg.max_operand_bits / HOST_WORD_W;
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // word address of an output slot, which holds a full-size result
  function automatic int unsigned out_addr_w(srg_cfg_t cfg);
    return $clog2(max_host_words(cfg));
  endfunction

  // word address of a CRT hand-over entry, which holds a half-size value
  function automatic int unsigned ho_addr_w(srg_cfg_t cfg);
    return $clog2(max_host_words(cfg) >> 1);
  endfunction

  // OPCODES
  typedef enum logic [7:0] {
    OP_RSA_MODEXP   = 8'h01,
    OP_RSA_MR_ROUND = 8'h02,
    OP_RSA_CRT_SIGN = 8'h03,
    OP_RSA_IMPORT   = 8'h04,
    OP_RSA_KEYGEN   = 8'h05,
    OP_ECDSA_SIGN   = 8'h10,
    OP_ECDSA_VERIFY = 8'h11,
    OP_ECDH         = 8'h12,
    OP_X25519       = 8'h13,
    OP_ECC_KEYGEN   = 8'h14,
    OP_ECC_IMPORT   = 8'h15,
    OP_KEY_ZEROIZE  = 8'h20,

    // key-generation sub-jobs, never accepted from a descriptor
    OP_KG_MR_ROUND   = 8'h80,  // Miller-Rabin round on a prime field of the record
    OP_KG_RSA_PREP   = 8'h81,  // N, Montgomery constants and blinding pairs of a new RSA key
    OP_KG_ECC_PUBLIC = 8'h82   // public key of a new ECC key
  } opcode_e;

  typedef enum logic [7:0] {
    CURVE_NONE   = 8'h00,
    CURVE_P256   = 8'h01,
    CURVE_P384   = 8'h02,
    CURVE_P521   = 8'h03,
    CURVE_X25519 = 8'h04
  } curve_e;

  localparam int unsigned FLAG_PUBLIC = 0;

  // STATUS CODES
  typedef enum logic [7:0] {
    ST_OK            = 8'h00,
    ST_UNSUPPORTED   = 8'h01,
    ST_BAD_OPCODE    = 8'h02,
    ST_BAD_FIELD     = 8'h03,
    ST_BAD_SIZE      = 8'h04,
    ST_KEY_SLOT      = 8'h05,
    ST_WINDOW        = 8'h06,
    ST_READ_ERROR    = 8'h07,
    ST_WRITE_ERROR   = 8'h08,
    ST_OUT_OF_RANGE  = 8'h09,
    ST_ENTROPY       = 8'h0A,
    ST_KEY_INVALID   = 8'h0B,
    ST_VERIFY_FAIL   = 8'h0C,
    ST_POINT_INVALID = 8'h0D,
    ST_FAULT         = 8'h0E,
    ST_RETRY         = 8'h0F,
    ST_KEY_STATE     = 8'h10,
    ST_SIG_INVALID   = 8'h11
  } status_e;

  // RESULT CODES
  typedef enum logic [7:0] {
    RESULT_NONE = 8'h00,
    RESULT_PASS = 8'h01   // probable prime or valid signature
  } result_code_e;

  // a status that pauses the partition's submission ring
  function automatic logic status_pauses(status_e status);
    case (status)
      ST_BAD_OPCODE, ST_BAD_FIELD, ST_BAD_SIZE, ST_KEY_SLOT, ST_WINDOW, ST_READ_ERROR,
      ST_WRITE_ERROR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // HOST MEMORY FORMATS
  // Descriptor: eight little-endian 64-bit words. Completion: two.
  localparam int unsigned DESC_WORDS = 8;
  localparam int unsigned CPL_WORDS = 2;

  typedef struct packed {
    logic [63:0] reserved7;
    logic [23:0] dst1_pad;
    axi_addr_t   dst1;
    logic [23:0] dst0_pad;
    axi_addr_t   dst0;
    logic [23:0] src2_pad;
    axi_addr_t   src2;
    logic [23:0] src1_pad;
    axi_addr_t   src1;
    logic [23:0] src0_pad;
    axi_addr_t   src0;
    logic [15:0] reserved1;
    size_bits_t  exp_bits;
    tag_t        tag;
    logic [6:0]  reserved0b;
    slot_id_t    key_slot;
    size_bits_t  size_bits;
    logic [7:0]  reserved0a;
    curve_e      curve;
    logic [7:0]  flags;
    opcode_e     opcode;
  } desc_t;  // bit 0 is bit 0 of word 0

  typedef struct packed {
    logic [15:0]  reserved1;
    cost_t        charged;
    logic [7:0]   reserved0;
    result_code_e result;
    opcode_e      opcode;
    status_e      status;
    tag_t         tag;
  } cpl_t;

  // JOB RECORDS
  // A validated job as the queue manager hands it to the scheduler.
  typedef enum logic [1:0] {
    HALF_NONE   = 2'd0,
    HALF_FIRST  = 2'd1,
    HALF_SECOND = 2'd2
  } crt_half_e;

  typedef struct packed {
    part_id_t                 part;
    logic [3:0]               job_id;         // index in the partition job table
    opcode_e                  opcode;
    logic                     is_public;
    curve_e                   curve;
    size_bits_t               size_bits;
    size_bits_t               exp_bits;
    slot_id_t                 key_slot;
    stage_addr_t              stage_base;     // first staging word of the job's inputs
    cost_t                    cost;           // exact cost, or upper bound for public jobs
    logic [ENTROPY_CNT_W-1:0] entropy_words;
  } job_t;

  // What the scheduler sends to a core at dispatch.
  typedef struct packed {
    job_t                 job;
    crt_half_e            half;
    logic [CORE_ID_W-1:0] handover;  // CRT hand-over entry
  } dispatch_t;

  // What a core reports when its job has ended and its RAMs are scrubbed.
  typedef struct packed {
    part_id_t     part;
    logic [3:0]   job_id;
    crt_half_e    half;
    status_e      status;
    result_code_e result;
    cost_t        used;     // core-busy cycles, scrub included
    logic         aborted;  // partition reset, no completion
  } core_done_t;

  // SHARED PORTS
  // Key store and staging are reached over the five-cycle frame. Phase c belongs to core c,
  // phase 4 to key generation, import and zeroization.
  localparam frame_phase_t FRAME_SHARED_PHASE = 3'd4;
  localparam frame_phase_t FRAME_DISPATCH_PHASE = 3'd0;  // the only phase a job is dispatched on

  typedef struct packed {
    logic                   valid;
    logic                   write;
    part_id_t               part;
    slot_id_t               slot;
    logic [SLOT_WORD_W-1:0] word;
    host_word_t             wdata;
  } key_req_t;

  typedef struct packed {
    logic       valid;
    logic       error;  // owner mismatch or slot not assigned; data reads as zero
    host_word_t rdata;
  } key_rsp_t;

  typedef struct packed {
    logic        valid;
    part_id_t    part;
    stage_addr_t addr;
  } stage_req_t;

  typedef struct packed {
    logic       valid;
    host_word_t rdata;
  } stage_rsp_t;

  // Result words leaving a core's output slot towards the queue manager.
  typedef struct packed {
    logic       valid;
    logic [6:0] addr;   // 64-bit word within the slot
  } out_req_t;

  // HOST PATH
  localparam int unsigned RING_IDX_W = 12;  // rings of 2 to 4096 entries
  localparam int unsigned JOB_ID_W = 4;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // Staged words of a job given back before its result, from the key generator.
  typedef struct packed {
    logic                valid;
    part_id_t            part;
    logic [JOB_ID_W-1:0] job_id;
  } stage_release_t;

  // One AXI window of a partition, from the APB tables.
  typedef struct packed {
    axi_addr_t base;
    axi_addr_t limit;  // last byte inside the window
    logic      read;
    logic      write;
  } window_t;

  // Ring registers of a partition page, from srg_regs to srg_qmgr.
  typedef struct packed {
    logic       enable;
    axi_addr_t  sq_base;
    logic [3:0] sq_log2;  // entries = 2^sq_log2
    ring_idx_t  sq_tail;
    axi_addr_t  cq_base;
    logic [3:0] cq_log2;
    ring_idx_t  cq_head;
  } ring_cfg_t;

  // Ring state kept by srg_qmgr and shown in the page.
  typedef struct packed {
    ring_idx_t sq_head;
    ring_idx_t cq_tail;
    logic      paused;
    status_e   pause_code;
  } ring_state_t;

  // Page events from srg_qmgr, one cycle each.
  typedef struct packed {
    logic completion;  // a completion record reached the ring
    logic pause;       // the ring paused
    logic overflow;    // a record went to the overflow FIFO
  } ring_event_t;

  // A completion that could not be written to the ring.
  typedef struct packed {
    part_id_t part;
    cpl_t     record;
  } ovf_push_t;

  // A result waiting in an output slot, from srg_guard to srg_qmgr.
  typedef struct packed {
    part_id_t            part;
    logic [JOB_ID_W-1:0] job_id;
    core_id_t            core;
    logic                has_data;  // result words wait in the output slot
    logic                slot;      // output slot of the core
    status_e             status;
    result_code_e        result;
    cost_t               charged;   // cycles used by every half of the job
  } result_t;

  // A job leaving the scheduler, from srg_sched to srg_guard.
  typedef struct packed {
    part_id_t            part;
    logic [JOB_ID_W-1:0] job_id;
    core_id_t            core;      // core whose output slot holds the result
    logic                slot;
    logic                has_slot;  // an output slot was allocated to the job
    logic                drop;      // partition reset, free the slot and report nothing
    status_e             status;
    result_code_e        result;
    cost_t               charged;
  } job_end_t;

  // A CRT hand-over entry given back by the scheduler, zeroed by the guard before reuse.
  typedef struct packed {
    logic     valid;
    core_id_t entry;
    part_id_t part;
  } ho_free_t;

  // Per-partition management settings, from srg_regs.
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [QUOTA_W-1:0]  quota;
  } part_cfg_t;

  localparam int unsigned REG_DATA_W = 32;

  // ALARM
  // Cause pulses as a [cause][partition] matrix, so sources of one cause are ORed in the top.
  localparam int unsigned ALARM_CAUSES = 4;
  localparam int unsigned ALARM_VERIFY = 0;  // verify-after-sign failed on a valid input
  localparam int unsigned ALARM_POINT = 1;  // output point off its curve
  localparam int unsigned ALARM_ZEROIZE = 2;  // zeroization read back nonzero
  localparam int unsigned ALARM_OWNER = 3;  // core access to a slot its partition does not own

  typedef logic [ALARM_CAUSES-1:0][MAX_PARTITIONS-1:0] alarm_vec_t;

  // KEY STORE CONTROL
  localparam int unsigned KEY_RSP_LATENCY = 3;  // key port request to response, in cycles
  localparam int unsigned KEY_LOOKUP_LATENCY = 1;
  localparam int unsigned KEY_LEN_W = 7;  // record length in slots, header included
  localparam int unsigned KEY_USE_W = 4;  // jobs using one record, at most one quota

  typedef enum logic [3:0] {
    KEY_KIND_NONE   = 4'd0,
    KEY_KIND_RSA    = 4'd1,
    KEY_KIND_P256   = 4'd2,
    KEY_KIND_P384   = 4'd3,
    KEY_KIND_P521   = 4'd4,
    KEY_KIND_X25519 = 4'd5
  } key_kind_e;

  // Owner of one slot, from the management table.
  typedef struct packed {
    logic     assigned;
    part_id_t owner;
  } key_owner_t;

  // A finished import or key generation, naming the record by its header slot.
  typedef struct packed {
    logic                 valid;
    part_id_t             part;
    slot_id_t             slot;
    key_kind_e            kind;
    logic [KEY_LEN_W-1:0] length;
  } key_install_t;

  // Zeroization of length slots from first, on behalf of part.
  // Slots of an RSA record of n bits: header, eleven half-size fields and two full-size fields.
  function automatic logic [KEY_LEN_W-1:0] rsa_record_slots(size_bits_t n);
    logic [SIZE_W-1:0] half_slots;
    logic [SIZE_W-1:0] full_slots;
    half_slots = (n + SIZE_W'(1023)) >> 10;
    full_slots = (n + SIZE_W'(511)) >> 9;
    return KEY_LEN_W'(1 + 11 * half_slots + 2 * full_slots);
  endfunction

  typedef struct packed {
    logic                 valid;
    part_id_t             part;
    slot_id_t             first;
    logic [KEY_LEN_W-1:0] length;
  } key_zero_req_t;

  typedef struct packed {
    logic done;     // one cycle
    logic ok;       // every word read back zero
    logic refused;  // a slot of the range is not owned by part, nothing after it written
  } key_zero_rsp_t;

  // What a lookup takes on the record at its header slot, granted or denied in one cycle.
  typedef enum logic [1:0] {
    KEY_CLAIM_NONE  = 2'd0,  // ownership only
    KEY_CLAIM_USE   = 2'd1,  // count the job as a user
    KEY_CLAIM_WRITE = 2'd2,  // an import or generation will write the record
    KEY_CLAIM_ZERO  = 2'd3   // a KEY_ZEROIZE job will clear it
  } key_claim_e;

  // A claim given back, by the header slot of its record.
  typedef struct packed {
    logic       valid;
    slot_id_t   slot;
    key_claim_e claim;
  } key_use_t;

  typedef struct packed {
    logic                 valid;
    part_id_t             part;
    slot_id_t             slot;
    key_claim_e           claim;
    logic [KEY_LEN_W-1:0] length;  // slots a write claim covers
  } key_lookup_req_t;

  typedef struct packed {
    logic                 owned;    // slot assigned to the asking partition
    logic                 valid;    // a complete record starts here
    logic                 busy;     // zeroization pending or running on the record
    logic                 writing;  // an import or generation holds the record
    logic                 overlap;  // a write claim's range meets another record
    logic                 granted;  // the claim was taken
    key_kind_e            kind;
    logic [KEY_LEN_W-1:0] length;
  } key_lookup_t;

  // ENTROPY
  // The scheduler takes words words from core's FIFO at dispatch.
  typedef struct packed {
    logic                     valid;
    core_id_t                 core;
    logic [ENTROPY_CNT_W-1:0] words;
  } entropy_take_t;

  // APB REGISTER MAP (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_CAUSE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_CLEAR = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ENTROPY_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ENTROPY_CLEAR = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PART_RESET = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PART_RESET_DONE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_BASE_QUANTUM = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_PART = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CHARGE_CLEAR = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_WEIGHT_BASE = 12'h040;  // + 4 * partition
  localparam logic [APB_ADDR_W-1:0] REG_QUOTA_BASE = 12'h060;  // + 4 * partition
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW_BASE = 12'h100;  // + 64 * partition + 16 * window
  localparam logic [APB_ADDR_W-1:0] REG_CHARGE_BASE = 12'h300;  // + 16 * partition + 4 * field
  localparam logic [APB_ADDR_W-1:0] REG_KEY_OWNER_BASE = 12'h800;  // + 4 * slot

  localparam logic [31:0] SRG_ID_VALUE = 32'h5352_4701;

  // PARTITION PAGE MAP (byte offsets within the 4 KiB page)
  localparam logic [11:0] PG_SQ_BASE_LO = 12'h000;
  localparam logic [11:0] PG_SQ_BASE_HI = 12'h004;
  localparam logic [11:0] PG_SQ_SIZE = 12'h008;
  localparam logic [11:0] PG_SQ_TAIL = 12'h00C;
  localparam logic [11:0] PG_SQ_HEAD = 12'h010;
  localparam logic [11:0] PG_CQ_BASE_LO = 12'h018;
  localparam logic [11:0] PG_CQ_BASE_HI = 12'h01C;
  localparam logic [11:0] PG_CQ_SIZE = 12'h020;
  localparam logic [11:0] PG_CQ_HEAD = 12'h024;
  localparam logic [11:0] PG_CQ_TAIL = 12'h028;
  localparam logic [11:0] PG_CTRL = 12'h02C;
  localparam logic [11:0] PG_STATUS = 12'h030;
  localparam logic [11:0] PG_RESUME = 12'h034;
  localparam logic [11:0] PG_IRQ_ENABLE = 12'h040;
  localparam logic [11:0] PG_IRQ_STATUS = 12'h044;
  localparam logic [11:0] PG_IRQ_CLEAR = 12'h048;
  localparam logic [11:0] PG_OVF_COUNT = 12'h050;
  localparam logic [11:0] PG_OVF_DATA0 = 12'h054;  // four words, reading the last pops
  localparam logic [11:0] PG_OVF_DATA3 = 12'h060;

endpackage
