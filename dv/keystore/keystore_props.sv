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
    .length_i          (length),
    .grant_write_i     (grant && !grant_void && grant_claim == srg_pkg::KEY_CLAIM_WRITE),
    .grant_slot_i      (grant_slot),
    .grant_length_i    (grant_length)
);

// Record claims of srg_keystore against a shadow kept from its registered claims and the releases.
module srg_keystore_claim_props
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input key_owner_t      [ CFG.num_key_slots-1:0]                owner_i,
    input key_lookup_req_t                                         lookup_i,
    input logic                                                    granted,
    input key_use_t                                                check_release_i,
    input key_use_t                                                done_release_i,
    input logic            [CFG.num_partitions-1:0]                part_clear_i,
    input key_lookup_req_t                                         kg_claim_i,
    input logic            [CFG.num_partitions-1:0]                kg_free_i,
    input logic            [ CFG.num_key_slots-1:0]                key_writing_o,
    input logic            [ CFG.num_key_slots-1:0]                key_quiet_o,
    input logic            [ CFG.num_key_slots-1:0][KEY_USE_W-1:0] use_q,
    input logic            [ CFG.num_key_slots-1:0]                use_pending,
    input logic            [ CFG.num_key_slots-1:0]                record_held,
    input logic            [ CFG.num_key_slots-1:0]                zero_claimed,
    input logic            [ CFG.num_key_slots-1:0]                record_valid,
    input logic            [CFG.num_partitions-1:0]                kg_hold_q,
    input slot_id_t        [CFG.num_partitions-1:0]                kg_slot_q,
    input logic                                                    zero_taken,
    input slot_id_t                                                zero_first_q,
    input logic            [                   2:0]                engine_state,
    input logic                                                    has_record_q,
    input slot_id_t                                                record_q,
    input logic                                                    from_owner_q,
    input logic                                                    grant_write,
    input logic                                                    grant_length_ok_q,
    input logic            [CFG.num_partitions-1:0]                kg_quiet_o,
    input key_zero_req_t                                           job_zero_req_i,
    input logic                                                    job_zero_ready_o
);

  localparam int unsigned NumSlots = CFG.num_key_slots;
  localparam int unsigned NumParts = CFG.num_partitions;
  localparam logic [2:0] EngineWrite = 3'd4;
  localparam logic [2:0] EngineRead = 3'd5;

  function automatic logic owns(slot_id_t slot, part_id_t part);
    return owner_i[slot].assigned && owner_i[slot].owner == part;
  endfunction

  function automatic logic gives(key_use_t given, int slot, key_claim_e claim);
    return given.valid && given.claim == claim && given.slot == slot_id_t'(slot);
  endfunction

  function automatic logic clears(int slot);
    return owner_i[slot].assigned && part_clear_i[owner_i[slot].owner];
  endfunction

  // SHADOW
  // A partition's claims are cleared once its reset has drained, all but a KEY_ZEROIZE claim,
  // which the engine still takes.
  logic     [NumSlots-1:0][KEY_USE_W-1:0] users_q;
  logic     [NumSlots-1:0]                hold_q;
  logic     [NumSlots-1:0]                pending_q;
  logic     [NumParts-1:0]                context_q;
  slot_id_t [NumParts-1:0]                context_slot_q;
  logic     [NumSlots-1:0]                writing_model;
  logic                                   lookup_granted;

  assign lookup_granted = lookup_i.valid && granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      users_q <= '0;
      hold_q <= '0;
      pending_q <= '0;
      context_q <= '0;
      context_slot_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        logic here;
        here = lookup_granted && lookup_i.slot == slot_id_t'(s);
        users_q[s] <= users_q[s] + KEY_USE_W'(here && lookup_i.claim == KEY_CLAIM_USE)
            - KEY_USE_W'(gives(
            check_release_i, s, KEY_CLAIM_USE
        )) - KEY_USE_W'(gives(
            done_release_i, s, KEY_CLAIM_USE
        ));
        if (here && lookup_i.claim == KEY_CLAIM_WRITE) hold_q[s] <= 1'b1;
        else if (gives(
                check_release_i, s, KEY_CLAIM_WRITE
            ) || gives(
                done_release_i, s, KEY_CLAIM_WRITE
            ))
          hold_q[s] <= 1'b0;
        if (here && lookup_i.claim == KEY_CLAIM_ZERO && !part_clear_i[lookup_i.part])
          pending_q[s] <= 1'b1;
        else if (gives(
                check_release_i, s, KEY_CLAIM_ZERO
            ) || (zero_taken && zero_first_q == slot_id_t'(s)))
          pending_q[s] <= 1'b0;
        if (clears(s)) begin
          users_q[s] <= '0;
          hold_q[s]  <= 1'b0;
        end
      end
      for (int p = 0; p < NumParts; p++) begin
        if (kg_claim_i.valid && kg_claim_i.part == part_id_t'(p)) begin
          context_q[p] <= 1'b1;
          context_slot_q[p] <= kg_claim_i.slot;
        end else if (kg_free_i[p]) begin
          context_q[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      writing_model[s] = hold_q[s];
      for (int p = 0; p < NumParts; p++) begin
        if (context_q[p] && context_slot_q[p] == slot_id_t'(s)) writing_model[s] = 1'b1;
      end
    end
  end

  // PROPERTIES
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    users_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_q[s] + KEY_USE_W'(use_pending[s]) == users_q[s]);

    writer_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) key_writing_o[s] == writing_model[s]);

    zero_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) zero_claimed[s] == pending_q[s]);

    quiet_means_no_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) key_quiet_o[s] == (users_q[s] == '0));

    hold_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) record_held[s] == hold_q[s]);
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_context
    context_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kg_hold_q[p] == context_q[p]);

    context_slot_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      context_q[p] |-> kg_slot_q[p] == context_slot_q[p]);

    context_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      context_q[p] |-> kg_quiet_o[p] == (users_q[context_slot_q[p]] == '0));
  end

  engine_on_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    has_record_q && !from_owner_q |-> record_q == zero_first_q);

  // CLAIMED JOB ZEROIZATIONS
  // The proof's queue manager offers only a record that a KEY_ZEROIZE has claimed, while this
  // testbench also sends zeroizations without a claim. The engine's job run is checked when the
  // shadow held the claim at the request's acceptance.
  logic job_claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_claimed_q <= 1'b0;
    end else if (job_zero_req_i.valid && job_zero_ready_o) begin
      job_claimed_q <= pending_q[job_zero_req_i.first];
    end
  end

  job_on_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_state != 3'd0 && !from_owner_q && job_claimed_q |-> has_record_q)
  else $error("zeroization of claimed record %0d runs without its record", zero_first_q);

  claimed_job_zeroized :
  cover property (@(posedge clk_i) disable iff (!rst_ni) engine_state != 3'd0 && $past(
      engine_state
  ) == 3'd0 && !from_owner_q && job_claimed_q);

  grant_length_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_write |-> grant_length_ok_q);

  user_on_usable_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_granted && lookup_i.claim == KEY_CLAIM_USE
      |-> record_valid[lookup_i.slot] && !writing_model[lookup_i.slot]
          && owns(
      lookup_i.slot, lookup_i.part
  ));

  writer_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_granted && lookup_i.claim == KEY_CLAIM_WRITE
      |-> !writing_model[lookup_i.slot] && !pending_q[lookup_i.slot]
          && owns(
      lookup_i.slot, lookup_i.part
  ));

  engine_after_users :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (engine_state == EngineWrite || engine_state == EngineRead) && has_record_q
      |-> users_q[record_q] == '0 && !writing_model[record_q]);

endmodule

bind srg_keystore srg_keystore_claim_props #(
    .CFG(CFG)
) u_claim_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .owner_i          (owner_i),
    .lookup_i         (u_records.request_q),
    .granted          (u_records.granted),
    .check_release_i  (check_release_i),
    .done_release_i   (done_release_i),
    .part_clear_i     (part_clear_i),
    .kg_claim_i       (kg_claim_i),
    .kg_free_i        (kg_free_i),
    .key_writing_o    (key_writing_o),
    .key_quiet_o      (key_quiet_o),
    .use_q            (u_records.use_q),
    .use_pending      (u_records.use_pending),
    .record_held      (u_records.record_held),
    .zero_claimed     (u_records.zero_claimed),
    .record_valid     (u_records.record_valid),
    .kg_hold_q        (u_records.kg_hold_q),
    .kg_slot_q        (u_records.kg_slot_q),
    .zero_taken       (zero_taken),
    .zero_first_q     (zero_first),
    .engine_state     (u_engine.state_q),
    .has_record_q     (u_engine.has_record_q),
    .record_q         (engine_record),
    .from_owner_q     (u_engine.from_owner_q),
    .grant_write      (grant && grant_claim == srg_pkg::KEY_CLAIM_WRITE),
    .grant_length_ok_q(u_records.grant_length_ok_q),
    .kg_quiet_o       (kg_quiet_o),
    .job_zero_req_i   (job_zero_req_i),
    .job_zero_ready_o (job_zero_ready_o)
);
