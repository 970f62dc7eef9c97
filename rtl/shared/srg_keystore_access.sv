// Phase multiplexer, ownership check and response registers around the key store's slot RAM.
module srg_keystore_access
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type key_req_t = srg_pkg::key_req_t,
    parameter type key_rsp_t = srg_pkg::key_rsp_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input frame_phase_t phase_i,

    // core ports, one phase each, and the shared phase
    input  key_req_t   [    CFG.num_cores-1:0] core_req_i,
    output key_rsp_t   [    CFG.num_cores-1:0] core_rsp_o,
    input  key_req_t                           shared_req_i,
    output logic                               shared_gnt_o,
    output key_rsp_t                           shared_rsp_o,
    input  key_owner_t [CFG.num_key_slots-1:0] owner_i,

    // zeroization engine
    input logic engine_active_i,  // writing or reading, owns the shared phase
    input logic engine_issue_i,
    input logic engine_write_i,
    input part_id_t engine_part_i,
    input slot_id_t engine_slot_i,
    input logic [SLOT_WORD_W-1:0] engine_word_i,
    input logic engine_fail_i,  // a zeroization ends with a nonzero read-back
    output key_rsp_t response_o,
    output logic response_engine_o,  // the response is the engine's
    output logic engine_in_flight_o,  // an engine access still before its response

    // slot RAM
    output logic                         ram_enable_o,
    output logic                         ram_write_o,
    output slot_id_t                     ram_slot_o,
    output logic       [SLOT_WORD_W-1:0] ram_word_o,
    output host_word_t                   ram_wdata_o,
    input  host_word_t                   ram_rdata_i,

    output alarm_vec_t alarm_o
);

  localparam int unsigned NUM_CORES = CFG.num_cores;

  // request as it leaves the phase multiplexer
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   from_core;
    logic                   from_engine;
    frame_phase_t           phase;
    part_id_t               part;
    slot_id_t               slot;
    logic [SLOT_WORD_W-1:0] word;
    host_word_t             wdata;
  } access_t;

  // request tag while the RAM reads
  typedef struct packed {
    logic         valid;
    logic         write;
    logic         owned;
    logic         from_core;
    logic         from_engine;
    frame_phase_t phase;
  } pipe_tag_t;

  // PHASE MULTIPLEXER
  access_t access;

  assign shared_gnt_o = rst_ni && (phase_i == FRAME_SHARED_PHASE) && !engine_active_i;

  always_comb begin
    access = '0;
    access.phase = phase_i;
    if (engine_issue_i) begin
      access.valid = 1'b1;
      access.from_engine = 1'b1;
      access.write = engine_write_i;
      access.part = engine_part_i;
      access.slot = engine_slot_i;
      access.word = engine_word_i;
      access.wdata = '0;
    end else if (phase_i == FRAME_SHARED_PHASE) begin
      access.valid = shared_req_i.valid && shared_gnt_o;
      access.write = shared_req_i.write;
      access.part  = shared_req_i.part;
      access.slot  = shared_req_i.slot;
      access.word  = shared_req_i.word;
      access.wdata = shared_req_i.wdata;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (int'(phase_i) == c) begin
          access.valid = core_req_i[c].valid;
          access.from_core = 1'b1;
          access.write = core_req_i[c].write;
          access.part = core_req_i[c].part;
          access.slot = core_req_i[c].slot;
          access.word = core_req_i[c].word;
          access.wdata = core_req_i[c].wdata;
        end
      end
    end
  end

  // RAM PIPELINE
  // Request in cycle t, ownership check and RAM access in t+1, data in t+2, registered response
  // in t+3. The check sits in the cycle of the write, so an owner change can never fall between.
  access_t   stage1_q;
  logic      stage1_owned;
  pipe_tag_t stage2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q <= access;
      stage2_q.valid <= stage1_q.valid;
      stage2_q.write <= stage1_q.write;
      stage2_q.owned <= stage1_owned;
      stage2_q.from_core <= stage1_q.from_core;
      stage2_q.from_engine <= stage1_q.from_engine;
      stage2_q.phase <= stage1_q.phase;
    end
  end

  assign stage1_owned = owner_i[stage1_q.slot].assigned &&
      (owner_i[stage1_q.slot].owner == stage1_q.part);
  assign ram_enable_o = stage1_q.valid && stage1_owned;
  assign ram_write_o = stage1_q.write;
  assign ram_slot_o = stage1_q.slot;
  assign ram_word_o = stage1_q.word;
  assign ram_wdata_o = stage1_q.wdata;
  assign engine_in_flight_o = (stage1_q.valid && stage1_q.from_engine) ||
      (stage2_q.valid && stage2_q.from_engine);

  // RESPONSE
  key_rsp_t     response_q;
  frame_phase_t response_phase_q;
  logic         response_core_q;
  logic         response_engine_q;
  logic         response_shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
      response_phase_q <= '0;
      response_core_q <= 1'b0;
      response_engine_q <= 1'b0;
      response_shared_q <= 1'b0;
    end else begin
      response_q.valid  <= stage2_q.valid;
      response_q.error  <= stage2_q.valid && !stage2_q.owned;
      response_q.rdata  <= (stage2_q.valid && stage2_q.owned && !stage2_q.write) ? ram_rdata_i : '0;
      response_phase_q  <= stage2_q.phase;
      response_core_q   <= stage2_q.valid && stage2_q.from_core;
      response_engine_q <= stage2_q.valid && stage2_q.from_engine;
      response_shared_q <= stage2_q.valid && !stage2_q.from_core && !stage2_q.from_engine;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_rsp
    assign core_rsp_o[c] = (response_core_q && int'(response_phase_q) == c) ? response_q : '0;
  end
  assign shared_rsp_o = response_shared_q ? response_q : '0;
  assign response_o = response_q;
  assign response_engine_o = response_engine_q;

  // ALARMS
  alarm_vec_t alarm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_q <= '0;
    end else begin
      alarm_q <= '0;
      if (stage1_q.valid && stage1_q.from_core && !stage1_owned) begin
        alarm_q[ALARM_OWNER][stage1_q.part] <= 1'b1;
      end
      if (engine_fail_i) begin
        alarm_q[ALARM_ZEROIZE][engine_part_i] <= 1'b1;
      end
    end
  end

  assign alarm_o = alarm_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_check_core
    a_core_own_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_req_i[c].valid |-> int'(phase_i) == c);
    a_core_rsp_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_req_i[c].valid |-> ##KEY_RSP_LATENCY core_rsp_o[c].valid);
  end
  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_enable_o && stage1_q.write |->
      owner_i[stage1_q.slot].assigned && owner_i[stage1_q.slot].owner == stage1_q.part);
  a_refused_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_q.error |-> response_q.rdata == '0);
  a_engine_writes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access.from_engine |-> access.wdata == '0);
  a_shared_on_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shared_gnt_o |-> phase_i == FRAME_SHARED_PHASE);
`endif

endmodule
