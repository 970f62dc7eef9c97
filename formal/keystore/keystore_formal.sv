// Formal harness of the key store at two cores and four key slots.
module keystore_formal
  import srg_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input key_req_t        [1:0] core_req_i,
    input key_req_t              shared_req_i,
    input key_owner_t      [3:0] owner_i,
    input key_install_t          install_i,
    input key_lookup_req_t       lookup_i,
    input key_use_t              check_release_i,
    input key_use_t              done_release_i,
    input logic            [1:0] part_clear_i,
    input key_lookup_req_t       kg_claim_i,
    input logic            [1:0] kg_free_i,
    input frame_phase_t          free_phase_i,
    input key_zero_req_t         job_zero_req_i,
    input key_zero_req_t         owner_zero_req_i
);

  localparam srg_cfg_t CFG = '{
      num_cores: 2,
      num_pe: 8,
      num_partitions: 2,
      max_operand_bits: 4096,
      num_key_slots: 4,
      num_windows: 4
  };
  localparam int unsigned NumCores = 2;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned Ports = NumCores + 1;  // cores, then the shared port
  localparam logic [2:0] EngineWrite = 3'd4;  // zeroization engine states
  localparam logic [2:0] EngineRead = 3'd5;
  localparam logic [2:0] EngineDone = 3'd7;

  typedef logic [1:0] port_t;

  // RESET AND FRAME
  // Reset is held in the first cycle only. Reset in mid-traffic is left to the unit test.
  logic started = 1'b0;  // formal only: the first cycle is in reset

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
  end

  frame_phase_t phase;

`ifdef FREE_PHASE
  // The solver picks the phase of every cycle. The real frame is one of its choices, and the
  // shared phase can come every cycle, so a zeroization ends within the bounded depth.
  always_comb begin
    assume (free_phase_i < FRAME_LEN);
  end

  assign phase = free_phase_i;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= '0;
    end else begin
      phase <= (phase == frame_phase_t'(FRAME_LEN - 1)) ? '0 : phase + 1'b1;
    end
  end
`endif

  // DEVICE
  key_rsp_t      [NumCores-1:0] core_rsp;
  logic                         shared_gnt;
  key_rsp_t                     shared_rsp;
  logic          [NumSlots-1:0] key_valid;
  logic          [NumSlots-1:0] key_writing;
  logic          [NumSlots-1:0] key_quiet;
  logic          [         1:0] kg_quiet;
  key_lookup_t                  lookup;
  logic                         job_zero_ready;
  key_zero_rsp_t                job_zero_rsp;
  logic                         owner_zero_ready;
  key_zero_rsp_t                owner_zero_rsp;
  alarm_vec_t                   alarm;

  srg_keystore #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase),
      .core_req_i        (core_req_i),
      .core_rsp_o        (core_rsp),
      .shared_req_i      (shared_req_i),
      .shared_gnt_o      (shared_gnt),
      .shared_rsp_o      (shared_rsp),
      .owner_i           (owner_i),
      .key_valid_o       (key_valid),
      .key_writing_o     (key_writing),
      .key_quiet_o       (key_quiet),
      .lookup_i          (lookup_i),
      .lookup_o          (lookup),
      .check_release_i   (check_release_i),
      .done_release_i    (done_release_i),
      .install_i         (install_i),
      .part_clear_i      (part_clear_i),
      .kg_claim_i        (kg_claim_i),
      .kg_free_i         (kg_free_i),
      .kg_quiet_o        (kg_quiet),
      .job_zero_req_i    (job_zero_req_i),
      .job_zero_ready_o  (job_zero_ready),
      .job_zero_rsp_o    (job_zero_rsp),
      .owner_zero_req_i  (owner_zero_req_i),
      .owner_zero_ready_o(owner_zero_ready),
      .owner_zero_rsp_o  (owner_zero_rsp),
      .alarm_o           (alarm)
  );

  // WATCHED WORD
  // One key word at an address the solver picks, with or without a stuck cell behind it.
  slot_id_t                     watch_slot;
  logic       [SLOT_WORD_W-1:0] watch_word;
  logic                         stuck;
  host_word_t                   ram_value;

  assign watch_slot = slot_id_t'(dut.u_ram.watch_addr[4:3]);
  assign watch_word = dut.u_ram.watch_addr[2:0];
  assign stuck      = dut.u_ram.stuck;
  assign ram_value  = dut.u_ram.watch_value;

  always_comb begin
    assume (dut.u_ram.stuck_value != '0);
  end

  function automatic logic owns(slot_id_t slot, part_id_t part);
    return owner_i[slot[1:0]].assigned && owner_i[slot[1:0]].owner == part;
  endfunction

  function automatic logic in_range(key_zero_req_t request, slot_id_t slot);
    return slot >= request.first && {1'b0, slot} < {1'b0, request.first} + 10'(request.length);
  endfunction

  // REQUESTERS
  // Cores ask on their own phase and slots stay inside the small store. An owner change holds
  // until taken, and a job zeroization may be withdrawn for another.
  key_zero_req_t owner_zero_q;
  logic          owner_zero_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_zero_q <= '0;
      owner_zero_wait_q <= 1'b0;
    end else begin
      owner_zero_q <= owner_zero_req_i;
      owner_zero_wait_q <= owner_zero_req_i.valid && !owner_zero_ready;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      assume (core_req_i[c].slot < NumSlots);
      if (core_req_i[c].valid) assume (32'(phase) == c);
    end
    assume (shared_req_i.slot < NumSlots);
    assume (install_i.slot < NumSlots);
    assume (lookup_i.slot < NumSlots);
    assume (check_release_i.slot < NumSlots);
    assume (done_release_i.slot < NumSlots);
    assume (kg_claim_i.slot < NumSlots);
    assume (job_zero_req_i.first < NumSlots && job_zero_req_i.length == 1);
    assume (owner_zero_req_i.first < NumSlots && owner_zero_req_i.length == 1);
    if (owner_zero_wait_q) assume (owner_zero_req_i == owner_zero_q);
`ifdef ZERO_ONLY
    // Zeroization alone, so that the bounded run reaches the end of a whole range.
    for (int c = 0; c < NumCores; c++) assume (!core_req_i[c].valid);
    assume (!shared_req_i.valid && !install_i.valid && !lookup_i.valid);
    assume (!check_release_i.valid && !done_release_i.valid && !kg_claim_i.valid);
    assume (part_clear_i == '0 && kg_free_i == '1);
`endif
  end

  // ACCESS OF THIS CYCLE
  typedef struct packed {
    logic                   valid;
    logic                   write;
    port_t                  port;
    part_id_t               part;
    slot_id_t               slot;
    logic [SLOT_WORD_W-1:0] word;
    host_word_t             wdata;
    logic                   owned;  // owned in the request cycle
  } access_t;

  access_t access;

  always_comb begin
    access = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (32'(phase) == c && core_req_i[c].valid) begin
        access = '{
            valid: 1'b1,
            write: core_req_i[c].write,
            port: port_t'(c),
            part: core_req_i[c].part,
            slot: core_req_i[c].slot,
            word: core_req_i[c].word,
            wdata: core_req_i[c].wdata,
            owned: owns(core_req_i[c].slot, core_req_i[c].part)
        };
      end
    end
    if (shared_req_i.valid && shared_gnt) begin
      access = '{
          valid: 1'b1,
          write: shared_req_i.write,
          port: port_t'(NumCores),
          part: shared_req_i.part,
          slot: shared_req_i.slot,
          word: shared_req_i.word,
          wdata: shared_req_i.wdata,
          owned: owns(shared_req_i.slot, shared_req_i.part)
      };
    end
  end

  // ZEROIZATION TRACKING
  logic zero_active_q;
  key_zero_req_t zero_q;
  logic zero_covers_q;  // the watched slot lies in the range
  logic zero_owned_q;  // the range's partition owned the watched slot in some cycle
  host_word_t zero_before_q;  // watched word once the port writes before the request landed
  logic [1:0] zero_age_q;
  logic zero_take;
  key_zero_req_t zero_taken;
  logic zero_done;
  key_zero_rsp_t zero_rsp;

  assign zero_take  = (owner_zero_req_i.valid && owner_zero_ready)
                   || (job_zero_req_i.valid && job_zero_ready);
  assign zero_taken = (owner_zero_req_i.valid && owner_zero_ready) ? owner_zero_req_i
                                                                    : job_zero_req_i;
  assign zero_rsp = owner_zero_rsp.done ? owner_zero_rsp : job_zero_rsp;
  assign zero_done = zero_rsp.done;

  // No port writes the range while its zeroization runs, because its jobs have completed.
  always_comb begin
    if (zero_active_q && access.valid && access.write) begin
      assume (!in_range(zero_q, access.slot));
    end
    if (zero_take && access.valid && access.write) begin
      assume (!in_range(zero_taken, access.slot));
    end
  end

  // SHADOW OF THE WATCHED WORD
  // A write counts as landed when its partition owned the slot both in the request cycle and in
  // the next one, and as refused when it owned it in neither. Anything between leaves the word
  // unknown, because the order of an owner change against a request is free.
  access_t          stage1_q;
  access_t          stage2_q;
  access_t          stage3_q;
  logic       [2:0] refused_q;  // owned in neither cycle, per stage 2 and 3
  logic       [2:0] granted_q;
  logic             stage1_refused;
  logic             stage1_granted;
  host_word_t       shadow_q;
  logic             known_q;
  host_word_t       expect2_q;
  host_word_t       expect3_q;
  logic             expect2_known_q;
  logic             expect3_known_q;
  logic             stage2_refused_q;
  logic             stage3_refused_q;
  logic             stage2_granted_q;
  logic             stage3_granted_q;
  logic             stage1_watched;

  assign stage1_refused = !stage1_q.owned && !owns(stage1_q.slot, stage1_q.part);
  assign stage1_granted = stage1_q.owned && owns(stage1_q.slot, stage1_q.part);
  assign stage1_watched = stage1_q.slot == watch_slot && stage1_q.word == watch_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      stage2_refused_q <= 1'b0;
      stage3_refused_q <= 1'b0;
      stage2_granted_q <= 1'b0;
      stage3_granted_q <= 1'b0;
      expect2_q <= '0;
      expect3_q <= '0;
      expect2_known_q <= 1'b0;
      expect3_known_q <= 1'b0;
      shadow_q <= '0;
      known_q <= 1'b0;
      zero_active_q <= 1'b0;
      zero_q <= '0;
      zero_covers_q <= 1'b0;
      zero_owned_q <= 1'b0;
      zero_before_q <= '0;
      zero_age_q <= '0;
    end else begin
      stage1_q <= access;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
      stage2_refused_q <= stage1_refused;
      stage3_refused_q <= stage2_refused_q;
      stage2_granted_q <= stage1_granted;
      stage3_granted_q <= stage2_granted_q;
      expect2_q <= shadow_q;
      expect3_q <= expect2_q;
      expect2_known_q <= known_q && !stuck && stage1_watched;
      expect3_known_q <= expect2_known_q;

      // port writes
      if (stage1_q.valid && stage1_q.write && stage1_watched) begin
        if (stage1_granted) begin
          shadow_q <= stage1_q.wdata;
          known_q  <= 1'b1;
        end else if (!stage1_refused) begin
          known_q <= 1'b0;
        end
      end

      // zeroization
      if (zero_take) begin
        zero_active_q <= 1'b1;
        zero_q <= zero_taken;
        zero_covers_q <= in_range(zero_taken, watch_slot);
        zero_owned_q <= owns(watch_slot, zero_taken.part);
        zero_age_q <= '0;
        if (in_range(zero_taken, watch_slot)) known_q <= 1'b0;
      end else if (zero_active_q) begin
        // The engine's first write comes at least four cycles after the request, so the RAM
        // holds the old word here.
        if (zero_age_q != 2'd3) zero_age_q <= zero_age_q + 1'b1;
        if (zero_age_q == 2'd1) zero_before_q <= ram_value;
        if (owns(watch_slot, zero_q.part)) zero_owned_q <= 1'b1;
        if (zero_done) begin
          zero_active_q <= 1'b0;
          if (zero_covers_q && zero_rsp.ok && !zero_rsp.refused) begin
            shadow_q <= '0;
            known_q  <= 1'b1;
          end else if (zero_covers_q && !zero_owned_q) begin
            shadow_q <= zero_before_q;
            known_q  <= 1'b1;
          end
        end
      end
    end
  end

  // CLAIMS
  // Shadow of every record's claims, kept from the harness' own inputs. The validator, the
  // completion writer and the contexts give back only what they hold, a context claims only a
  // record that its job holds, and a partition's claims are cleared only after its reset, all but
  // a KEY_ZEROIZE claim, which the engine still takes.
  logic [NumSlots-1:0][KEY_USE_W-1:0] users_q;
  logic [NumSlots-1:0]                hold_q;
  logic [NumSlots-1:0]                pending_q;
  logic [         1:0]                context_q;
  slot_id_t [1:0]                     context_slot_q;
  logic                               lookup_granted;
  key_lookup_req_t                    request;  // the lookup as the key store tests it

  assign request = dut.u_records.request_q;
  assign lookup_granted = request.valid && dut.u_records.granted;

  function automatic logic gives(key_use_t given, int slot, key_claim_e claim);
    return given.valid && given.claim == claim && given.slot == slot_id_t'(slot);
  endfunction

  function automatic logic clears(int slot);
    return owner_i[slot].assigned && part_clear_i[owner_i[slot].owner[0]];
  endfunction

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [1:0] ends;
      ends = 2'(gives(check_release_i, s, KEY_CLAIM_USE)) + 2'(gives(done_release_i, s,
                                                                      KEY_CLAIM_USE));
      assume (32'(users_q[s]) >= 32'(ends));
      if (gives(check_release_i, s, KEY_CLAIM_WRITE) || gives(done_release_i, s, KEY_CLAIM_WRITE))
        assume (hold_q[s]);
      if (gives(check_release_i, s, KEY_CLAIM_WRITE) && gives(done_release_i, s, KEY_CLAIM_WRITE))
        assume (1'b0);
      if (gives(check_release_i, s, KEY_CLAIM_ZERO)) assume (pending_q[s]);
      if (gives(done_release_i, s, KEY_CLAIM_ZERO)) assume (1'b0);
      // a user count stays within one quota
      if (request.valid && request.claim == KEY_CLAIM_USE && request.slot == slot_id_t'(s))
        assume (users_q[s] != '1);
    end
    if (kg_claim_i.valid) begin
      assume (hold_q[kg_claim_i.slot[1:0]] && kg_free_i[kg_claim_i.part[0]]);
      assume (kg_claim_i.part < 2);
    end
    assume (lookup_i.part < 2);
    assume (request.slot < NumSlots && request.part < 2);
  end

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
        here = lookup_granted && request.slot == slot_id_t'(s);
        users_q[s] <= users_q[s] + KEY_USE_W'(here && request.claim == KEY_CLAIM_USE)
            - KEY_USE_W'(gives(check_release_i, s, KEY_CLAIM_USE))
            - KEY_USE_W'(gives(done_release_i, s, KEY_CLAIM_USE));
        if (here && request.claim == KEY_CLAIM_WRITE) hold_q[s] <= 1'b1;
        else if (gives(check_release_i, s, KEY_CLAIM_WRITE)
                 || gives(done_release_i, s, KEY_CLAIM_WRITE)) hold_q[s] <= 1'b0;
        if (here && request.claim == KEY_CLAIM_ZERO && !part_clear_i[request.part[0]])
          pending_q[s] <= 1'b1;
        else if (gives(check_release_i, s, KEY_CLAIM_ZERO)
                 || (dut.zero_taken && dut.u_engine.zero_first_q == slot_id_t'(s))) pending_q[s] <= 1'b0;
        if (clears(s)) begin
          users_q[s] <= '0;
          hold_q[s] <= 1'b0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (kg_claim_i.valid && kg_claim_i.part[0] == p[0]) begin
          context_q[p] <= 1'b1;
          context_slot_q[p] <= kg_claim_i.slot;
        end else if (kg_free_i[p]) begin
          context_q[p] <= 1'b0;
        end
      end
    end
  end

  logic [NumSlots-1:0] writing_model;
  logic [NumSlots-1:0] record_here;  // live in the table, or by a grant or install not yet in it
  int unsigned record_end[NumSlots];

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic granted_here;
      logic installed_here;
      granted_here = dut.u_records.grant_q && !dut.u_records.grant_void_q && dut.u_records.grant_claim_q == KEY_CLAIM_WRITE
          && dut.u_records.grant_slot_q == slot_id_t'(s);
      installed_here = dut.u_records.install_q && dut.u_records.install_sets_valid_q
          && dut.u_records.install_slot_q == slot_id_t'(s);
      record_here[s] = dut.live[s] || granted_here || installed_here;
      record_end[s] = s;
      if (dut.live[s]) record_end[s] = s + 32'(dut.u_records.length_q[s]);
      if (granted_here && s + 32'(dut.u_records.grant_length_q) > record_end[s]) begin
        record_end[s] = s + 32'(dut.u_records.grant_length_q);
      end
      if (installed_here && s + 32'(dut.u_records.install_length_q) > record_end[s]) begin
        record_end[s] = s + 32'(dut.u_records.install_length_q);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      writing_model[s] = hold_q[s] || (context_q[0] && context_slot_q[0] == slot_id_t'(s))
          || (context_q[1] && context_slot_q[1] == slot_id_t'(s));
    end
  end

`ifdef CLAIMS
  // The queue manager offers only a record that a KEY_ZEROIZE has claimed.
  always_comb begin
    if (job_zero_req_i.valid) assume (pending_q[job_zero_req_i.first[1:0]]);
  end

  // The writer that holds a record installs it, at most at the record's present length.
  logic [KEY_LEN_W-1:0] install_limit;

  always_comb begin
    install_limit = dut.u_records.length_q[install_i.slot[1:0]];
    if (dut.u_records.grant_q && dut.u_records.grant_claim_q == KEY_CLAIM_WRITE && dut.u_records.grant_slot_q == install_i.slot)
      install_limit = dut.u_records.grant_length_q;
    if (dut.u_records.install_q && dut.u_records.install_slot_q == install_i.slot) install_limit = dut.u_records.install_length_q;
    if (install_i.valid) begin
      assume (writing_model[install_i.slot[1:0]] && users_q[install_i.slot[1:0]] == '0);
      assume (install_i.length <= install_limit);
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    always_comb begin
      if (rst_ni) begin
        users_counted : assert (dut.u_records.use_q[s] + KEY_USE_W'(dut.u_records.use_pending[s]) == users_q[s]);
        writer_held : assert (key_writing[s] == writing_model[s]);
        zero_marked : assert (dut.u_records.zero_claimed[s] == pending_q[s]);
        quiet_means_no_user : assert (key_quiet[s] == (users_q[s] == '0));
        hold_matches : assert (dut.u_records.record_held[s] == hold_q[s]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a claim is granted only on a record that no writer holds and no zeroization names
      user_on_usable_record :
      assert (!(lookup_granted && request.claim == KEY_CLAIM_USE)
              || (dut.u_records.record_valid[request.slot[1:0]] && !writing_model[request.slot[1:0]]
                  && owns(request.slot, request.part)));
      writer_alone :
      assert (!(lookup_granted && request.claim == KEY_CLAIM_WRITE)
              || (!writing_model[request.slot[1:0]] && !pending_q[request.slot[1:0]]
                  && owns(request.slot, request.part)));

      // the engine writes and reads a record only once no job uses it and no writer holds it
      engine_after_users :
      assert (!((dut.u_engine.state_q == EngineWrite || dut.u_engine.state_q == EngineRead)
                && dut.u_engine.has_record_q)
              || (users_q[dut.u_engine.record_q[1:0]] == '0 && !writing_model[dut.u_engine.record_q[1:0]]));

      // an owner change goes after a KEY_ZEROIZE that has claimed its record
      owner_after_job_zero :
      assert (!(dut.accept_owner && dut.u_search.owner_has_q && pending_q[dut.u_search.owner_record_q[1:0]]));
    end
  end

  function automatic logic covers(int header, slot_id_t slot);
    return record_here[header] && 32'(slot) >= header && 32'(slot) < record_end[header];
  endfunction

  // the engine never reaches a slot of a record that counted users still read
  for (genvar s = 0; s < NumSlots; s++) begin : g_spared
    always_comb begin
      if (rst_ni) begin
        engine_spares_users :
        assert (!((dut.u_engine.state_q == EngineWrite || dut.u_engine.state_q == EngineRead)
                  && users_q[s] != '0 && covers(s, dut.engine_slot)));

        // no record but the one an owner change found holds its slot
        owner_slot_alone :
        assert (!(dut.u_search.owner_marked_q && covers(s, owner_zero_req_i.first)
                  && !(dut.u_search.owner_has_q && dut.u_search.owner_record_q == slot_id_t'(s))));
        engine_slot_alone :
        assert (!(dut.u_engine.state_q != 3'd0 && dut.u_engine.from_owner_q && covers(s, dut.u_engine.zero_first_q)
                  && !(dut.u_engine.has_record_q && dut.u_engine.record_q == slot_id_t'(s))));
      end
    end
  end

  // helper invariants of the owner change and the engine
  always_comb begin
    if (rst_ni) begin
      job_on_record : assert (dut.u_engine.state_q == 3'd0 || dut.u_engine.from_owner_q || dut.u_engine.has_record_q);
      owner_mark_waits : assert (!dut.u_search.owner_marked_q || (owner_zero_wait_q && dut.u_search.owner_age_q == 3));
    end
  end

  // The record test split over two cycles sees every record that the one-cycle test on the claim
  // cycle's table sees.
  function automatic logic meets(int header, int length, slot_id_t first, int last_end);
    return header != 32'(first) && header < last_end && header + length > 32'(first);
  endfunction

  logic table_overlap;

  always_comb begin
    table_overlap = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      table_overlap |= dut.live[s] && meets(s, 32'(dut.u_records.length_q[s]), request.slot,
                                            32'(dut.u_overlap.claim_end_q));
    end
    if (rst_ni) begin
      overlap_kept : assert (!table_overlap || dut.lookup_overlap);
    end
  end

  // A zeroization request is taken only on a free record, although its free state is registered.
  function automatic logic free_model(slot_id_t slot);
    return users_q[slot[1:0]] == '0 && !writing_model[slot[1:0]];
  endfunction

  always_comb begin
    if (rst_ni) begin
      owner_taken_free : assert (!dut.accept_owner || dut.u_engine.owner_free);
      job_taken_free : assert (!dut.u_engine.accept_job || dut.u_engine.job_free);
      owner_free_kept :
      assert (!dut.u_engine.owner_free_q || !dut.u_search.owner_has_q || free_model(dut.u_search.owner_record_q));
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_free
    always_comb begin
      if (rst_ni) begin
        job_free_kept : assert (!(dut.u_engine.free_q[s] && pending_q[s]) || free_model(slot_id_t'(s)));
      end
    end
  end

  // records never overlap
  for (genvar a = 0; a < NumSlots; a++) begin : g_lower
    for (genvar b = a + 1; b < NumSlots; b++) begin : g_upper
      always_comb begin
        if (rst_ni) begin
          records_apart : assert (!(record_here[a] && record_here[b] && record_end[a] > b));
        end
      end
    end
  end

  // helper invariants for the induction
  always_comb begin
    if (rst_ni) begin
      engine_state_known : assert (dut.u_engine.state_q <= EngineDone);
      grant_length_kept :
      assert (!(dut.u_records.grant_q && dut.u_records.grant_claim_q == KEY_CLAIM_WRITE) || dut.u_records.grant_length_ok_q);
      record_in_store : assert (dut.u_engine.record_q < NumSlots && dut.u_engine.zero_first_q < NumSlots);
      owner_record_in_store :
      assert (dut.u_search.owner_record_q < NumSlots && dut.u_search.cover_header_q < NumSlots
              && dut.u_search.cover_middle_index_q < NumSlots);
      claim_in_store : assert (dut.u_records.grant_slot_q < NumSlots && dut.u_records.install_slot_q < NumSlots);
      // requests here are one slot long, so the engine writes the slot it was given
      engine_one_slot :
      assert ((dut.u_engine.zero_length_q == 1 || dut.u_engine.state_q == 3'd0) && dut.u_engine.offset_q == 0);
      engine_on_record : assert (!dut.u_engine.has_record_q || dut.u_engine.record_q == dut.u_engine.zero_first_q
                                 || dut.u_engine.from_owner_q);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_context
    always_comb begin
      if (rst_ni) begin
        // a context's quiet input follows its own record only
        context_quiet :
        assert (!context_q[p] || kg_quiet[p] == (users_q[context_slot_q[p][1:0]] == '0));
        context_matches : assert (dut.u_records.kg_hold_q[p] == context_q[p]);
        context_slot_matches : assert (!context_q[p] || dut.u_records.kg_slot_q[p] == context_slot_q[p]);
        context_slot_in_store : assert (context_slot_q[p] < NumSlots);
      end
    end
  end
`endif

  // RESPONSES
  key_rsp_t [Ports-1:0] response;

  assign response = {shared_rsp, core_rsp};

  // PROPERTIES
`ifndef CLAIMS
  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic asked;

    assign asked = stage3_q.valid && stage3_q.port == port_t'(port);

    always_comb begin
      if (rst_ni) begin
        response_only_when_asked : assert (response[port].valid == asked);
        refused_is_silent :
        assert (!(asked && stage3_refused_q)
                || (response[port].error && response[port].rdata == '0));
        owned_is_served : assert (!(asked && stage3_granted_q) || !response[port].error);
`ifndef OWN_ONLY
        read_returns_last_write :
        assert (!(asked && stage3_granted_q && !stage3_q.write && expect3_known_q)
                || response[port].rdata == expect3_q);
`endif
      end
    end
  end

`ifndef OWN_ONLY
  always_comb begin
    if (rst_ni && zero_active_q && zero_done && zero_covers_q) begin
      zero_ok_means_zero : assert (!zero_rsp.ok || (!stuck && ram_value == '0));
      stuck_word_fails : assert (!stuck || !zero_rsp.ok);
      foreign_slot_kept : assert (zero_owned_q || stuck || ram_value == zero_before_q);
    end
  end

  // Zeroization lies deeper than a bounded cover run affords. Its covers are in simulation.
  always_comb begin
    if (rst_ni) begin
      refused_read :
      cover (stage3_q.valid && !stage3_q.write && stage3_refused_q && stage3_q.port == 2'd1);
      written_read :
      cover (stage3_q.valid && !stage3_q.write && stage3_granted_q && expect3_known_q
             && expect3_q != '0);
    end
  end
`endif

`endif

endmodule
