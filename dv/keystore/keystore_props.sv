// Port-level ownership and zeroization properties of srg_keystore, bound into its testbench.
module srg_keystore_props
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input frame_phase_t                                         phase_i,
    input key_req_t      [    CFG.num_cores-1:0]                core_req_i,
    input key_rsp_t      [    CFG.num_cores-1:0]                core_rsp_o,
    input key_req_t                                             shared_req_i,
    input logic                                                 shared_gnt_o,
    input key_rsp_t                                             shared_rsp_o,
    input key_owner_t    [CFG.num_key_slots-1:0]                owner_i,
    input key_zero_req_t                                        job_zero_req_i,
    input logic                                                 job_zero_ready_o,
    input key_zero_rsp_t                                        job_zero_rsp_o,
    input key_zero_req_t                                        owner_zero_req_i,
    input logic                                                 owner_zero_ready_o,
    input key_zero_rsp_t                                        owner_zero_rsp_o,
    // record table, with the write grant that has not yet reached it
    input logic          [CFG.num_key_slots-1:0]                live_i,
    input logic          [CFG.num_key_slots-1:0][KEY_LEN_W-1:0] length_i,
    input logic                                                 grant_write_i,
    input slot_id_t                                             grant_slot_i,
    input logic          [        KEY_LEN_W-1:0]                grant_length_i
);

  localparam int unsigned NumCores = CFG.num_cores;
  localparam int unsigned NumSlots = CFG.num_key_slots;
  localparam int unsigned Ports = NumCores + 1;  // cores, then the shared port
  localparam int unsigned PortW = $clog2(Ports + 1);
  localparam int unsigned Words = NumSlots * SLOT_WORDS;

  typedef logic [PortW-1:0] port_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    port_t                  port;
    part_id_t               part;
    slot_id_t               slot;
    logic [SLOT_WORD_W-1:0] word;
    host_word_t             wdata;
    logic                   owned;
  } access_t;

  function automatic logic owns(slot_id_t slot, part_id_t part);
    return owner_i[slot].assigned && owner_i[slot].owner == part;
  endfunction

  function automatic logic in_range(key_zero_req_t request, slot_id_t slot);
    return slot >= request.first && {1'b0, slot} < {1'b0, request.first} + 10'(request.length);
  endfunction

  // ACCESS OF THIS CYCLE
  access_t access;

  always_comb begin
    access = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (32'(phase_i) == c && core_req_i[c].valid) begin
        access = '{
            1'b1,
            core_req_i[c].write,
            port_t'(c),
            core_req_i[c].part,
            core_req_i[c].slot,
            core_req_i[c].word,
            core_req_i[c].wdata,
            owns(core_req_i[c].slot, core_req_i[c].part)
        };
      end
    end
    if (shared_req_i.valid && shared_gnt_o) begin
      access = '{
          1'b1,
          shared_req_i.write,
          port_t'(NumCores),
          shared_req_i.part,
          shared_req_i.slot,
          shared_req_i.word,
          shared_req_i.wdata,
          owns(shared_req_i.slot, shared_req_i.part)
      };
    end
  end

  // SHADOW MEMORY
  // A write lands when its partition owned the slot in the request cycle and the next, and is
  // refused when it owned it in neither. Anything between leaves the word unknown.
  host_word_t shadow[Words];
  logic known[Words];
  logic zeroing[NumSlots];
  logic owned_any[NumSlots];  // the zeroizing partition owned the slot at some point
  logic zero_active_q;
  logic zero_dirty_q;  // a port write landed in the range while it was zeroized
  key_zero_req_t zero_q;
  access_t stage1_q;
  access_t stage2_q;
  access_t stage3_q;
  logic refused2_q;
  logic refused3_q;
  logic granted2_q;
  logic granted3_q;
  logic expect2_known_q;
  logic expect3_known_q;
  host_word_t expect2_q;
  host_word_t expect3_q;
  logic stage1_refused;
  logic stage1_granted;
  logic zero_take;
  key_zero_req_t zero_taken;
  key_zero_rsp_t zero_rsp;
  int unsigned stage1_address;

  assign stage1_refused = !stage1_q.owned && !owns(stage1_q.slot, stage1_q.part);
  assign stage1_granted = stage1_q.owned && owns(stage1_q.slot, stage1_q.part);
  assign stage1_address = 32'(stage1_q.slot) * SLOT_WORDS + 32'(stage1_q.word);
  assign zero_take = (owner_zero_req_i.valid && owner_zero_ready_o)
                  || (job_zero_req_i.valid && job_zero_ready_o);
  assign zero_taken = (owner_zero_req_i.valid && owner_zero_ready_o) ? owner_zero_req_i
                                                                      : job_zero_req_i;
  assign zero_rsp = owner_zero_rsp_o.done ? owner_zero_rsp_o : job_zero_rsp_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      refused2_q <= 1'b0;
      refused3_q <= 1'b0;
      granted2_q <= 1'b0;
      granted3_q <= 1'b0;
      expect2_known_q <= 1'b0;
      expect3_known_q <= 1'b0;
      expect2_q <= '0;
      expect3_q <= '0;
      zero_active_q <= 1'b0;
      zero_dirty_q <= 1'b0;
      zero_q <= '0;
      for (int a = 0; a < Words; a++) known[a] <= 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        zeroing[s]   <= 1'b0;
        owned_any[s] <= 1'b0;
      end
    end else begin
      stage1_q <= access;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
      refused2_q <= stage1_refused;
      refused3_q <= refused2_q;
      granted2_q <= stage1_granted;
      granted3_q <= granted2_q;
      expect2_q <= shadow[stage1_address];
      expect2_known_q <= known[stage1_address] && !zeroing[stage1_q.slot];
      expect3_q <= expect2_q;
      expect3_known_q <= expect2_known_q;

      // port writes
      if (stage1_q.valid && stage1_q.write) begin
        if (stage1_granted) begin
          shadow[stage1_address] <= stage1_q.wdata;
          known[stage1_address]  <= 1'b1;
        end else if (!stage1_refused) begin
          known[stage1_address] <= 1'b0;
        end
        if (zero_active_q && in_range(zero_q, stage1_q.slot) && !stage1_refused) begin
          zero_dirty_q <= 1'b1;
        end
      end

      // zeroization
      if (zero_take) begin
        zero_active_q <= 1'b1;
        zero_dirty_q  <= 1'b0;
        zero_q        <= zero_taken;
        for (int s = 0; s < NumSlots; s++) begin
          zeroing[s]   <= in_range(zero_taken, slot_id_t'(s));
          owned_any[s] <= owns(slot_id_t'(s), zero_taken.part);
        end
      end else if (zero_active_q) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (owns(slot_id_t'(s), zero_q.part)) owned_any[s] <= 1'b1;
        end
        if (zero_rsp.done) begin
          zero_active_q <= 1'b0;
          for (int s = 0; s < NumSlots; s++) begin
            zeroing[s] <= 1'b0;
            if (zeroing[s]) begin
              for (int w = 0; w < SLOT_WORDS; w++) begin
                if (zero_rsp.ok && !zero_rsp.refused && !zero_dirty_q) begin
                  shadow[s*SLOT_WORDS+w] <= '0;
                  known[s*SLOT_WORDS+w]  <= 1'b1;
                end else if (owned_any[s]) begin
                  known[s*SLOT_WORDS+w] <= 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  // PROPERTIES
  key_rsp_t [Ports-1:0] response;

  assign response = {shared_rsp_o, core_rsp_o};

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic asked;

    assign asked = stage3_q.valid && stage3_q.port == port_t'(port);

    response_only_when_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) response[port].valid == asked);

    refused_is_silent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      asked && refused3_q |-> response[port].error && response[port].rdata == '0);

    owned_is_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      asked && granted3_q |-> !response[port].error);

    read_returns_last_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      asked && granted3_q && !stage3_q.write && expect3_known_q
        |-> response[port].rdata == expect3_q);
  end

  zero_done_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_rsp.done |-> zero_active_q);

  // RECORDS NEVER OVERLAP
  // Headers in slot order, each must lie at or past the end of every live record below it.
  logic records_overlap;

  always_comb begin
    int unsigned reach;
    records_overlap = 1'b0;
    reach = 0;
    for (int s = 0; s < NumSlots; s++) begin
      int unsigned record_end;
      logic here;
      here = live_i[s] || (grant_write_i && grant_slot_i == slot_id_t'(s));
      record_end = s;
      if (live_i[s]) record_end = s + 32'(length_i[s]);
      if (grant_write_i && grant_slot_i == slot_id_t'(s) && s + 32'(grant_length_i) > record_end) begin
        record_end = s + 32'(grant_length_i);
      end
      if (here && s < reach) records_overlap = 1'b1;
      if (here && record_end > reach) reach = record_end;
    end
  end

  records_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !records_overlap);

  // COVER POINTS
  refused_core_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    stage3_q.valid && !stage3_q.write && refused3_q && stage3_q.port < port_t'(NumCores));

  zeroized_word_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    stage3_q.valid && !stage3_q.write && granted3_q && expect3_known_q && expect3_q == '0);

  zeroization_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_rsp.done && zero_rsp.refused);

  zeroization_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    zero_rsp.done && !zero_rsp.ok && !zero_rsp.refused);

endmodule

bind srg_keystore srg_keystore_props #(
    .CFG(CFG)
) u_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .phase_i           (phase_i),
    .core_req_i        (core_req_i),
    .core_rsp_o        (core_rsp_o),
    .shared_req_i      (shared_req_i),
    .shared_gnt_o      (shared_gnt_o),
    .shared_rsp_o      (shared_rsp_o),
    .owner_i           (owner_i),
    .job_zero_req_i    (job_zero_req_i),
    .job_zero_ready_o  (job_zero_ready_o),
    .job_zero_rsp_o    (job_zero_rsp_o),
    .owner_zero_req_i  (owner_zero_req_i),
    .owner_zero_ready_o(owner_zero_ready_o),
    .owner_zero_rsp_o  (owner_zero_rsp_o),
    .live_i            (live),
    .length_i          (length_q),
    .grant_write_i     (grant_q && !grant_void_q && grant_claim_q == KEY_CLAIM_WRITE),
    .grant_slot_i      (grant_slot_q),
    .grant_length_i    (grant_length_q)
);
