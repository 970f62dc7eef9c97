// Record table of the key store with its claims, use counts, context holds and lookup answer.
module srg_keystore_records
  import srg_pkg::*;
  import srg_keystore_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type key_install_t = srg_pkg::key_install_t,
    parameter type key_use_t = srg_pkg::key_use_t,
    parameter type key_lookup_req_t = srg_pkg::key_lookup_req_t,
    parameter type key_lookup_t = srg_pkg::key_lookup_t
) (
    input logic clk_i,
    input logic rst_ni,

    // ownership from the management table
    input  key_owner_t [CFG.num_key_slots-1:0] owner_i,
    output logic       [CFG.num_key_slots-1:0] key_valid_o,
    output logic       [CFG.num_key_slots-1:0] key_writing_o,
    output logic       [CFG.num_key_slots-1:0] key_quiet_o,    // no user counted or granted

    // validator lookup and claim
    input  key_lookup_req_t lookup_i,
    output key_lookup_t     lookup_o,
    output slot_id_t        request_slot_o,   // the header in the claim cycle
    output key_claim_e      request_claim_o,
    output key_length_t     claim_length_o,   // slots that a write claim will hold
    input  logic            lookup_overlap_i,

    // claims given back and installs
    input key_use_t                              check_release_i,
    input key_use_t                              done_release_i,
    input key_install_t                          install_i,
    input logic         [CFG.num_partitions-1:0] part_clear_i,

    // key-generation contexts
    // verilator lint_off UNUSEDSIGNAL
    // A context's claim is always a write, and its record's length came with the job's claim.
    input  key_lookup_req_t                          kg_claim_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [CFG.num_partitions-1:0] kg_free_i,
    output logic            [CFG.num_partitions-1:0] kg_quiet_o,

    // record state for the overlap test and the owner change's search
    output logic [CFG.num_key_slots-1:0] live_o,  // live in the registered table
    output logic [CFG.num_key_slots-1:0] record_live_o,  // live, as the owner change searches
    output key_length_t [CFG.num_key_slots-1:0] length_o,
    output logic grant_o,
    output logic grant_void_o,
    output key_claim_e grant_claim_o,
    output slot_id_t grant_slot_o,
    output key_length_t grant_length_o,
    output logic install_o,
    output logic install_sets_valid_o,
    output slot_id_t install_slot_o,
    output key_length_t install_length_o,

    // owner change
    input logic owner_zero_valid_i,
    input slot_id_t owner_zero_first_i,
    input slot_id_t cover_header_i,
    output key_length_t header_length_o,
    output logic header_live_o,
    output logic mark_free_at_o,  // free, and no KEY_ZEROIZE claim
    input logic owner_mark_i,
    input logic mark_holds_i,
    input slot_id_t owner_record_i,
    output logic owner_record_free_o,
    output logic owner_record_pending_o,
    input logic [CFG.num_key_slots-1:0] owner_here_i,

    // zeroization engine
    input  slot_id_t                            job_first_i,
    output logic                                job_first_free_o,
    output logic                                job_first_claimed_o,
    input  logic                                engine_running_i,
    input  logic                                engine_holds_i,
    input  slot_id_t                            record_i,
    output logic                                record_free_at_o,
    input  logic        [CFG.num_key_slots-1:0] engine_here_i,
    input  slot_id_t                            zero_first_i,
    input  key_length_t                         zero_length_i,
    input  logic                                zero_taken_i,
    input  logic                                find_clears_i,
    input  logic                                write_clears_i,
    input  slot_id_t                            engine_slot_i
);

  localparam int unsigned NUM_SLOTS = CFG.num_key_slots;
  localparam int unsigned SLOT_COUNT_W = SLOT_ID_W + 1;
  localparam int unsigned NUM_PARTS = CFG.num_partitions;
  localparam int unsigned PART_W = clog2_min1(NUM_PARTS);

  // RECORD TABLE
  logic [NUM_SLOTS-1:0] valid_q;
  key_kind_e [NUM_SLOTS-1:0] kind_q;
  key_length_t [NUM_SLOTS-1:0] length_q;
  key_use_count_t [NUM_SLOTS-1:0] use_q;
  logic [NUM_SLOTS-1:0] hold_q;  // a validated import or generation holds the record
  logic [NUM_SLOTS-1:0] zero_pending_q;  // a KEY_ZEROIZE job has claimed the record

  // CLAIM AND INSTALL REGISTERS
  // A grant or an install reaches the record table one cycle after it is taken. Every reader of
  // the table sees the record through the views below, which add the registered grant and install,
  // so a claim stays atomic and an install shows from the cycle after it.
  logic grant_q;
  key_claim_e grant_claim_q;
  slot_id_t grant_slot_q;
  key_length_t grant_length_q;
  logic grant_length_ok_q;  // no install of the slot took the length write
  logic grant_void_q;  // the partition was cleared in the grant cycle
  logic install_q;
  logic install_sets_valid_q;  // no engine cleared the slot meanwhile
  slot_id_t install_slot_q;
  key_kind_e install_kind_q;
  key_length_t install_length_q;
  logic [NUM_SLOTS-1:0] grant_here;
  logic [NUM_SLOTS-1:0] install_here;
  logic [NUM_SLOTS-1:0] use_pending;
  logic [NUM_SLOTS-1:0] record_valid;
  logic [NUM_SLOTS-1:0] record_held;
  logic [NUM_SLOTS-1:0] zero_claimed;
  logic [NUM_SLOTS-1:0] quiet;  // no user counted or granted

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_record_view
    assign grant_here[s] = grant_q && grant_slot_q == slot_id_t'(s);
    assign install_here[s] = install_q && install_slot_q == slot_id_t'(s);
    assign use_pending[s] = grant_here[s] && !grant_void_q && grant_claim_q == KEY_CLAIM_USE;
    assign record_valid[s] = (valid_q[s] || (install_here[s] && install_sets_valid_q)) &&
        !(grant_here[s] && grant_claim_q inside {KEY_CLAIM_WRITE, KEY_CLAIM_ZERO});
    assign record_held[s] = hold_q[s] ||
        (grant_here[s] && !grant_void_q && grant_claim_q == KEY_CLAIM_WRITE);
    assign zero_claimed[s] = zero_pending_q[s] ||
        (grant_here[s] && !grant_void_q && grant_claim_q == KEY_CLAIM_ZERO);
    assign quiet[s] = use_q[s] == '0 && !use_pending[s];
  end

  function automatic key_length_t record_length(slot_id_t slot);
    key_length_t length;
    if (install_q && install_slot_q == slot) begin
      length = install_length_q;
    end else if (grant_q && grant_claim_q == KEY_CLAIM_WRITE && grant_length_ok_q &&
                 grant_slot_q == slot) begin
      length = grant_length_q;
    end else begin
      length = length_q[slot];
    end
    return length;
  endfunction

  function automatic key_kind_e record_kind(slot_id_t slot);
    key_kind_e kind;
    if (install_q && install_slot_q == slot) begin
      kind = install_kind_q;
    end else begin
      kind = kind_q[slot];
    end
    return kind;
  endfunction

  // KEY-GENERATION CONTEXTS
  logic     [NUM_PARTS-1:0] kg_hold_q;
  slot_id_t [NUM_PARTS-1:0] kg_slot_q;
  logic     [NUM_SLOTS-1:0] writing;
  logic     [NUM_SLOTS-1:0] kg_here;  // a key-generation context holds the record
  logic     [NUM_SLOTS-1:0] engine_busy;

  // The state of one slot named by a register is taken from its table bits and from comparators
  // on that slot, not from the per-slot views, so that the views keep a small load.
  function automatic logic context_at(slot_id_t slot);
    logic holds;
    holds = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      holds |= kg_hold_q[p] && kg_slot_q[p] == slot;
    end
    return holds;
  endfunction

  function automatic logic grant_at(slot_id_t slot, key_claim_e claim);
    return grant_q && !grant_void_q && grant_claim_q == claim && grant_slot_q == slot;
  endfunction

  // no user counted or granted and no writer
  function automatic logic free_at(slot_id_t slot);
    return use_q[slot] == '0 && !hold_q[slot] && !context_at(slot) &&
        !grant_at(slot, KEY_CLAIM_USE) && !grant_at(slot, KEY_CLAIM_WRITE);
  endfunction

  // live, as record_live gives it
  function automatic logic live_at(slot_id_t slot);
    return ((valid_q[slot] || (install_q && install_sets_valid_q && install_slot_q == slot))
        && !(grant_q && grant_slot_q == slot
        && grant_claim_q inside {KEY_CLAIM_WRITE, KEY_CLAIM_ZERO}))
        || hold_q[slot] || grant_at(slot, KEY_CLAIM_WRITE) || context_at(slot) ||
        zero_pending_q[slot] || grant_at(slot, KEY_CLAIM_ZERO) || use_q[slot] != '0 ||
        grant_at(slot, KEY_CLAIM_USE) || (engine_holds_i && record_i == slot);
  endfunction

  // RECORD STATE
  always_comb begin
    writing = '0;
    kg_here = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        kg_here[s] |= kg_hold_q[p] && kg_slot_q[p] == slot_id_t'(s);
      end
      writing[s] = record_held[s] || kg_here[s];
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_record_state
    assign engine_busy[s] = zero_claimed[s] || engine_here_i[s] || owner_here_i[s]
        || (owner_mark_i && mark_holds_i && cover_header_i == slot_id_t'(s));
    assign live_o[s] = valid_q[s] || hold_q[s] || kg_here[s] || zero_claimed[s]
        || engine_here_i[s] || owner_here_i[s] || !quiet[s];
    assign record_live_o[s] = record_valid[s] || writing[s] || zero_claimed[s] || engine_here_i[s]
        || !quiet[s];
  end

  // STATE AT NAMED SLOTS
  assign header_length_o = record_length(cover_header_i);
  assign header_live_o = live_at(cover_header_i);
  assign mark_free_at_o = free_at(
      cover_header_i
  ) && !(zero_pending_q[cover_header_i] || grant_at(
      cover_header_i, KEY_CLAIM_ZERO
  ));
  assign owner_record_free_o = free_at(owner_record_i);
  assign owner_record_pending_o = zero_pending_q[owner_record_i];
  assign job_first_free_o = free_at(job_first_i);
  assign job_first_claimed_o = zero_claimed[job_first_i];
  assign record_free_at_o = free_at(record_i);

  // TABLE CLEARS
  // The engine and the owner change clear valid bits, and the validator and the completion writer
  // give claims back.
  logic     mark_clears;
  slot_id_t engine_slot;  // the slot of the engine's write

  assign mark_clears = owner_mark_i && mark_holds_i;
  assign engine_slot = engine_slot_i;

  function automatic logic released(key_use_t given, slot_id_t slot, key_claim_e claim);
    return given.valid && given.claim == claim && given.slot == slot;
  endfunction

  // LOOKUP REQUEST
  // The validator's request is registered before the claim. The record test is split over the two
  // cycles, and the lookup answers two cycles after its request.
  // The requested slot's valid bit, use count and length are read from the table in the request
  // cycle as the table update below writes them, so that the claim cycle takes them from registers
  // and adds only its own grant and install. This keeps the slot multiplexers out of the claim.
  key_lookup_req_t request_q;
  logic            request_valid_q;  // valid_q at the requested slot
  logic            request_used_q;  // use_q at the requested slot is not zero
  key_length_t     request_length_q;  // length_q at the requested slot
  logic            ask_valid;
  logic            ask_cleared;  // the slot's partition reset has drained
  key_use_count_t  ask_ends;  // users given back in the request cycle
  key_use_count_t  ask_uses;

  assign ask_valid = record_valid[lookup_i.slot] && !(mark_clears && cover_header_i == lookup_i.slot)
      && !(find_clears_i && record_i == lookup_i.slot)
      && !(write_clears_i && engine_slot == lookup_i.slot);
  assign ask_cleared = part_clear_i[PART_W'(owner_i[lookup_i.slot].owner)]
      && owner_i[lookup_i.slot].assigned;
  assign ask_ends = key_use_count_t'(released(
      check_release_i, lookup_i.slot, KEY_CLAIM_USE
  )) + key_use_count_t'(released(
      done_release_i, lookup_i.slot, KEY_CLAIM_USE
  ));
  assign ask_uses = use_q[lookup_i.slot] + key_use_count_t'(grant_at(
      lookup_i.slot, KEY_CLAIM_USE
  )) - ask_ends;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      request_valid_q <= 1'b0;
      request_used_q <= 1'b0;
      request_length_q <= '0;
    end else begin
      request_q <= lookup_i;
      request_valid_q <= ask_valid;
      request_used_q <= !ask_cleared && ask_uses != '0;
      request_length_q <= record_length(lookup_i.slot);
    end
  end

  // record_valid, !quiet and record_length of the requested slot
  logic        old_valid;
  logic        old_used;
  key_length_t old_length;

  assign old_valid = (request_valid_q || (install_q && install_sets_valid_q
      && install_slot_q == request_q.slot)) && !(grant_q && grant_slot_q == request_q.slot
      && grant_claim_q inside {KEY_CLAIM_WRITE, KEY_CLAIM_ZERO});
  assign old_used = request_used_q || grant_at(request_q.slot, KEY_CLAIM_USE);

  always_comb begin
    if (install_q && install_slot_q == request_q.slot) begin
      old_length = install_length_q;
    end else if (grant_q && grant_claim_q == KEY_CLAIM_WRITE && grant_length_ok_q &&
                 grant_slot_q == request_q.slot) begin
      old_length = grant_length_q;
    end else begin
      old_length = request_length_q;
    end
  end

  // A write claim keeps the old length when it is longer and the old record is valid or still
  // read, so that no neighbour writer is granted over slots that its users read.
  key_length_t claim_length;
  logic        claim_keeps_old;

  assign claim_keeps_old = (old_valid || old_used) && old_length > request_q.length;
  assign claim_length = claim_keeps_old ? old_length : request_q.length;

  // A writer is also kept off the slot of a waiting owner change, from the cycle the request
  // comes and before its search has found the record, and off the range the engine works on,
  // which for an owner change may hold no record. Both are tested over the slots the claim will
  // hold, which take the old record's length when that is longer.
  logic [SLOT_COUNT_W:0] claim_hold_end;
  logic                  zero_range_hit;

  assign claim_hold_end = {2'b0, request_q.slot} + (SLOT_COUNT_W + 1)'(claim_length);

  assign zero_range_hit = request_q.claim == KEY_CLAIM_WRITE && ((owner_zero_valid_i
      && owner_zero_first_i >= request_q.slot && {2'b0, owner_zero_first_i} < claim_hold_end)
      || (engine_running_i && {2'b0, zero_first_i} < claim_hold_end
      && {2'b0, zero_first_i} + (SLOT_COUNT_W + 1)'(zero_length_i) > {2'b0, request_q.slot}));

  // CLAIM
  // The test of the record happens in the cycle after the request and its grant is seen by every
  // reader from the next cycle, so a writer tested in the same or a later cycle sees the user in its
  // count.
  logic lookup_owned;
  logic lookup_free;
  logic granted;

  assign lookup_owned = owner_i[request_q.slot].assigned &&
      (owner_i[request_q.slot].owner == request_q.part);

  // The state of the looked-up slot is taken from its own comparators, not from the per-slot
  // vectors, so the late owner-change search joins after the slot multiplexers.
  logic lookup_writing;
  logic lookup_busy;

  always_comb begin
    lookup_writing = record_held[request_q.slot];
    for (int p = 0; p < NUM_PARTS; p++) begin
      lookup_writing |= kg_hold_q[p] && kg_slot_q[p] == request_q.slot;
    end
    lookup_busy = zero_claimed[request_q.slot] || engine_here_i[request_q.slot]
        || owner_here_i[request_q.slot]
        || (owner_mark_i && mark_holds_i && cover_header_i == request_q.slot) || zero_range_hit;
  end

  assign lookup_free = lookup_owned && !lookup_writing && !lookup_busy;

  always_comb begin
    unique case (request_q.claim)
      KEY_CLAIM_USE, KEY_CLAIM_ZERO: granted = lookup_free && old_valid;
      KEY_CLAIM_WRITE: granted = lookup_free && !lookup_overlap_i;
      default: granted = 1'b0;
    endcase
    granted = granted && request_q.valid;
  end

  // RECORD TABLE UPDATE
  logic install_ok;

  assign install_ok = install_i.valid && owner_i[install_i.slot].assigned &&
      (owner_i[install_i.slot].owner == install_i.part) && !engine_here_i[install_i.slot] &&
      !owner_here_i[install_i.slot];

  // A partition clear in the grant cycle voids the claim but not the grant's valid bit and length.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_claim_q <= KEY_CLAIM_NONE;
      grant_slot_q <= '0;
      grant_length_q <= '0;
      grant_length_ok_q <= 1'b0;
      grant_void_q <= 1'b0;
    end else begin
      grant_q <= granted;
      grant_void_q <= part_clear_i[PART_W'(request_q.part)];
      grant_claim_q <= request_q.claim;
      grant_slot_q <= request_q.slot;
      grant_length_q <= claim_length;
      grant_length_ok_q <= !(install_ok && install_i.slot == request_q.slot);
    end
  end

  // An engine or owner change that clears the installed slot in the install cycle wins over the
  // install.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_q <= 1'b0;
      install_sets_valid_q <= 1'b0;
      install_slot_q <= '0;
      install_kind_q <= KEY_KIND_NONE;
      install_length_q <= '0;
    end else begin
      install_q <= install_ok;
      install_sets_valid_q <= !(find_clears_i && record_i == install_i.slot)
          && !(write_clears_i && engine_slot == install_i.slot)
          && !(mark_clears && cover_header_i == install_i.slot);
      install_slot_q <= install_i.slot;
      install_kind_q <= install_i.kind;
      install_length_q <= install_i.length;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      use_q <= '0;
      hold_q <= '0;
      zero_pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_id_t       slot;
        logic           cleared;
        key_use_count_t use_ends;
        logic           write_ends;
        logic           zero_ends;

        slot = slot_id_t'(s);
        cleared = part_clear_i[PART_W'(owner_i[s].owner)] && owner_i[s].assigned;
        use_ends = key_use_count_t'(released(check_release_i, slot, KEY_CLAIM_USE)) +
            key_use_count_t'(released(done_release_i, slot, KEY_CLAIM_USE));
        write_ends = released(done_release_i, slot, KEY_CLAIM_WRITE) ||
            released(check_release_i, slot, KEY_CLAIM_WRITE);
        zero_ends = released(check_release_i, slot, KEY_CLAIM_ZERO) ||
            (zero_taken_i && zero_first_i == slot);

        // A release in the cycle after the grant ends the claim that grant made.
        use_q[s] <= use_q[s] + key_use_count_t'(use_pending[s]) - use_ends;
        hold_q[s] <= record_held[s] && !write_ends;
        zero_pending_q[s] <= zero_claimed[s] && !zero_ends;

        // A reset partition has no jobs left, so the claims of its records are void. A
        // KEY_ZEROIZE claim is kept, because the queue manager still offers its request.
        if (cleared) begin
          use_q[s]  <= '0;
          hold_q[s] <= '0;
        end
      end

      valid_q <= record_valid;
      if (mark_clears) begin
        valid_q[cover_header_i] <= 1'b0;
      end
      if (find_clears_i) begin
        valid_q[record_i] <= 1'b0;
      end
      if (write_clears_i) begin
        valid_q[engine_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (install_here[s]) begin
        kind_q[s]   <= install_kind_q;
        length_q[s] <= install_length_q;
      end else if (grant_here[s] && grant_claim_q == KEY_CLAIM_WRITE && grant_length_ok_q) begin
        length_q[s] <= grant_length_q;
      end
    end
  end

  // A generated record is installed while its context still holds it.
  assign key_valid_o   = record_valid & ~writing;
  assign key_writing_o = writing;

  assign key_quiet_o   = quiet;

  // KEY-GENERATION HOLDS
  // A context holds its record from the cycle it takes the request until it is free again,
  // across the completion of the request and the zeroization that may follow it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kg_hold_q <= '0;
      kg_slot_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (kg_claim_i.valid && kg_claim_i.part == part_id_t'(p)) begin
          kg_hold_q[p] <= 1'b1;
          kg_slot_q[p] <= kg_claim_i.slot;
        end else if (kg_free_i[p]) begin
          kg_hold_q[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_kg_quiet
    assign kg_quiet_o[p] = quiet[kg_slot_q[p]];
  end

  // LOOKUP
  key_lookup_t lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else if (request_q.valid) begin
      lookup_q.owned <= lookup_owned;
      lookup_q.valid <= old_valid;
      lookup_q.busy <= lookup_busy;
      lookup_q.writing <= lookup_writing;
      lookup_q.overlap <= request_q.claim == KEY_CLAIM_WRITE && lookup_overlap_i;
      lookup_q.granted <= granted;
      lookup_q.kind <= old_valid ? record_kind(request_q.slot) : KEY_KIND_NONE;
      lookup_q.length <= old_valid ? old_length : '0;
    end
  end

  // OUTPUTS
  assign lookup_o = lookup_q;
  assign request_slot_o = request_q.slot;
  assign request_claim_o = request_q.claim;
  assign claim_length_o = claim_length;
  assign length_o = length_q;
  assign grant_o = grant_q;
  assign grant_void_o = grant_void_q;
  assign grant_claim_o = grant_claim_q;
  assign grant_slot_o = grant_slot_q;
  assign grant_length_o = grant_length_q;
  assign install_o = install_q;
  assign install_sets_valid_o = install_sets_valid_q;
  assign install_slot_o = install_slot_q;
  assign install_length_o = install_length_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_use_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted && request_q.claim == KEY_CLAIM_USE |->
      {1'b0, use_q[request_q.slot]} + use_pending[request_q.slot] < {1'b0, {KEY_USE_W{1'b1}}});
  a_hold_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kg_claim_i.valid |-> record_held[kg_claim_i.slot] && !kg_hold_q[PART_W'(kg_claim_i.part)]);
  for (genvar r = 0; r < 2; r++) begin : g_check_release
    key_use_t given;
    key_use_t other;
    logic     same_use;

    assign given = (r == 0) ? check_release_i : done_release_i;
    assign other = (r == 0) ? done_release_i : check_release_i;
    assign same_use = other.valid && other.claim == KEY_CLAIM_USE && other.slot == given.slot;

    a_release_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      given.valid && !part_clear_i[PART_W'(owner_i[given.slot].owner)] |->
        (given.claim == KEY_CLAIM_USE &&
          {1'b0, use_q[given.slot]} + use_pending[given.slot] > (KEY_USE_W + 1)'(same_use))
        || (given.claim == KEY_CLAIM_WRITE && record_held[given.slot])
        || (given.claim == KEY_CLAIM_ZERO && zero_claimed[given.slot]));
  end
  a_no_grant_writing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted |-> !writing[request_q.slot] && !engine_busy[request_q.slot]);
  a_writer_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted && request_q.claim == KEY_CLAIM_WRITE |-> !lookup_overlap_i);
  // The function reads the table directly, so it is taken outside the assertion, which samples.
  key_length_t table_length;

  assign table_length = record_length(request_q.slot);

  a_request_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    old_valid == record_valid[request_q.slot] && old_used == !quiet[request_q.slot]);
  // Lengths of slots never written are unknown in simulation, hence the case equality.
  a_request_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_q.valid |-> old_length === table_length);
`endif

endmodule
