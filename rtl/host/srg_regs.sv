// Management registers on APB and the partition pages on AXI4-Lite.
module srg_regs
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 management port
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  REG_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    // AXI4-Lite partition pages
    input  logic                    page_awvalid_i,
    output logic                    page_awready_o,
    input  logic [ PAGE_ADDR_W-1:0] page_awaddr_i,
    input  logic [             2:0] page_awprot_i,
    input  logic                    page_wvalid_i,
    output logic                    page_wready_o,
    input  logic [  REG_DATA_W-1:0] page_wdata_i,
    input  logic [REG_DATA_W/8-1:0] page_wstrb_i,
    output logic                    page_bvalid_o,
    input  logic                    page_bready_i,
    output logic [             1:0] page_bresp_o,
    input  logic                    page_arvalid_i,
    output logic                    page_arready_o,
    input  logic [ PAGE_ADDR_W-1:0] page_araddr_i,
    input  logic [             2:0] page_arprot_i,
    output logic                    page_rvalid_o,
    input  logic                    page_rready_i,
    output logic [  REG_DATA_W-1:0] page_rdata_o,
    output logic [             1:0] page_rresp_o,

    // management tables
    output window_t   [CFG.num_partitions-1:0][CFG.num_windows-1:0] window_o,
    output part_cfg_t [CFG.num_partitions-1:0]                      part_cfg_o,
    output cost_t                                                   base_quantum_o,
    output logic      [CFG.num_partitions-1:0]                      halt_o,

    // rings
    output ring_cfg_t   [CFG.num_partitions-1:0]              ring_cfg_o,
    input  ring_state_t [CFG.num_partitions-1:0]              ring_state_i,
    input  ring_event_t [CFG.num_partitions-1:0]              ring_event_i,
    input  logic        [CFG.num_partitions-1:0][QUOTA_W-1:0] inflight_i,
    output logic        [CFG.num_partitions-1:0]              resume_o,
    input  logic                                              ovf_push_valid_i,
    input  ovf_push_t                                         ovf_push_i,
    output logic        [CFG.num_partitions-1:0][QUOTA_W-1:0] ovf_count_o,
    output logic        [CFG.num_partitions-1:0]              irq_o,

    // partition reset
    output logic [CFG.num_partitions-1:0] part_reset_o,
    input  logic [CFG.num_partitions-1:0] part_idle_i,

    // alarm
    input  alarm_vec_t alarm_i,
    output logic       alarm_o,

    // entropy health
    input  logic entropy_fail_i,
    output logic entropy_clear_o,

    // charge counters
    input  cost_t [CFG.num_partitions-1:0] busy_i,
    input  cost_t [CFG.num_partitions-1:0] charged_i,
    output logic  [CFG.num_partitions-1:0] charge_clear_o,

    // key ownership
    output key_owner_t    [CFG.num_key_slots-1:0] key_owner_o,
    input  logic          [CFG.num_key_slots-1:0] key_valid_i,
    output key_zero_req_t                         owner_zero_o,
    input  logic                                  owner_zero_ready_i,
    input  key_zero_rsp_t                         owner_zero_rsp_i
);


  localparam int unsigned PARTS = CFG.num_partitions;
  localparam int unsigned WINDOWS = CFG.num_windows;
  localparam int unsigned SLOTS = CFG.num_key_slots;
  localparam int unsigned QUANTUM_W = 24;
  localparam logic [1:0] RESET_SETTLE = 2'd2;  // cycles before part_idle_i is trusted
  localparam logic [QUOTA_W-1:0] QUOTA_MAX = QUOTA_W'(8);
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET = QUANTUM_W'(4096);

  // key owner fields
  localparam int unsigned OWNER_ASSIGNED = 7;
  localparam int unsigned OWNER_VALID = 8;
  localparam int unsigned OWNER_BUSY = 31;

  // window limit-high fields
  localparam int unsigned WINDOW_READ = 16;
  localparam int unsigned WINDOW_WRITE = 17;

  typedef logic [REG_DATA_W-1:0] word_t;
  typedef logic [REG_DATA_W/8-1:0] strobe_t;
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;

  typedef enum logic [4:0] {
    R_NONE,
    R_ID,
    R_BUILD,
    R_CTRL,
    R_STATUS,
    R_ALARM_CAUSE,
    R_ALARM_CLEAR,
    R_ENTROPY_STATUS,
    R_ENTROPY_CLEAR,
    R_PART_RESET,
    R_PART_RESET_DONE,
    R_BASE_QUANTUM,
    R_ALARM_PART,
    R_CHARGE_CLEAR,
    R_CHARGE,
    R_WEIGHT,
    R_QUOTA,
    R_WINDOW,
    R_KEY_OWNER
  } register_e;

  typedef struct packed {
    register_e  kind;
    slot_id_t   index;   // partition or key slot
    logic [1:0] window;
    logic [1:0] field;   // window: base low, base high, limit low, limit high
  } decode_t;

  // charge counter fields
  localparam logic [1:0] BUSY_LO = 2'd0;
  localparam logic [1:0] BUSY_HI = 2'd1;
  localparam logic [1:0] CHARGED_LO = 2'd2;
  localparam logic [1:0] CHARGED_HI = 2'd3;

  function automatic word_t merge(word_t old_value, word_t data, strobe_t strobe);
    word_t result = old_value;
    for (int b = 0; b < REG_DATA_W / 8; b++) begin
      if (strobe[b]) begin
        result[b*8+:8] = data[b*8+:8];
      end
    end
    return result;
  endfunction

  function automatic decode_t decode(apb_addr_t address);
    decode_t   result = '0;
    apb_addr_t word_address = address;
    apb_addr_t window_offset = word_address - REG_WINDOW_BASE;
    result.kind = R_NONE;
    unique case (word_address)
      REG_ID: result.kind = R_ID;
      REG_BUILD: result.kind = R_BUILD;
      REG_CTRL: result.kind = R_CTRL;
      REG_STATUS: result.kind = R_STATUS;
      REG_ALARM_CAUSE: result.kind = R_ALARM_CAUSE;
      REG_ALARM_CLEAR: result.kind = R_ALARM_CLEAR;
      REG_ENTROPY_STATUS: result.kind = R_ENTROPY_STATUS;
      REG_ENTROPY_CLEAR: result.kind = R_ENTROPY_CLEAR;
      REG_PART_RESET: result.kind = R_PART_RESET;
      REG_PART_RESET_DONE: result.kind = R_PART_RESET_DONE;
      REG_BASE_QUANTUM: result.kind = R_BASE_QUANTUM;
      REG_ALARM_PART: result.kind = R_ALARM_PART;
      REG_CHARGE_CLEAR: result.kind = R_CHARGE_CLEAR;
      default: begin
        if (word_address >= REG_KEY_OWNER_BASE) begin
          result.index = slot_id_t'((word_address - REG_KEY_OWNER_BASE) >> 2);
          if (int'(result.index) < SLOTS) result.kind = R_KEY_OWNER;
        end else if (word_address[APB_ADDR_W-1:7] == REG_CHARGE_BASE[APB_ADDR_W-1:7]) begin
          result.index = slot_id_t'(word_address[6:4]);
          result.field = word_address[3:2];
          if (int'(result.index) < PARTS) result.kind = R_CHARGE;
        end else if (word_address >= REG_WINDOW_BASE &&
                     window_offset < apb_addr_t'(64 * MAX_PARTITIONS)) begin
          result.index  = slot_id_t'(window_offset[8:6]);
          result.window = window_offset[5:4];
          result.field  = window_offset[3:2];
          if (int'(result.index) < PARTS && int'(result.window) < WINDOWS) begin
            result.kind = R_WINDOW;
          end
        end else if (word_address >= REG_QUOTA_BASE &&
                     word_address < REG_QUOTA_BASE + apb_addr_t'(4 * MAX_PARTITIONS)) begin
          result.index = slot_id_t'((word_address - REG_QUOTA_BASE) >> 2);
          if (int'(result.index) < PARTS) result.kind = R_QUOTA;
        end else if (word_address >= REG_WEIGHT_BASE &&
                     word_address < REG_WEIGHT_BASE + apb_addr_t'(4 * MAX_PARTITIONS)) begin
          result.index = slot_id_t'((word_address - REG_WEIGHT_BASE) >> 2);
          if (int'(result.index) < PARTS) result.kind = R_WEIGHT;
        end
      end
    endcase
    return result;
  endfunction

  // MANAGEMENT STATE
  logic                                            halt_on_alarm_q;
  logic       [   QUANTUM_W-1:0]                   quantum_q;
  logic       [       PARTS-1:0][    WEIGHT_W-1:0] weight_q;
  logic       [       PARTS-1:0][     QUOTA_W-1:0] quota_q;
  window_t    [       PARTS-1:0][     WINDOWS-1:0] window_q;
  logic       [ALARM_CAUSES-1:0]                   cause_q;
  logic       [       PARTS-1:0][ALARM_CAUSES-1:0] part_cause_q;
  logic       [       PARTS-1:0]                   reset_q;
  logic       [       PARTS-1:0]                   reset_done_q;
  key_owner_t [       SLOTS-1:0]                   owner_q;
  logic       [       PARTS-1:0][     COST_W-33:0] busy_high_q;  // high half at the last low read
  logic       [       PARTS-1:0][     COST_W-33:0] charged_high_q;

  // owner change in flight
  logic                                            change_q;
  logic                                            change_request_q;
  slot_id_t                                        change_slot_q;
  key_owner_t                                      change_owner_q;
  part_id_t                                        change_old_q;

  // APB
  // Every access completes in its first access cycle. The address is decoded and registered in the
  // setup phase, where only the registers that the hardware changes are read, because the address
  // arrives late in that cycle. Settings and the kept high halves of the counters change only
  // through this port and never between a read's two phases, so they are read in the access phase
  // from the registered decode, as is the key-owner table.
  apb_addr_t                                       aligned_address;
  decode_t                                         address_decode;
  decode_t                                         decode_q;  // this transfer, from its setup phase
  logic                                            setup;
  word_t                                           read_q;
  logic                                            error_q;
  logic                                            access;
  logic                                            write_access;
  logic                                            write_error;
  word_t                                           current;
  logic       [   QUANTUM_W-1:0]                   merged;  // wide enough for every rule
  word_t                                           written;

  assign aligned_address = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign address_decode = decode(aligned_address);
  assign setup = psel_i && !penable_i;
  assign pready_o = rst_ni;
  assign access = psel_i && penable_i && rst_ni;
  assign write_access = access && pwrite_i;

  // SETUP-PHASE READ VALUES
  // These registers are matched on the address bits themselves rather than through the decode's
  // priority chain. Their addresses are single words or one aligned block, so at most one match
  // is high and the value is an OR of the matched words.
  logic              in_charge_block;
  logic  [PARTS-1:0] busy_low_match;
  logic  [PARTS-1:0] charged_low_match;
  word_t             status_word;
  word_t             live_value;

  assign in_charge_block = aligned_address[APB_ADDR_W-1:7] == REG_CHARGE_BASE[APB_ADDR_W-1:7];

  for (genvar p = 0; p < PARTS; p++) begin : g_low_match
    assign busy_low_match[p] = in_charge_block && aligned_address[6:4] == 3'(p) &&
        aligned_address[3:2] == BUSY_LO;
    assign charged_low_match[p] = in_charge_block && aligned_address[6:4] == 3'(p) &&
        aligned_address[3:2] == CHARGED_LO;
  end

  always_comb begin
    status_word = '0;
    status_word[0] = |cause_q;
    status_word[1] = entropy_fail_i;
    status_word[2] = change_q;
    status_word[8+:PARTS] = reset_q;
    status_word[16+:PARTS] = halt_o;
  end

  always_comb begin
    live_value = '0;
    if (aligned_address == REG_STATUS) live_value |= status_word;
    if (aligned_address == REG_ALARM_CAUSE) live_value |= word_t'(cause_q);
    if (aligned_address == REG_ENTROPY_STATUS) live_value |= word_t'(entropy_fail_i);
    if (aligned_address == REG_PART_RESET) live_value |= word_t'(reset_q);
    if (aligned_address == REG_PART_RESET_DONE) live_value |= word_t'(reset_done_q);
    if (aligned_address == REG_ALARM_PART) live_value |= word_t'(part_cause_q);
    for (int p = 0; p < PARTS; p++) begin
      if (busy_low_match[p]) live_value |= busy_i[p][31:0];
      if (charged_low_match[p]) live_value |= charged_i[p][31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
      read_q   <= '0;
      error_q  <= 1'b0;
    end else if (setup) begin
      decode_q <= address_decode;
      read_q   <= live_value;
      error_q  <= pwrite_i ? write_error : (address_decode.kind == R_NONE);
    end
  end

  // ACCESS-PHASE READ VALUES
  function automatic word_t window_word(window_t window, logic [1:0] field);
    word_t value = '0;
    unique case (field)
      2'd0: value = window.base[31:0];
      2'd1: value[AXI_ADDR_W-33:0] = window.base[AXI_ADDR_W-1:32];
      2'd2: value = window.limit[31:0];
      default: begin
        value[AXI_ADDR_W-33:0] = window.limit[AXI_ADDR_W-1:32];
        value[WINDOW_READ] = window.read;
        value[WINDOW_WRITE] = window.write;
      end
    endcase
    return value;
  endfunction

  word_t held_value;

  always_comb begin
    automatic int unsigned index = int'(decode_q.index);
    held_value = '0;
    unique case (decode_q.kind)
      R_ID: held_value = SRG_ID_VALUE;
      R_BUILD: begin
        held_value[3:0]   = 4'(CFG.num_cores);
        held_value[7:4]   = 4'(CFG.num_pe);
        held_value[11:8]  = 4'(CFG.num_partitions);
        held_value[15:12] = 4'(CFG.max_operand_bits / 1024);
      end
      R_CTRL: held_value[0] = halt_on_alarm_q;
      R_BASE_QUANTUM: held_value[QUANTUM_W-1:0] = quantum_q;
      R_WEIGHT, R_QUOTA, R_WINDOW, R_CHARGE: begin
        for (int p = 0; p < PARTS; p++) begin
          if (index == p) begin
            if (decode_q.kind == R_CHARGE) begin
              unique case (decode_q.field)
                BUSY_HI: held_value[COST_W-33:0] = busy_high_q[p];
                CHARGED_HI: held_value[COST_W-33:0] = charged_high_q[p];
                default: held_value = '0;
              endcase
            end else if (decode_q.kind == R_WEIGHT) begin
              held_value[WEIGHT_W-1:0] = weight_q[p];
            end else if (decode_q.kind == R_QUOTA) begin
              held_value[QUOTA_W-1:0] = quota_q[p];
            end else begin
              held_value = window_word(window_q[p][decode_q.window], decode_q.field);
            end
          end
        end
      end
      default: held_value = '0;
    endcase
  end

  // KEY-OWNER READ
  word_t owner_value;

  always_comb begin
    automatic int unsigned slot = int'(decode_q.index);
    owner_value = '0;
    if (decode_q.kind == R_KEY_OWNER) begin
      owner_value[PART_ID_W-1:0] = owner_q[slot].owner;
      owner_value[OWNER_ASSIGNED] = owner_q[slot].assigned;
      owner_value[OWNER_VALID] = key_valid_i[slot];
      owner_value[OWNER_BUSY] = change_q && change_slot_q == decode_q.index;
    end
  end

  // WRITE CHECKS
  // Only the registers with a value rule are merged under the strobes in the setup phase. The
  // written value itself is merged in the access phase.
  always_comb begin
    automatic int unsigned index = int'(address_decode.index);
    current = '0;
    unique case (address_decode.kind)
      R_BASE_QUANTUM: current[QUANTUM_W-1:0] = quantum_q;
      R_WEIGHT, R_QUOTA: begin
        for (int p = 0; p < PARTS; p++) begin
          if (index == p) begin
            if (address_decode.kind == R_WEIGHT) begin
              current[WEIGHT_W-1:0] = weight_q[p];
            end else begin
              current[QUOTA_W-1:0] = quota_q[p];
            end
          end
        end
      end
      default: current = '0;
    endcase
  end

  assign merged = QUANTUM_W'(merge(current, pwdata_i, pstrb_i));

  always_comb begin
    write_error = 1'b0;
    unique case (address_decode.kind)
      R_NONE: write_error = 1'b1;
      R_BASE_QUANTUM: write_error = (merged[QUANTUM_W-1:0] == '0);
      R_WEIGHT: write_error = (merged[WEIGHT_W-1:0] == '0);
      R_QUOTA: write_error = (merged[QUOTA_W-1:0] == '0) || (merged[QUOTA_W-1:0] > QUOTA_MAX);
      R_KEY_OWNER: begin
        write_error = change_q ||
            (pstrb_i[0] && pwdata_i[OWNER_ASSIGNED] && int'(pwdata_i[PART_ID_W-1:0]) >= PARTS);
      end
      default: write_error = 1'b0;
    endcase
  end

  assign prdata_o  = (access && !pwrite_i) ? (read_q | held_value | owner_value) : '0;
  assign pslverr_o = access && error_q;

  logic  write_ok;
  // verilator lint_off UNUSEDSIGNAL
  // Small builds use only the low bits of a start or clear write.
  word_t bits;  // written data under the strobes, for clear and start bits
  // verilator lint_on UNUSEDSIGNAL

  assign write_ok = write_access && !error_q;
  assign bits = merge('0, pwdata_i, pstrb_i);

  // SETTINGS
  assign written = merge(held_value, pwdata_i, pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_on_alarm_q <= 1'b0;
      quantum_q <= QUANTUM_RESET;
      weight_q <= {PARTS{WEIGHT_RESET}};
      quota_q <= {PARTS{QUOTA_MAX}};
      window_q <= '0;
    end else if (write_ok) begin
      unique case (decode_q.kind)
        R_CTRL: halt_on_alarm_q <= written[0];
        R_BASE_QUANTUM: quantum_q <= written[QUANTUM_W-1:0];
        R_WEIGHT: weight_q[decode_q.index[PART_ID_W-1:0]] <= written[WEIGHT_W-1:0];
        R_QUOTA: quota_q[decode_q.index[PART_ID_W-1:0]] <= written[QUOTA_W-1:0];
        R_WINDOW: begin
          unique case (decode_q.field)
            2'd0: begin
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window].base[31:0] <= written;
            end
            2'd1: begin
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window]
                  .base[AXI_ADDR_W-1:32] <= written[AXI_ADDR_W-33:0];
            end
            2'd2: begin
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window].limit[31:0] <= written;
            end
            default: begin
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window]
                  .limit[AXI_ADDR_W-1:32] <= written[AXI_ADDR_W-33:0];
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window].read <= written[WINDOW_READ];
              window_q[decode_q.index[PART_ID_W-1:0]][decode_q.window].write
                  <= written[WINDOW_WRITE];
            end
          endcase
        end
        default: ;
      endcase
    end
  end

  assign window_o = window_q;
  assign base_quantum_o = cost_t'(quantum_q);

  for (genvar p = 0; p < PARTS; p++) begin : g_part_cfg
    assign part_cfg_o[p].weight = weight_q[p];
    assign part_cfg_o[p].quota  = quota_q[p];
  end

  logic entropy_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entropy_clear_q <= 1'b0;
    end else begin
      entropy_clear_q <= write_ok && decode_q.kind == R_ENTROPY_CLEAR && bits[0];
    end
  end

  assign entropy_clear_o = entropy_clear_q;

  // CHARGE COUNTERS
  // The clear leaves unregistered so that a read in the very next transfer returns zero. A low-half
  // read keeps the high half of the same count for the high-half read that follows.
  assign charge_clear_o  = (write_ok && decode_q.kind == R_CHARGE_CLEAR) ? bits[PARTS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_high_q <= '0;
      charged_high_q <= '0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        if (setup && !pwrite_i && busy_low_match[p]) begin
          busy_high_q[p] <= busy_i[p][COST_W-1:32];
        end
        if (setup && !pwrite_i && charged_low_match[p]) begin
          charged_high_q[p] <= charged_i[p][COST_W-1:32];
        end
      end
    end
  end

  // ALARM
  // A cause raised in the same cycle as its clear stays set.
  logic [ALARM_CAUSES-1:0] clear_cause;
  logic [PARTS-1:0][ALARM_CAUSES-1:0] clear_part_cause;
  logic [ALARM_CAUSES-1:0] raise_cause;
  logic [PARTS-1:0][ALARM_CAUSES-1:0] raise_part_cause;

  always_comb begin
    clear_cause = '0;
    clear_part_cause = '0;
    if (write_ok && decode_q.kind == R_ALARM_CLEAR) begin
      clear_cause = bits[ALARM_CAUSES-1:0];
      clear_part_cause = {PARTS{bits[ALARM_CAUSES-1:0]}};
    end
    if (write_ok && decode_q.kind == R_ALARM_PART) begin
      clear_part_cause = bits[PARTS*ALARM_CAUSES-1:0];
    end
    for (int c = 0; c < ALARM_CAUSES; c++) begin
      raise_cause[c] = |alarm_i[c];
      for (int p = 0; p < PARTS; p++) begin
        raise_part_cause[p][c] = alarm_i[c][p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      part_cause_q <= '0;
    end else begin
      cause_q <= (cause_q & ~clear_cause) | raise_cause;
      part_cause_q <= (part_cause_q & ~clear_part_cause) | raise_part_cause;
    end
  end

  assign alarm_o = |cause_q;

  for (genvar p = 0; p < PARTS; p++) begin : g_halt
    assign halt_o[p] = halt_on_alarm_q && (|part_cause_q[p]);
  end

  // PARTITION RESET
  logic [PARTS-1:0] page_clear;

  for (genvar p = 0; p < PARTS; p++) begin : g_reset
    logic [1:0] settle_q;
    logic start;

    assign start = write_ok && decode_q.kind == R_PART_RESET && bits[p];
    assign page_clear[p] = reset_q[p] && settle_q == RESET_SETTLE && part_idle_i[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reset_q[p] <= 1'b0;
        reset_done_q[p] <= 1'b0;
        settle_q <= '0;
      end else begin
        if (start && !reset_q[p]) begin
          reset_q[p] <= 1'b1;
          reset_done_q[p] <= 1'b0;
          settle_q <= '0;
        end else if (page_clear[p]) begin
          reset_q[p] <= 1'b0;
          reset_done_q[p] <= 1'b1;
        end else begin
          if (reset_q[p] && settle_q != RESET_SETTLE) begin
            settle_q <= settle_q + 1'b1;
          end
          if (write_ok && decode_q.kind == R_PART_RESET_DONE && bits[p]) begin
            reset_done_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  assign part_reset_o = reset_q;

  // KEY OWNERSHIP
  // A slot that changes hands or is released keeps its old owner until the key store has
  // zeroized it and read it back, so the old key can never run under the new owner.
  logic       owner_write;
  key_owner_t owner_written;
  key_owner_t owner_now;

  assign owner_write = write_ok && decode_q.kind == R_KEY_OWNER && pstrb_i[0];
  assign owner_written.assigned = pwdata_i[OWNER_ASSIGNED];
  assign owner_written.owner = pwdata_i[PART_ID_W-1:0];

  // The addressed owner is read in the access phase from the slot registered in the setup phase,
  // to keep the 512-way mux off the path from the address. No owner changes between the two
  // phases, because a change in flight refuses owner writes.
  assign owner_now = owner_q[decode_q.index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      change_q <= 1'b0;
      change_request_q <= 1'b0;
      change_slot_q <= '0;
      change_owner_q <= '0;
      change_old_q <= '0;
    end else begin
      if (owner_write) begin
        if (!owner_now.assigned) begin
          if (owner_written.assigned) begin
            owner_q[decode_q.index] <= owner_written;
          end
        end else if (!owner_written.assigned || owner_written.owner != owner_now.owner) begin
          change_q <= 1'b1;
          change_request_q <= 1'b1;
          change_slot_q <= decode_q.index;
          change_owner_q <= owner_written;
          change_old_q <= owner_now.owner;
        end
      end
      if (change_request_q && owner_zero_ready_i) begin
        change_request_q <= 1'b0;
      end
      if (change_q && owner_zero_rsp_i.done) begin
        change_q <= 1'b0;
        if (owner_zero_rsp_i.ok) begin
          owner_q[change_slot_q] <= change_owner_q;
        end
      end
    end
  end

  assign key_owner_o = owner_q;

  always_comb begin
    owner_zero_o = '0;
    owner_zero_o.valid = change_request_q;
    owner_zero_o.part = change_old_q;
    owner_zero_o.first = change_slot_q;
    owner_zero_o.length = KEY_LEN_W'(1);
  end

  // PARTITION PAGES
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, page_awprot_i, page_arprot_i, paddr_i[1:0],
                           owner_zero_rsp_i.refused};

  srg_regs_page #(
      .CFG(CFG)
  ) u_page (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .awvalid_i       (page_awvalid_i),
      .awready_o       (page_awready_o),
      .awaddr_i        (page_awaddr_i),
      .wvalid_i        (page_wvalid_i),
      .wready_o        (page_wready_o),
      .wdata_i         (page_wdata_i),
      .wstrb_i         (page_wstrb_i),
      .bvalid_o        (page_bvalid_o),
      .bready_i        (page_bready_i),
      .bresp_o         (page_bresp_o),
      .arvalid_i       (page_arvalid_i),
      .arready_o       (page_arready_o),
      .araddr_i        (page_araddr_i),
      .rvalid_o        (page_rvalid_o),
      .rready_i        (page_rready_i),
      .rdata_o         (page_rdata_o),
      .rresp_o         (page_rresp_o),
      .in_reset_i      (reset_q),
      .clear_i         (page_clear),
      .ring_cfg_o      (ring_cfg_o),
      .ring_state_i    (ring_state_i),
      .ring_event_i    (ring_event_i),
      .inflight_i      (inflight_i),
      .resume_o        (resume_o),
      .ovf_push_valid_i(ovf_push_valid_i),
      .ovf_push_i      (ovf_push_i),
      .ovf_count_o     (ovf_count_o),
      .irq_o           (irq_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  key_owner_t owner_changing;
  assign owner_changing = owner_q[change_slot_q];

  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);
  a_apb_setup_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(psel_i));
  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));
  a_held_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
      {halt_on_alarm_q, quantum_q, weight_q, quota_q, window_q}
  ));
  a_high_half_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup && !(address_decode.kind == R_CHARGE && !address_decode.field[0]) |=> $stable(
      {busy_high_q, charged_high_q}
  ));
  // An access phase left over from reset has no setup phase, so only real transfers are checked.
  a_apb_zero_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && $past(
      psel_i && !penable_i
  ) |-> pready_o);
  a_owner_change_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    change_q && !owner_zero_rsp_i.done |=> $stable(
      owner_changing
  ));
  a_owner_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner_zero_rsp_i.done |-> change_q && !change_request_q);
  a_owner_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner_zero_o.valid && !owner_zero_ready_i |=> owner_zero_o.valid && $stable(
      owner_zero_o
  ));
  for (genvar p = 0; p < PARTS; p++) begin : g_check_reset
    a_reset_until_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(reset_q[p]) |-> reset_done_q[p]);
    a_reset_waits_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        reset_q[p]
    ) |-> $past(
        part_idle_i[p]
    ));
  end
`endif

endmodule
