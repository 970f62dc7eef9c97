// Key store ports, ownership refusal, record claims, use counts and zeroization of srg_keystore.
`timescale 1ns / 1ps

module tb_keystore;
  import srg_pkg::*;

`ifdef SMALL_CFG
  localparam srg_cfg_t CFG = SRG_LAYOUT_CFG;
`else
  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
`endif
  localparam int unsigned CORES = CFG.num_cores;
  localparam int unsigned SLOTS = CFG.num_key_slots;
  localparam int unsigned PARTS = CFG.num_partitions;
  localparam int unsigned WORDS = SLOTS * SLOT_WORDS;
  localparam int unsigned SHARED = CORES;  // requester index of the shared port
  localparam int unsigned HISTORY = 16;
  localparam logic [2:0] ENGINE_WAIT = 3'd3;  // zeroization engine states
  localparam logic [2:0] ENGINE_WRITE = 3'd4;

  // BOOKKEEPING
  int unsigned passed = 0;
  int unsigned failed = 0;

  localparam int unsigned MaxMismatches = 20;

  // A faulty design can miss every later check, so the run stops at the first few mismatches
  // rather than spending its time printing them.
  function automatic void check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      failed++;
      $display("MISMATCH %s: got %h expected %h at %0t", what, got, expected, $time);
      if (failed >= MaxMismatches) begin
        $display("keystore: %0d passed, %0d failed", passed, failed);
        $error("keystore: stopped after %0d mismatches", failed);
        $finish;
      end
    end else begin
      passed++;
    end
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk = ~clk;

  frame_phase_t                phase;
  key_req_t        [CORES-1:0] core_req = '0;
  key_rsp_t        [CORES-1:0] core_rsp;
  key_req_t                    shared_req = '0;
  logic                        shared_gnt;
  key_rsp_t                    shared_rsp;
  key_owner_t      [SLOTS-1:0] owner = '0;
  logic            [SLOTS-1:0] key_valid;
  logic            [SLOTS-1:0] key_writing;
  logic            [SLOTS-1:0] key_quiet;
  key_install_t                install = '0;
  key_use_t                    check_release = '0;
  key_use_t                    done_release = '0;
  logic            [PARTS-1:0] part_clear = '0;
  key_lookup_req_t             kg_claim = '0;
  logic            [PARTS-1:0] kg_free = '1;
  logic            [PARTS-1:0] kg_quiet;
  key_lookup_req_t             lookup_req = '0;
  key_lookup_t                 lookup;
  key_zero_req_t               job_zero = '0;
  logic                        job_zero_ready;
  key_zero_rsp_t               job_zero_rsp;
  key_zero_req_t               owner_zero = '0;
  logic                        owner_zero_ready;
  key_zero_rsp_t               owner_zero_rsp;
  alarm_vec_t                  alarm;

  srg_frame u_frame (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .phase_o(phase)
  );

  srg_keystore #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .phase_i           (phase),
      .core_req_i        (core_req),
      .core_rsp_o        (core_rsp),
      .shared_req_i      (shared_req),
      .shared_gnt_o      (shared_gnt),
      .shared_rsp_o      (shared_rsp),
      .owner_i           (owner),
      .key_valid_o       (key_valid),
      .key_writing_o     (key_writing),
      .key_quiet_o       (key_quiet),
      .lookup_i          (lookup_req),
      .lookup_o          (lookup),
      .check_release_i   (check_release),
      .done_release_i    (done_release),
      .install_i         (install),
      .part_clear_i      (part_clear),
      .kg_claim_i        (kg_claim),
      .kg_free_i         (kg_free),
      .kg_quiet_o        (kg_quiet),
      .job_zero_req_i    (job_zero),
      .job_zero_ready_o  (job_zero_ready),
      .job_zero_rsp_o    (job_zero_rsp),
      .owner_zero_req_i  (owner_zero),
      .owner_zero_ready_o(owner_zero_ready),
      .owner_zero_rsp_o  (owner_zero_rsp),
      .alarm_o           (alarm)
  );

  // REFERENCE MODEL
  // Memory contents, record table and use counts as the specification describes them.
  logic [63:0] memory[WORDS];
  logic known[WORDS];  // false after a write that a reset may have cut off
  logic valid_model[SLOTS];
  key_kind_e kind_model[SLOTS];
  logic [KEY_LEN_W-1:0] length_model[SLOTS];
  int use_model[SLOTS];
  logic frozen[SLOTS];  // under zeroization, random traffic stays away
  int unsigned last_request[SLOTS];
  logic random_owners = 1'b0;

  typedef struct {
    logic        valid;
    int          target;
    logic        error;
    logic [63:0] data;
    logic        check_data;
  } expect_t;

  // expected responses and alarms, by the cycle in which they must be seen
  expect_t    expected_rsp[HISTORY];
  alarm_vec_t expected_alarm[HISTORY];
  int unsigned cycle = 0;
  int unsigned owner_alarms = 0;

  function automatic int unsigned address(slot_id_t slot, logic [2:0] word);
    return int'(slot) * SLOT_WORDS + int'(word);
  endfunction

  function automatic logic owns(part_id_t part, slot_id_t slot);
    return owner[slot].assigned && owner[slot].owner == part;
  endfunction

  // A request taken at this cycle: its expected response and its effect on the model.
  function automatic void model_request(int target, key_req_t request);
    int unsigned index = address(request.slot, request.word);
    expect_t response;
    logic allowed = owns(request.part, request.slot);
    last_request[request.slot] = cycle;
    response.valid = 1'b1;
    response.target = target;
    response.error = !allowed;
    response.check_data = 1'b1;
    response.data = '0;
    if (allowed && request.write) begin
      memory[index] = request.wdata;
      known[index]  = 1'b1;
    end else if (allowed) begin
      response.data = memory[index];
      response.check_data = known[index];
    end
    expected_rsp[(cycle+KEY_RSP_LATENCY)%HISTORY] = response;
    if (!allowed && target != SHARED) begin
      expected_alarm[(cycle+2)%HISTORY][ALARM_OWNER][request.part] = 1'b1;
      owner_alarms++;
    end
  endfunction

  // STIMULUS CONTROL
  logic random_cores = 1'b0;
  logic random_shared = 1'b0;
  logic random_lookups = 1'b0;
  int unsigned pool_low = 0;
  int unsigned pool_size = 24;
  key_req_t directed[CORES+1];  // one request to issue on the requester's next slot
  logic directed_pending[CORES+1];
  logic [63:0] directed_data[CORES+1];
  logic directed_error[CORES+1];
  logic directed_done[CORES+1];
  int unsigned directed_cycle[CORES+1];

  function automatic key_req_t random_request();
    key_req_t request;
    slot_id_t slot;
    do begin
      slot = slot_id_t'(pool_low + $urandom_range(pool_size - 1));
    end while (frozen[slot]);
    request.valid = 1'b1;
    request.write = $urandom_range(2) == 0;
    request.slot  = slot;
    request.word  = 3'($urandom);
    request.wdata = {$urandom, $urandom};
    // mostly the owner, sometimes another partition
    if (owner[slot].assigned && $urandom_range(7) != 0) request.part = owner[slot].owner;
    else request.part = part_id_t'($urandom_range(PARTS - 1));
    return request;
  endfunction

  // Inputs of the coming rising edge are set here, after the responses of the last one are
  // checked.
  expect_t lookup_expect;
  logic lookup_pending = 1'b0;
  expect_t lookup_expect_next;  // the key store answers two cycles after the request
  logic lookup_pending_next = 1'b0;

  always @(negedge clk) begin
    if (!rst_ni) begin
      core_req   <= '0;
      shared_req <= '0;
      lookup_req <= '0;
      for (int h = 0; h < HISTORY; h++) begin
        expected_rsp[h]   = '{valid: 1'b0, target: 0, error: 1'b0, data: '0, check_data: 1'b0};
        expected_alarm[h] = '0;
      end
      lookup_pending = 1'b0;
      lookup_pending_next = 1'b0;
      cycle = 0;
    end else begin
      cycle++;

      // RESPONSE CHECK
      begin
        automatic expect_t response = expected_rsp[cycle%HISTORY];
        for (int c = 0; c < CORES; c++) begin
          automatic logic mine = response.valid && response.target == c;
          check($sformatf("core %0d rsp valid", c), 64'(core_rsp[c].valid), 64'(mine));
          if (mine) begin
            check($sformatf("core %0d rsp error", c), 64'(core_rsp[c].error), 64'(response.error));
            if (response.check_data) begin
              check($sformatf("core %0d rsp data", c), core_rsp[c].rdata, response.data);
            end
            if (directed_pending[c]) begin
              directed_data[c] = core_rsp[c].rdata;
              directed_error[c] = core_rsp[c].error;
              directed_done[c] = 1'b1;
              directed_pending[c] = 1'b0;
            end
          end
        end
        check("shared rsp valid", 64'(shared_rsp.valid),
              64'(response.valid && response.target == SHARED));
        if (response.valid && response.target == SHARED) begin
          check("shared rsp error", 64'(shared_rsp.error), 64'(response.error));
          if (response.check_data) check("shared rsp data", shared_rsp.rdata, response.data);
          if (directed_pending[SHARED]) begin
            directed_data[SHARED] = shared_rsp.rdata;
            directed_error[SHARED] = shared_rsp.error;
            directed_done[SHARED] = 1'b1;
            directed_pending[SHARED] = 1'b0;
          end
        end
        expected_rsp[cycle%HISTORY].valid = 1'b0;
        check("owner alarm", 64'(alarm[ALARM_OWNER]),
              64'(expected_alarm[cycle%HISTORY][ALARM_OWNER]));
        expected_alarm[cycle%HISTORY] = '0;
      end

      if (lookup_pending) begin
        check("lookup owned", 64'(lookup.owned), 64'(lookup_expect.error));
        check("lookup valid/kind/length", {lookup.valid, lookup.kind, lookup.length},
              lookup_expect.data);
        lookup_pending = 1'b0;
      end
      lookup_pending = lookup_pending_next;
      lookup_expect = lookup_expect_next;
      lookup_pending_next = 1'b0;

      // OWNER CHANGES
      // Ownership is checked the cycle after a request, so a slot asked for in the last cycle
      // keeps its owner one more cycle.
      if (random_owners && $urandom_range(15) == 0) begin
        automatic int slot = int'(pool_low) + $urandom_range(pool_size - 1);
        if (!frozen[slot] && last_request[slot] + 1 < cycle) begin
          owner[slot] = '{
              assigned: $urandom_range(3) != 0,
              owner: part_id_t'($urandom_range(PARTS - 1))
          };
        end
      end

      // CORE REQUESTS
      core_req <= '0;
      for (int c = 0; c < CORES; c++) begin
        if (int'(phase) == c) begin
          automatic key_req_t request = '0;
          if (directed[c].valid) begin
            request = directed[c];
            directed[c].valid = 1'b0;
            directed_pending[c] = 1'b1;
            directed_cycle[c] = cycle;
          end else if (random_cores && $urandom_range(3) != 0) begin
            request = random_request();
          end
          if (request.valid) begin
            core_req[c] <= request;
            model_request(c, request);
          end
        end
      end

      // SHARED REQUESTS
      begin
        automatic key_req_t request = '0;
        if (directed[SHARED].valid) begin
          request = directed[SHARED];
        end else if (random_shared && $urandom_range(1) == 0) begin
          request = random_request();
        end
        shared_req <= request;
        #1;
        if (request.valid && shared_gnt) begin
          if (directed[SHARED].valid) begin
            directed[SHARED].valid   = 1'b0;
            directed_pending[SHARED] = 1'b1;
          end
          model_request(SHARED, request);
        end
      end

      // LOOKUPS
      if (random_lookups) lookup_req <= '0;
      if (random_lookups && $urandom_range(1) == 0) begin
        automatic slot_id_t slot = slot_id_t'(pool_low + $urandom_range(pool_size - 1));
        automatic
        part_id_t
        part = ($urandom_range(
            3
        ) != 0 && owner[slot].assigned) ? owner[slot].owner : part_id_t'($urandom_range(
            PARTS - 1
        ));
        lookup_req <= '{valid: 1'b1, part: part, slot: slot, claim: KEY_CLAIM_NONE, length: '0};
        lookup_expect_next.error = owns(part, slot);
        lookup_expect_next.data = 64'({
          valid_model[slot],
          valid_model[slot] ? kind_model[slot] : KEY_KIND_NONE,
          valid_model[slot] ? length_model[slot] : 7'd0
        });
        lookup_pending_next = !frozen[slot];
        last_request[slot] = cycle;
      end
    end
  end

  // DIRECTED HELPERS
  task automatic issue(int target, logic write, part_id_t part, slot_id_t slot, logic [2:0] word,
                       logic [63:0] data, output logic [63:0] read_data, output logic error);
    directed_done[target] = 1'b0;
    directed[target] = '{
        valid: 1'b1,
        write: write,
        part: part,
        slot: slot,
        word: word,
        wdata: data
    };
    while (!directed_done[target]) @(posedge clk);
    read_data = directed_data[target];
    error = directed_error[target];
  endtask

  task automatic fill_record(int target, part_id_t part, slot_id_t first, int length,
                             key_kind_e kind);
    logic [63:0] ignored;
    logic error;
    for (int s = 0; s < length; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        issue(target, 1'b1, part, slot_id_t'(first + s), 3'(w), {$urandom, $urandom} | 64'd1,
              ignored, error);
        check("fill write accepted", 64'(error), 0);
      end
    end
    @(negedge clk);
    install <= '{valid: 1'b1, part: part, slot: first, kind: kind, length: KEY_LEN_W'(length)};
    @(negedge clk);
    install <= '0;
    valid_model[first]  = 1'b1;
    kind_model[first]   = kind;
    length_model[first] = KEY_LEN_W'(length);
  endtask

  task automatic set_owner(int first, int length, logic assigned, part_id_t part);
    @(negedge clk);
    for (int s = first; s < first + length; s++) begin
      owner[s] = '{assigned: assigned, owner: part};
    end
    @(negedge clk);
  endtask

  // Users of a slot, with a grant that has not yet reached the count
  function automatic int users_of(int slot);
    return int'(dut.u_records.use_q[slot]) + int'(dut.u_records.use_pending[slot]);
  endfunction

  // One claim by lookup, and whether it was granted.
  task automatic claim(key_claim_e kind, part_id_t part, slot_id_t slot, int length,
                       output logic granted);
    @(negedge clk);
    lookup_req <= '{valid: 1'b1, part: part, slot: slot, claim: kind, length: KEY_LEN_W'(length)};
    @(negedge clk);
    lookup_req <= '0;
    @(negedge clk);
    granted = lookup.granted;
    if (granted && kind == KEY_CLAIM_USE) use_model[slot]++;
  endtask

  // A user counted by its owner, or ended by the completion writer.
  task automatic use_event(logic accept, slot_id_t slot);
    logic granted;
    if (accept) begin
      claim(KEY_CLAIM_USE, owner[slot].owner, slot, 0, granted);
      check("use claim granted", 64'(granted), 1);
    end else begin
      @(negedge clk);
      done_release <= '{valid: 1'b1, slot: slot, claim: KEY_CLAIM_USE};
      use_model[slot]--;
      @(negedge clk);
      done_release <= '0;
    end
  endtask

  task automatic give_back(logic from_writer, key_claim_e kind, slot_id_t slot);
    @(negedge clk);
    if (from_writer) done_release <= '{valid: 1'b1, slot: slot, claim: kind};
    else check_release <= '{valid: 1'b1, slot: slot, claim: kind};
    if (kind == KEY_CLAIM_USE) use_model[slot]--;
    @(negedge clk);
    done_release  <= '0;
    check_release <= '0;
  endtask

  task automatic lookup_check(part_id_t part, slot_id_t slot, logic owned, logic valid, logic busy,
                              string what);
    @(negedge clk);
    lookup_req <= '{valid: 1'b1, part: part, slot: slot, claim: KEY_CLAIM_NONE, length: '0};
    @(negedge clk);
    lookup_req <= '0;
    @(negedge clk);
    check({what, " owned"}, 64'(lookup.owned), 64'(owned));
    check({what, " valid"}, 64'(lookup.valid), 64'(valid));
    check({what, " busy"}, 64'(lookup.busy), 64'(busy));
    if (valid) begin
      check({what, " kind"}, 64'(lookup.kind), 64'(kind_model[slot]));
      check({what, " length"}, 64'(lookup.length), 64'(length_model[slot]));
    end
  endtask

  // Runs a zeroization and returns its response. The model is zeroed when it ends well.
  task automatic zeroize(logic from_owner, part_id_t part, slot_id_t first, int length,
                         output key_zero_rsp_t response, output int unsigned cycles);
    key_zero_req_t request = '{
        valid: 1'b1,
        part: part,
        first: first,
        length: KEY_LEN_W'(length)
    };
    for (int s = first; s < first + length && s < SLOTS; s++) frozen[s] = 1'b1;
    @(negedge clk);
    if (from_owner) owner_zero <= request;
    else job_zero <= request;
    #1;
    while (!(from_owner ? owner_zero_ready : job_zero_ready)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    if (from_owner) owner_zero <= '0;
    else job_zero <= '0;
    cycles   = 0;
    response = '0;
    while (!(from_owner ? owner_zero_rsp.done : job_zero_rsp.done) && cycles < 100000) begin
      @(posedge clk);
      #1;
      cycles++;
    end
    response = from_owner ? owner_zero_rsp : job_zero_rsp;
    check("zeroization ends", 64'(cycles < 100000), 1);
  endtask

  function automatic void zero_model(slot_id_t first, int length);
    for (int s = first; s < first + length; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        memory[s*SLOT_WORDS+w] = '0;
        known[s*SLOT_WORDS+w]  = 1'b1;
      end
      valid_model[s] = 1'b0;
      frozen[s] = 1'b0;
    end
  endfunction

  task automatic read_back_check(int target, part_id_t part, slot_id_t first, int length,
                                 string what);
    logic [63:0] data;
    logic error;
    for (int s = 0; s < length; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        issue(target, 1'b0, part, slot_id_t'(first + s), 3'(w), '0, data, error);
      end
    end
    check({what, " read back"}, 0, 0);
  endtask

  // RECORD CLAIMS
  // Lookup response of a claim as the validator reads it: the status the job completes with.
  function automatic status_e claim_status(key_claim_e kind);
    if (!lookup.owned || lookup.busy) return ST_KEY_SLOT;
    if (lookup.writing) return ST_KEY_STATE;
    if (kind == KEY_CLAIM_WRITE && lookup.overlap) return ST_KEY_SLOT;
    if (kind != KEY_CLAIM_WRITE && !lookup.valid) return ST_KEY_SLOT;
    return ST_OK;
  endfunction

  task automatic claim_check(key_claim_e kind, part_id_t part, slot_id_t slot, int length,
                             status_e expected, string what);
    logic granted;
    claim(kind, part, slot, length, granted);
    check({what, " status"}, 64'(claim_status(kind)), 64'(expected));
    check({what, " granted"}, 64'(granted), 64'(expected == ST_OK));
    // a claim granted in error goes back at once, so that the test runs on
    if (granted && expected != ST_OK) give_back(1'b0, kind, slot);
  endtask

  // Users, writers and zeroization claims decide in the lookup cycle.
  task automatic test_claims();
    part_id_t part = part_id_t'(1);
    part_id_t other = part_id_t'(0);
    slot_id_t first = 9'd120;
    set_owner(first, 3, 1'b1, part);
    fill_record(SHARED, part, first, 3, KEY_KIND_P384);

    claim_check(KEY_CLAIM_USE, other, first, 0, ST_KEY_SLOT, "use by another partition");
    claim_check(KEY_CLAIM_USE, part, first + 1, 0, ST_KEY_SLOT, "use of a slot inside the record");
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "first user");
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "second user");
    check("two users counted", 64'(users_of(first)), 2);
    check("record counted", 64'(key_quiet[first]), 0);

    // a write claim marks the record at once, and its users keep running
    claim_check(KEY_CLAIM_WRITE, other, first, 3, ST_KEY_SLOT, "write by another partition");
    claim_check(KEY_CLAIM_WRITE, part, first, 3, ST_OK, "write claim");
    check("writing at once", 64'(key_writing[first]), 1);
    check("not valid from the write claim", 64'(dut.u_records.record_valid[first]), 0);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_STATE, "use while writing");
    claim_check(KEY_CLAIM_WRITE, part, first, 3, ST_KEY_STATE, "second write");
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_KEY_STATE, "zeroization while writing");
    check("users kept", 64'(users_of(first)), 2);

    // both releases of one slot in one cycle count twice
    @(negedge clk);
    done_release  <= '{valid: 1'b1, slot: first, claim: KEY_CLAIM_USE};
    check_release <= '{valid: 1'b1, slot: first, claim: KEY_CLAIM_USE};
    @(negedge clk);
    done_release  <= '0;
    check_release <= '0;
    use_model[first] -= 2;
    check("both users ended", 64'(users_of(first)), 0);
    check("quiet after the last user", 64'(key_quiet[first]), 1);

    // a write turned down by the validator leaves no valid record either
    give_back(1'b0, KEY_CLAIM_WRITE, first);
    valid_model[first] = 1'b0;
    check("write given back", 64'(key_writing[first]), 0);
    check("no record after the write was turned down", 64'(key_valid[first]), 0);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_SLOT, "use after the write was turned down");

    // a write that completes without an install leaves no valid record
    fill_record(SHARED, part, first, 3, KEY_KIND_P384);
    claim_check(KEY_CLAIM_WRITE, part, first, 3, ST_OK, "import claim");
    give_back(1'b1, KEY_CLAIM_WRITE, first);
    check("failed import leaves no record", 64'(key_valid[first]), 0);
    valid_model[first] = 1'b0;
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_SLOT, "use after a failed import");

    // a claim tested in the cycle of a release of the same slot
    fill_record(SHARED, part, first, 3, KEY_KIND_P384);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "user before the crossing");
    @(negedge clk);
    lookup_req <= '{valid: 1'b1, part: part, slot: first, claim: KEY_CLAIM_USE, length: '0};
    @(negedge clk);
    lookup_req   <= '0;
    done_release <= '{valid: 1'b1, slot: first, claim: KEY_CLAIM_USE};
    @(negedge clk);
    done_release <= '0;
    check("claim and release crossing", 64'(users_of(first)), 1);
    give_back(1'b1, KEY_CLAIM_USE, first);
    use_model[first] = 0;
  endtask

  // Valid only after the last write: an import installs as its write claim is given back, and a
  // generation installs while its context still holds the record.
  task automatic test_valid_after_last_write();
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd130;
    set_owner(first, 4, 1'b1, part);

    // import
    claim_check(KEY_CLAIM_WRITE, part, first, 4, ST_OK, "import claim on empty slots");
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_STATE, "use of a record being imported");
    @(negedge clk);
    install <= '{valid: 1'b1, part: part, slot: first, kind: KEY_KIND_P521, length: 7'd4};
    done_release <= '{valid: 1'b1, slot: first, claim: KEY_CLAIM_WRITE};
    @(negedge clk);
    install <= '0;
    done_release <= '0;
    valid_model[first] = 1'b1;
    kind_model[first] = KEY_KIND_P521;
    length_model[first] = 7'd4;
    check("imported record valid", 64'(key_valid[first]), 1);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "use of the imported record");

    // generation over the same record: the context holds it past the job's own claim
    claim_check(KEY_CLAIM_WRITE, part, first, 4, ST_OK, "generation claim");
    @(negedge clk);
    kg_claim <= '{valid: 1'b1, part: part, slot: first, claim: KEY_CLAIM_WRITE, length: '0};
    kg_free[part] <= 1'b1;
    @(negedge clk);
    kg_claim <= '0;
    kg_free[part] <= 1'b0;
    check("context waits for the user", 64'(kg_quiet[part]), 0);
    give_back(1'b1, KEY_CLAIM_USE, first);
    check("context sees its record quiet", 64'(kg_quiet[part]), 1);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_STATE, "use while the context writes");

    // the context installs before the request's completion gives its claim back
    @(negedge clk);
    install <= '{valid: 1'b1, part: part, slot: first, kind: KEY_KIND_P256, length: 7'd3};
    @(negedge clk);
    install <= '0;
    kind_model[first] = KEY_KIND_P256;
    length_model[first] = 7'd3;
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_STATE, "use before the context is free");
    @(negedge clk);
    kg_free[part] <= 1'b1;
    @(negedge clk);
    check("still held by the request", 64'(key_writing[first]), 1);
    give_back(1'b1, KEY_CLAIM_WRITE, first);
    check("generated record valid", 64'(key_valid[first]), 1);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "use of the generated record");
    give_back(1'b1, KEY_CLAIM_USE, first);

    // a generation that ends without an install leaves no valid record
    claim_check(KEY_CLAIM_WRITE, part, first, 4, ST_OK, "second generation claim");
    @(negedge clk);
    kg_claim <= '{valid: 1'b1, part: part, slot: first, claim: KEY_CLAIM_WRITE, length: '0};
    @(negedge clk);
    kg_claim <= '0;
    kg_free[part] <= 1'b0;
    give_back(1'b1, KEY_CLAIM_WRITE, first);
    @(negedge clk);
    kg_free[part] <= 1'b1;
    @(negedge clk);
    valid_model[first] = 1'b0;
    check("failed generation leaves no record", 64'(key_valid[first] || key_writing[first]), 0);
  endtask

  // A partition reset ends every claim on the partition's records, and no other.
  task automatic test_partition_clear();
    part_id_t part = part_id_t'(1);
    part_id_t other = part_id_t'(0);
    slot_id_t first = 9'd140;
    set_owner(first, 1, 1'b1, part);
    set_owner(first + 1, 1, 1'b1, other);
    fill_record(SHARED, part, first, 1, KEY_KIND_X25519);
    fill_record(SHARED, other, first + 1, 1, KEY_KIND_X25519);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "user of the reset partition");
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "second user of the reset partition");
    claim_check(KEY_CLAIM_USE, other, first + 1, 0, ST_OK, "user of another partition");
    @(negedge clk);
    part_clear[part] <= 1'b1;
    @(negedge clk);
    part_clear[part] <= 1'b0;
    use_model[first] = 0;
    check("reset partition's count cleared", 64'(key_quiet[first]), 1);
    check("record kept", 64'(key_valid[first]), 1);
    check("other partition's count kept", 64'(users_of(first+1)), 1);
    give_back(1'b1, KEY_CLAIM_USE, first + 1);

    // a write claim cut off by the reset leaves no record
    claim_check(KEY_CLAIM_WRITE, part, first, 1, ST_OK, "import of the reset partition");
    @(negedge clk);
    part_clear[part] <= 1'b1;
    @(negedge clk);
    part_clear[part] <= 1'b0;
    valid_model[first] = 1'b0;
    check("reset import leaves no record", 64'(key_valid[first] || key_writing[first]), 0);

    // a zeroization claim outlives the reset, and the engine takes it once its user is cleared
    fill_record(SHARED, part, first, 1, KEY_KIND_X25519);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "user before the reset");
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_OK, "zeroization claim before the reset");
    @(negedge clk);
    part_clear[part] <= 1'b1;
    @(negedge clk);
    part_clear[part] <= 1'b0;
    use_model[first] = 0;
    check("zeroization claim kept through the reset", 64'(dut.u_records.zero_claimed[first]), 1);
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_KEY_SLOT, "zeroization claim after the reset");
    begin
      key_zero_rsp_t response;
      int unsigned cycles;
      zeroize(1'b0, part, first, 1, response, cycles);
      check("zeroization claimed before the reset ok", 64'(response.ok), 1);
    end
    zero_model(first, 1);
  endtask

  // A zeroization claim makes the record unusable at once, and the engine takes it over.
  task automatic test_zero_claim();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(1);
    slot_id_t first = 9'd150;
    set_owner(first, 2, 1'b1, part);
    fill_record(SHARED, part, first, 2, KEY_KIND_P384);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_OK, "user before the zeroization");
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_OK, "zeroization claim");
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_SLOT, "use after the zeroization claim");
    claim_check(KEY_CLAIM_WRITE, part, first, 2, ST_KEY_SLOT, "import after the zeroization claim");
    fork
      zeroize(1'b0, part, first, 2, response, cycles);
      begin
        repeat (20) @(negedge clk);
        check("zeroization waits for the user", 64'(job_zero_rsp.done || dut.u_engine.state_q > ENGINE_WAIT), 0);
        give_back(1'b1, KEY_CLAIM_USE, first);
      end
    join
    check("claimed zeroization ok", 64'(response.ok), 1);
    zero_model(first, 2);
    check("claim taken over by the engine", 64'(dut.u_records.zero_claimed[first]), 0);

    // a claim the validator gives back frees the record
    fill_record(SHARED, part, first, 2, KEY_KIND_P384);
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_OK, "zeroization claim turned down");
    give_back(1'b0, KEY_CLAIM_ZERO, first);
    claim_check(KEY_CLAIM_USE, part, first, 0, ST_KEY_SLOT, "record after a given-back claim");
    valid_model[first] = 1'b0;
  endtask

  // No window: a user claimed in any cycle up to the owner change's mark is waited for, and the
  // engine takes the request and writes within a frame of the last user's end.
  task automatic test_no_window();
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd160;
    for (int offset = 0; offset < 6; offset++) begin
      key_zero_rsp_t response;
      int unsigned cycles;
      int users = 0;
      int unsigned last_end = 0;
      int unsigned first_write = 0;
      set_owner(first, 1, 1'b1, part);
      fill_record(SHARED, part, first, 1, KEY_KIND_X25519);
      fork
        // The owner change comes one cycle after the first claim, because the key store tests a
        // claim in the cycle after its request.
        begin
          @(negedge clk);
          zeroize(1'b1, part, first, 1, response, cycles);
        end
        begin
          // a use claim in every cycle around the owner change
          repeat (offset) @(negedge clk);
          for (int c = 0; c < 12; c++) begin
            @(negedge clk);
            if (c > 1 && lookup.granted) users++;
            lookup_req <= '{valid: 1'b1, part: part, slot: first, claim: KEY_CLAIM_USE,
                            length: '0};
          end
          @(negedge clk);
          lookup_req <= '0;
          if (lookup.granted) users++;
          @(negedge clk);
          if (lookup.granted) users++;
          repeat (10) @(negedge clk);
          if (users > 0) begin
            check("owner change waits for every counted user", 64'(owner_zero_ready), 0);
            check("engine idle meanwhile", 64'(dut.u_engine.state_q), 0);
            check("users counted", 64'(users_of(first)), 64'(users));
          end
          for (int u = 0; u < users; u++) give_back(1'b1, KEY_CLAIM_USE, first);
          last_end = cycle;
        end
        begin
          @(posedge clk iff (dut.engine_issue && dut.u_engine.state_q == ENGINE_WRITE));
          first_write = cycle;
        end
      join
      check("zeroization after the users ok", 64'(response.ok), 1);
      if (users > 0) begin
        check("first write within a frame of the last user", 64'(first_write >= last_end
              && first_write - last_end <= FRAME_LEN + 4), 1);
      end
      check("some offsets see users", 64'(offset > 1 || users > 0), 1);
      use_model[first] = 0;
      zero_model(first, 1);
    end
  endtask

  // After a zeroization, a refused one never shows the earlier record busy.
  task automatic test_stale_flag();
    key_zero_rsp_t response;
    int unsigned cycles;
    int busy_seen = 0;
    part_id_t part = part_id_t'(1);
    slot_id_t first = 9'd170;
    set_owner(first, 1, 1'b1, part);
    fill_record(SHARED, part, first, 1, KEY_KIND_P256);
    zeroize(1'b0, part, first, 1, response, cycles);
    zero_model(first, 1);
    fill_record(SHARED, part, first, 1, KEY_KIND_P256);
    fork
      zeroize(1'b0, part, slot_id_t'(SLOTS - 1), 2, response, cycles);
      begin
        repeat (8) begin
          @(negedge clk);
          lookup_req <= '{valid: 1'b1, part: part, slot: first, claim: KEY_CLAIM_NONE, length: '0};
          @(posedge clk);
          #1;
          if (dut.u_records.engine_busy[first]) busy_seen++;
        end
        @(negedge clk);
        lookup_req <= '0;
      end
    join
    check("refused zeroization", 64'(response.refused), 1);
    check("earlier record never busy", 64'(busy_seen), 0);
    frozen[SLOTS-1] = 1'b0;
    frozen[first] = 1'b0;
  endtask

  // RECORD OVERLAP
  // A write claim whose range meets another live record is refused in its own cycle, whichever
  // came first, and the record at the writer's own header never counts.
  task automatic overlap_release(slot_id_t slot);
    give_back(1'b0, KEY_CLAIM_WRITE, slot);
  endtask

  task automatic test_overlap();
    key_zero_rsp_t response;
    int unsigned cycles;
    logic granted;
    part_id_t part = part_id_t'(1);
    slot_id_t header = 9'd236;
    set_owner(228, 72, 1'b1, part);

    // user first: a P-521 record in use, then writers around it
    fill_record(SHARED, part, header, 6, KEY_KIND_P521);
    claim_check(KEY_CLAIM_USE, part, header, 0, ST_OK, "user of the P-521 record");
    claim_check(KEY_CLAIM_WRITE, part, header + 2, 3, ST_KEY_SLOT, "writer inside the record");
    claim_check(KEY_CLAIM_WRITE, part, header + 5, 3, ST_KEY_SLOT, "writer over the last slot");
    claim_check(KEY_CLAIM_WRITE, part, header - 2, 3, ST_KEY_SLOT, "writer over the header");
    claim_check(KEY_CLAIM_WRITE, part, header - 3, 3, ST_OK, "writer just below");
    overlap_release(header - 3);
    claim_check(KEY_CLAIM_WRITE, part, header + 6, 3, ST_OK, "writer just above");
    overlap_release(header + 6);
    check("record kept valid", 64'(key_valid[header]), 1);
    check("user kept", 64'(users_of(header)), 1);

    // a shorter rewrite at the header keeps the old reach while the old user reads it
    claim_check(KEY_CLAIM_WRITE, part, header, 3, ST_OK, "shorter rewrite at the header");
    claim_check(KEY_CLAIM_WRITE, part, header + 3, 3, ST_KEY_SLOT, "writer over the old tail");
    overlap_release(header);
    valid_model[header] = 1'b0;
    claim_check(KEY_CLAIM_WRITE, part, header + 3, 3, ST_KEY_SLOT,
                "writer over slots a counted user reads");
    give_back(1'b1, KEY_CLAIM_USE, header);
    claim_check(KEY_CLAIM_WRITE, part, header + 3, 3, ST_OK, "writer once the user has ended");
    overlap_release(header + 3);

    // writer first: a held record refuses a second writer over its slots
    claim_check(KEY_CLAIM_WRITE, part, header, 6, ST_OK, "first writer");
    claim_check(KEY_CLAIM_WRITE, part, header + 4, 3, ST_KEY_SLOT, "second writer over the first");
    claim_check(KEY_CLAIM_WRITE, part, header - 1, 3, ST_KEY_SLOT, "second writer from below");
    claim_check(KEY_CLAIM_WRITE, part, header, 3, ST_KEY_STATE, "second writer at the header");
    overlap_release(header);

    // back-to-back claims: the second sees the first's grant before it reaches the table
    @(negedge clk);
    lookup_req <= '{valid: 1'b1, part: part, slot: header, claim: KEY_CLAIM_WRITE, length: 7'd4};
    @(negedge clk);
    lookup_req <= '{valid: 1'b1, part: part, slot: header + 3, claim: KEY_CLAIM_WRITE,
                    length: 7'd3};
    @(negedge clk);
    lookup_req <= '0;
    check("first of two claims granted", 64'(lookup.granted), 1);
    @(negedge clk);
    check("second of two claims refused", 64'(lookup.granted), 0);
    check("second of two claims sees the overlap", 64'(lookup.overlap), 1);
    overlap_release(header);

    // an install shows in the cycle after it, before the table holds it, and the claim asked for
    // together with the install is tested in that cycle
    @(negedge clk);
    install <= '{valid: 1'b1, part: part, slot: header, kind: KEY_KIND_P384, length: 7'd4};
    lookup_req <= '{valid: 1'b1, part: part, slot: header + 2, claim: KEY_CLAIM_WRITE,
                    length: 7'd3};
    @(negedge clk);
    install <= '0;
    lookup_req <= '0;
    @(negedge clk);
    check("writer right after an install refused", 64'(lookup.granted), 0);
    valid_model[header] = 1'b1;
    kind_model[header] = KEY_KIND_P384;
    length_model[header] = 7'd4;

    // a record being zeroized keeps its slots until the engine has ended
    claim_check(KEY_CLAIM_ZERO, part, header, 0, ST_OK, "zeroization claim");
    claim_check(KEY_CLAIM_WRITE, part, header + 1, 3, ST_KEY_SLOT, "writer over a zeroized record");
    zeroize(1'b0, part, header, 4, response, cycles);
    check("zeroization ok", 64'(response.ok), 1);
    zero_model(header, 4);
    @(negedge clk);
    claim_check(KEY_CLAIM_WRITE, part, header + 1, 3, ST_OK, "writer after the zeroization");
    overlap_release(header + 1);

    // an owner change marks the record that holds its slot
    fill_record(SHARED, part, header, 4, KEY_KIND_P384);
    claim_check(KEY_CLAIM_USE, part, header, 0, ST_OK, "user before the owner change");
    fork
      zeroize(1'b1, part, header + 3, 1, response, cycles);
      begin
        repeat (6) @(negedge clk);
        claim_check(KEY_CLAIM_WRITE, part, header + 2, 3, ST_KEY_SLOT,
                    "writer over a record whose owner change waits");
        claim_check(KEY_CLAIM_WRITE, part, header + 4, 2, ST_OK, "writer past that record");
        overlap_release(header + 4);
        give_back(1'b1, KEY_CLAIM_USE, header);
      end
    join
    check("owner change ok", 64'(response.ok), 1);
    zero_model(header + 3, 1);
    valid_model[header] = 1'b0;
    @(negedge clk);

    // a generation's context keeps its record after the request's own claim has ended
    claim_check(KEY_CLAIM_WRITE, part, header, 3, ST_OK, "generation claim");
    @(negedge clk);
    kg_claim <= '{valid: 1'b1, part: part, slot: header, claim: KEY_CLAIM_WRITE, length: '0};
    @(negedge clk);
    kg_claim <= '0;
    kg_free[part] <= 1'b0;
    give_back(1'b1, KEY_CLAIM_WRITE, header);
    claim_check(KEY_CLAIM_WRITE, part, header + 2, 3, ST_KEY_SLOT, "writer over a context's record");
    @(negedge clk);
    kg_free[part] <= 1'b1;
    @(negedge clk);
    claim_check(KEY_CLAIM_WRITE, part, header + 2, 3, ST_OK, "writer after the context");
    overlap_release(header + 2);

    // a longer rewrite at the header over empty slots is granted
    fill_record(SHARED, part, header, 3, KEY_KIND_P256);
    claim_check(KEY_CLAIM_WRITE, part, header, 6, ST_OK, "longer rewrite at the header");
    overlap_release(header);
    valid_model[header] = 1'b0;
    claim(KEY_CLAIM_WRITE, part, header, 6, granted);
    check("writer over nothing granted", 64'(granted), 1);
    overlap_release(header);
  endtask

  // ZEROIZATIONS SIDE BY SIDE
  // A request whose record is in use is not taken, and the engine serves free ones meanwhile, an
  // owner change first.
  task automatic test_zero_beside();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t busy_part = part_id_t'(1);
    part_id_t free_part = part_id_t'(PARTS - 1);
    slot_id_t busy_header = 9'd320;
    slot_id_t free_header = 9'd330;
    slot_id_t owner_header = 9'd340;
    set_owner(busy_header, 2, 1'b1, busy_part);
    set_owner(free_header, 1, 1'b1, free_part);
    set_owner(owner_header, 3, 1'b1, free_part);
    fill_record(SHARED, busy_part, busy_header, 2, KEY_KIND_P384);
    fill_record(SHARED, free_part, free_header, 1, KEY_KIND_X25519);
    claim_check(KEY_CLAIM_USE, busy_part, busy_header, 0, ST_OK, "user of the busy record");
    claim_check(KEY_CLAIM_ZERO, busy_part, busy_header, 0, ST_OK, "claim of the busy record");
    claim_check(KEY_CLAIM_ZERO, free_part, free_header, 0, ST_OK, "claim of the free record");

    // the busy request is offered and not taken
    @(negedge clk);
    job_zero <= '{valid: 1'b1, part: busy_part, first: busy_header, length: 7'd2};
    repeat (40) begin
      @(negedge clk);
      check("busy request not taken", 64'(job_zero_ready), 0);
    end
    check("engine idle beside the busy request", 64'(dut.u_engine.state_q), 0);

    // the free request is taken and ends while the busy one still waits
    zeroize(1'b0, free_part, free_header, 1, response, cycles);
    check("free zeroization ok", 64'(response.ok), 1);
    zero_model(free_header, 1);
    check("busy record still marked", 64'(dut.u_records.engine_busy[busy_header]), 1);

    // an owner change of a busy record waits beside a free job request
    fill_record(SHARED, free_part, owner_header, 3, KEY_KIND_RSA);
    use_event(1'b1, owner_header);
    fork
      zeroize(1'b1, free_part, owner_header + 1, 1, response, cycles);
      begin
        repeat (10) @(negedge clk);
        check("owner change waits for its user", 64'(owner_zero_ready), 0);
        check("owner change marks its record", 64'(dut.u_records.engine_busy[owner_header]), 1);
        fill_record(SHARED, free_part, free_header, 1, KEY_KIND_X25519);
        claim_check(KEY_CLAIM_ZERO, free_part, free_header, 0, ST_OK, "second free claim");
        begin
          key_zero_rsp_t job_response;
          int unsigned job_cycles;
          zeroize(1'b0, free_part, free_header, 1, job_response, job_cycles);
          check("job beside a waiting owner change ok", 64'(job_response.ok), 1);
          zero_model(free_header, 1);
        end
        check("owner change still waits", 64'(owner_zero_rsp.done || owner_zero_ready), 0);

        // once the owner change is free it goes before a free job request
        fill_record(SHARED, free_part, free_header, 1, KEY_KIND_X25519);
        claim_check(KEY_CLAIM_ZERO, free_part, free_header, 0, ST_OK, "third free claim");
        @(negedge clk);
        done_release <= '{valid: 1'b1, slot: owner_header, claim: KEY_CLAIM_USE};
        use_model[owner_header]--;
        @(negedge clk);
        done_release <= '0;
        // both free states are registered, so the owner change is seen free from the next cycle
        @(negedge clk);
        job_zero <= '{valid: 1'b1, part: free_part, first: free_header, length: 7'd1};
        #1;
        check("owner change first", 64'(owner_zero_ready && !job_zero_ready), 1);
        @(negedge clk);
        job_zero <= '0;
      end
    join
    check("owner change ok", 64'(response.ok), 1);
    zero_model(owner_header + 1, 1);
    valid_model[owner_header] = 1'b0;
    zeroize(1'b0, free_part, free_header, 1, response, cycles);
    check("job after the owner change ok", 64'(response.ok), 1);
    zero_model(free_header, 1);

    // the busy request is taken once its user ends
    give_back(1'b1, KEY_CLAIM_USE, busy_header);
    zeroize(1'b0, busy_part, busy_header, 2, response, cycles);
    check("busy zeroization ok after its user", 64'(response.ok), 1);
    zero_model(busy_header, 2);
  endtask

  // OWNER CHANGE MARKED AS THE ENGINE ENDS
  // A job zeroization drains while an owner change arrives, so the mark falls in the engine's last
  // cycle. Both the owner change's record and the KEY_ZEROIZE offered beside it are free in the
  // first idle cycle, so the owner change is taken first.
  task automatic test_owner_first_at_mark();
    key_zero_rsp_t job_response;
    key_zero_rsp_t owner_response;
    part_id_t job_part = part_id_t'(1);
    part_id_t owner_part = part_id_t'(0);
    slot_id_t busy_header = 9'd440;
    slot_id_t job_header = 9'd444;
    slot_id_t owner_header = 9'd450;
    set_owner(busy_header, 1, 1'b1, job_part);
    set_owner(job_header, 2, 1'b1, job_part);
    set_owner(owner_header, 3, 1'b1, owner_part);
    fill_record(SHARED, job_part, busy_header, 1, KEY_KIND_X25519);
    fill_record(SHARED, job_part, job_header, 2, KEY_KIND_P384);
    fill_record(SHARED, owner_part, owner_header, 3, KEY_KIND_RSA);
    claim_check(KEY_CLAIM_ZERO, job_part, busy_header, 0, ST_OK, "claim of the first record");
    claim_check(KEY_CLAIM_ZERO, job_part, job_header, 0, ST_OK, "claim of the second record");

    // the first request takes the engine, and the second is offered from then on
    @(negedge clk);
    job_zero <= '{valid: 1'b1, part: job_part, first: busy_header, length: 7'd1};
    #1;
    while (!job_zero_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job_zero <= '{valid: 1'b1, part: job_part, first: job_header, length: 7'd2};

    // owner change from the engine's first drain cycle
    while (dut.u_engine.state_q != 3'd6) @(negedge clk);
    owner_zero <= '{valid: 1'b1, part: owner_part, first: owner_header + 1, length: 7'd1};
    while (!job_zero_rsp.done) begin
      @(posedge clk);
      #1;
    end
    check("first zeroization ok", 64'(job_zero_rsp.ok), 1);
    check("owner change marked by the engine's last cycle",
          64'(dut.owner_mark || dut.u_search.owner_marked_q), 1);
    check("owner record free at its mark", 64'(dut.u_engine.owner_free), 1);
    @(posedge clk);
    #1;
    check("engine idle after the first zeroization", 64'(dut.u_engine.state_q), 0);
    check("owner change first at its mark", 64'({owner_zero_ready, job_zero_ready}), 64'(2'b10));

    fork
      begin
        @(negedge clk);
        #1;
        while (!owner_zero_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        owner_zero <= '0;
        while (!owner_zero_rsp.done) begin
          @(posedge clk);
          #1;
        end
        owner_response = owner_zero_rsp;
      end
      begin
        @(negedge clk);
        #1;
        while (!job_zero_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        job_zero <= '0;
        while (!job_zero_rsp.done) begin
          @(posedge clk);
          #1;
        end
        job_response = job_zero_rsp;
      end
    join
    check("owner zeroization ok", 64'(owner_response.ok), 1);
    check("second zeroization ok", 64'(job_response.ok), 1);
    zero_model(busy_header, 1);
    zero_model(job_header, 2);
    zero_model(owner_header + 1, 1);
    valid_model[owner_header] = 1'b0;
  endtask

  // WRITER ON AN OLD RECORD DURING AN OWNER CHANGE'S SEARCH
  // An import claims the header of a longer valid record in the cycle after an owner change of
  // that record's fifth slot arrives. The import's own range stops short of the slot, but the
  // claim keeps the old length, so the record it names still holds the slot.
  task automatic test_writer_in_owner_search();
    key_zero_rsp_t response;
    logic granted;
    part_id_t part = part_id_t'(0);
    slot_id_t header = 9'd500;
    set_owner(header, 6, 1'b1, part);
    fill_record(SHARED, part, header, 6, KEY_KIND_P521);
    @(negedge clk);
    owner_zero <= '{valid: 1'b1, part: part, first: header + 4, length: 7'd1};
    lookup_req <= '{valid: 1'b1, part: part, slot: header, claim: KEY_CLAIM_WRITE, length: 7'd3};
    @(negedge clk);
    lookup_req <= '0;
    @(negedge clk);
    granted = lookup.granted;
    check("writer refused beside a waiting owner change", 64'(claim_status(KEY_CLAIM_WRITE)),
          64'(ST_KEY_SLOT));
    check("writer not granted beside a waiting owner change", 64'(granted), 0);
    if (granted) give_back(1'b0, KEY_CLAIM_WRITE, header);

    #1;
    while (!owner_zero_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    owner_zero <= '0;
    while (!owner_zero_rsp.done) begin
      @(posedge clk);
      #1;
    end
    response = owner_zero_rsp;
    check("owner zeroization ok", 64'(response.ok), 1);
    zero_model(header + 4, 1);
    valid_model[header] = 1'b0;
  endtask

  // OWNER CHANGE INSIDE A RECORD BEING ZEROIZED
  // A KEY_ZEROIZE claim waits for the record's user while an owner change names a slot in the
  // middle of the record. The owner takes effect when the owner change ends, as the register file
  // does it.
  task automatic test_owner_in_zeroized_record();
    key_zero_rsp_t owner_response;
    key_zero_rsp_t job_response;
    int unsigned owner_cycles;
    int unsigned job_cycles;
    part_id_t part = part_id_t'(1);
    part_id_t other = part_id_t'(0);
    slot_id_t header = 9'd480;
    slot_id_t moved = header + 3;
    logic early = 1'b0;
    set_owner(header, 6, 1'b1, part);
    fill_record(SHARED, part, header, 6, KEY_KIND_P521);
    claim_check(KEY_CLAIM_USE, part, header, 0, ST_OK, "user of the record");
    claim_check(KEY_CLAIM_ZERO, part, header, 0, ST_OK, "zeroization claim beside its user");

    fork
      zeroize(1'b1, part, moved, 1, owner_response, owner_cycles);
      zeroize(1'b0, part, header, 6, job_response, job_cycles);
      begin
        repeat (200) begin
          @(negedge clk);
          if (dut.u_engine.state_q != 0 && users_of(header) != 0) early = 1'b1;
        end
        give_back(1'b1, KEY_CLAIM_USE, header);
      end
      begin
        logic moved_ok;
        #1;
        while (!owner_zero_rsp.done) begin
          @(posedge clk);
          #1;
        end
        moved_ok = owner_zero_rsp.ok;
        @(negedge clk);
        if (moved_ok) owner[moved] = '{assigned: 1'b1, owner: other};
      end
    join
    check("owner change waits for the user of a record being zeroized", 64'(early), 0);
    check("owner change inside the record ok", 64'(owner_response.ok), 1);

    // every slot the partition still owns holds no word of the key
    for (int s = 0; s < 6; s++) begin
      if (slot_id_t'(header + s) != moved) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          logic [63:0] data;
          logic error;
          known[address(header+s, 3'(w))] = 1'b0;
          issue(SHARED, 1'b0, part, slot_id_t'(header + s), 3'(w), '0, data, error);
          check($sformatf("slot %0d zeroized although a slot before it moved", s), data, 0);
        end
      end
    end
    zero_model(header, 6);
    owner[moved] = '{assigned: 1'b1, owner: part};
  endtask

  // A writer turned down after its claim leaves the old record invalid while its user still reads
  // it, and an owner change of a slot inside that record must wait for the user.
  task automatic test_owner_after_refused_writer();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(1);
    slot_id_t header = 9'd490;
    logic early = 1'b0;
    set_owner(header, 6, 1'b1, part);
    fill_record(SHARED, part, header, 6, KEY_KIND_P521);
    claim_check(KEY_CLAIM_USE, part, header, 0, ST_OK, "user of the old record");
    claim_check(KEY_CLAIM_WRITE, part, header, 6, ST_OK, "rewrite at the header");
    give_back(1'b0, KEY_CLAIM_WRITE, header);
    valid_model[header] = 1'b0;

    fork
      zeroize(1'b1, part, header + 3, 1, response, cycles);
      begin
        repeat (200) begin
          @(negedge clk);
          if (dut.u_engine.state_q != 0 && users_of(header) != 0) early = 1'b1;
        end
        give_back(1'b1, KEY_CLAIM_USE, header);
      end
    join
    check("owner change waits for the user of a record left by a refused writer", 64'(early), 0);
    check("owner change after a refused writer ok", 64'(response.ok), 1);
    zero_model(header + 3, 1);
  endtask

  // STUCK WORD
  // A word that keeps a nonzero value of its own whatever is written to it, as the proof's RAM
  // model can make any word. It is laid over the RAM array at every falling edge, which only the
  // flop build of the RAM allows, so its test is left out of the build with the macro models.
  logic        stuck_on = 1'b0;
  int unsigned stuck_address = 0;
  logic [63:0] stuck_value = '0;
  logic        stuck_run_q;  // the running zeroization's range holds the stuck word

`ifndef SRG_SRAM_MACROS
  always @(negedge clk) begin
    if (stuck_on) dut.u_ram.g_flops.memory[stuck_address] <= stuck_value;
  end
`endif

  function automatic logic holds_stuck(key_zero_req_t request);
    int unsigned slot = stuck_address / SLOT_WORDS;
    return slot >= int'(request.first) && slot < int'(request.first) + int'(request.length);
  endfunction

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_run_q <= 1'b0;
    end else if (owner_zero.valid && owner_zero_ready) begin
      stuck_run_q <= stuck_on && holds_stuck(owner_zero);
    end else if (job_zero.valid && job_zero_ready) begin
      stuck_run_q <= stuck_on && holds_stuck(job_zero);
    end
  end

  // Job zeroizations, claimed or not, and owner changes over a stuck word fail with the
  // zeroization alarm, and the rest of their range reads back as zero.
  task automatic test_stuck_word();
    part_id_t part = part_id_t'(1 % PARTS);
    slot_id_t first = 9'd360;
    for (int run = 0; run < 16; run++) begin
      key_zero_rsp_t response;
      int unsigned cycles;
      int length;
      int stuck_slot;
      logic from_owner;
      logic [63:0] data;
      logic error;
      alarm_vec_t seen;
      length = 1 + run % 3;
      stuck_slot = int'(first) + (run / 3) % length;
      from_owner = run % 4 == 3;
      set_owner(first, length, 1'b1, part);
      fill_record(SHARED, part, first, length, KEY_KIND_RSA);
      stuck_address = address(slot_id_t'(stuck_slot), 3'(run));
      stuck_value = {$urandom, $urandom} | 64'd1;
      stuck_on = 1'b1;
      if (from_owner) begin
        zeroize(1'b1, part, slot_id_t'(stuck_slot), 1, response, cycles);
      end else begin
        logic granted;
        // every other job zeroization is claimed first, as a KEY_ZEROIZE job claims its record
        if (run % 2 == 0) begin
          claim(KEY_CLAIM_ZERO, part, first, 0, granted);
          check("zeroization claim over a stuck word", 64'(granted), 1);
        end
        zeroize(1'b0, part, first, length, response, cycles);
      end
      @(posedge clk);
      #1;
      seen = alarm;
      stuck_on = 1'b0;
      check("zeroization over a stuck word not ok", 64'(response.ok), 0);
      check("zeroization over a stuck word not refused", 64'(response.refused), 0);
      check("stuck word raises the zeroize alarm", 64'(seen[ALARM_ZEROIZE]), 64'(1 << part));
      if (from_owner) begin
        zero_model(slot_id_t'(stuck_slot), 1);
        valid_model[first] = 1'b0;
      end else begin
        zero_model(first, length);
      end
      memory[stuck_address] = stuck_value;
      for (int s = 0; s < length; s++) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          issue(0, 1'b0, part, slot_id_t'(first + s), 3'(w), '0, data, error);
        end
      end
    end
  endtask

  // TESTS
  task automatic test_first_cycle_after_reset();
    logic [63:0] data;
    logic error;
    // Phase 0 is the first cycle after reset, so core 0 asks in exactly that cycle.
    rst_ni   = 1'b0;
    owner[3] = '{assigned: 1'b1, owner: 3'd1};
    repeat (2) @(negedge clk);
    directed_done[0] = 1'b0;
    directed[0] = '{
        valid: 1'b1,
        write: 1'b1,
        part: 3'd1,
        slot: 9'd3,
        word: 3'd2,
        wdata: 64'hFEED_0000_0000_0001
    };
    @(posedge clk);
    #1;
    rst_ni = 1'b1;
    while (!directed_done[0]) @(posedge clk);
    check("first-cycle request taken", 64'(directed_cycle[0]), 1);
    check("first-cycle request accepted", 64'(directed_error[0]), 0);
    issue(0, 1'b0, 3'd1, 9'd3, 3'd2, '0, data, error);
    check("first-cycle write stored", data, 64'hFEED_0000_0000_0001);
  endtask

  task automatic test_record_life();
    key_zero_rsp_t response;
    int unsigned cycles;
    logic [63:0] data;
    logic error;
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd40;
    int length = 3;
    set_owner(first, length, 1'b1, part);
    fill_record(SHARED, part, first, length, KEY_KIND_RSA);
    check("valid after install", 64'(key_valid[first]), 1);
    lookup_check(part, first, 1'b1, 1'b1, 1'b0, "installed record");
    lookup_check(part_id_t'(0), first, 1'b0, 1'b1, 1'b0, "record seen by another partition");

    // an install by a partition that does not own the slot is ignored
    @(negedge clk);
    install <= '{valid: 1'b1, part: 3'd0, slot: 9'd60, kind: KEY_KIND_P256, length: 7'd1};
    @(negedge clk);
    install <= '0;
    check("install without ownership", 64'(key_valid[60]), 0);

    // a refused core read returns zero, flags the error and raises the owner alarm
    issue(1 % CORES, 1'b0, part_id_t'(0), first, 3'd1, '0, data, error);
    check("foreign read data", data, 0);
    check("foreign read error", 64'(error), 1);

    // zeroization waits for the jobs that use the record
    use_event(1'b1, first);
    use_event(1'b1, first);
    claim_check(KEY_CLAIM_ZERO, part, first, 0, ST_OK, "zeroization of a record in use");
    fork
      zeroize(1'b0, part, first, length, response, cycles);
      begin
        repeat (30) @(negedge clk);
        lookup_check(part, first, 1'b1, 1'b0, 1'b1, "record waiting for zeroization");
        check("valid cleared at once", 64'(key_valid[first]), 0);
        issue(0, 1'b0, part, first, 3'd5, '0, data, error);
        check("key still readable by its running job", data, memory[address(first, 3'd5)]);
        use_event(1'b0, first);
        repeat (40) @(negedge clk);
        check("still waiting for the last job", 64'(job_zero_rsp.done), 0);
        for (int w = 0; w < SLOT_WORDS; w++) begin
          issue(0, 1'b0, part, first, 3'(w), '0, data, error);
          check("nothing zeroed while the record is in use", data, memory[address(first, 3'(w))]);
        end
        use_event(1'b0, first);
      end
    join
    check("zeroization ok", 64'(response.ok), 1);
    check("zeroization not refused", 64'(response.refused), 0);
    check("zeroization took the frames it needs", 64'(cycles >= 2 * 8 * length * FRAME_LEN), 1);
    zero_model(first, length);
    for (int s = 0; s < length; s++) begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        issue(0, 1'b0, part, slot_id_t'(first + s), 3'(w), '0, data, error);
        check("zeroized word", data, 0);
      end
    end
    check("zeroize alarm quiet", 64'(alarm[ALARM_ZEROIZE]), 0);
  endtask

  // ECC records of every curve are installed, found and zeroized as an RSA record is
  task automatic test_ecc_records();
    key_zero_rsp_t response;
    int unsigned cycles;
    key_kind_e kinds[4] = '{KEY_KIND_P256, KEY_KIND_P384, KEY_KIND_P521, KEY_KIND_X25519};
    int lengths[4] = '{3, 4, 6, 3};
    int headers[4];
    part_id_t part = part_id_t'(PARTS - 1);
    int first = 440;
    foreach (kinds[k]) begin
      headers[k] = first;
      set_owner(first, lengths[k], 1'b1, part);
      fill_record(SHARED, part, slot_id_t'(first), lengths[k], kinds[k]);
      check("ECC record valid after install", 64'(key_valid[first]), 1);
      lookup_check(part, slot_id_t'(first), 1'b1, 1'b1, 1'b0, kinds[k].name());
      lookup_check(part_id_t'(0), slot_id_t'(first), 1'b0, 1'b1, 1'b0, "ECC record of another");
      lookup_check(part, slot_id_t'(first + 1), 1'b1, 1'b0, 1'b0, "slot inside an ECC record");
      first += lengths[k];
    end

    // an owner change of the last slot of the P-521 record finds its header
    zeroize(1'b1, part, slot_id_t'(headers[2] + 5), 1, response, cycles);
    check("owner change in an ECC record ok", 64'(response.ok), 1);
    zero_model(slot_id_t'(headers[2] + 5), 1);
    valid_model[headers[2]] = 1'b0;
    check("P-521 record cleared by the owner change", 64'(key_valid[headers[2]]), 0);
    for (int k = 0; k < 4; k++) begin
      if (k != 2) check("neighbour ECC record kept", 64'(key_valid[headers[k]]), 1);
    end

    // a job zeroization of the X25519 record with the length its lookup gave
    zeroize(1'b0, part, slot_id_t'(headers[3]), lengths[3], response, cycles);
    check("ECC record zeroization ok", 64'(response.ok), 1);
    zero_model(slot_id_t'(headers[3]), lengths[3]);
    @(negedge clk);
    lookup_check(part, slot_id_t'(headers[3]), 1'b1, 1'b0, 1'b0, "zeroized ECC record");
  endtask

  task automatic test_refused_zeroization();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(1);
    slot_id_t first = 9'd100;
    set_owner(first, 2, 1'b1, part);
    set_owner(first + 2, 1, 1'b1, part_id_t'(0));
    set_owner(first + 3, 1, 1'b1, part);
    fill_record(SHARED, part, first, 2, KEY_KIND_P384);
    fill_record(SHARED, part, first + 3, 1, KEY_KIND_P256);
    zeroize(1'b0, part, first, 4, response, cycles);
    check("refused zeroization not ok", 64'(response.ok), 0);
    check("refused zeroization flagged", 64'(response.refused), 1);
    check("refusal raises no alarm", 64'(alarm), 0);
    // the owned slots before the foreign one are zero, the one after it untouched
    zero_model(first, 2);
    frozen[first+2] = 1'b0;
    frozen[first+3] = 1'b0;
    for (int w = 0; w < SLOT_WORDS; w++) begin
      logic [63:0] data;
      logic error;
      issue(0, 1'b0, part, first + 1, 3'(w), '0, data, error);
      check("zeroized before refusal", data, 0);
      issue(0, 1'b0, part, first + 3, 3'(w), '0, data, error);
      check("untouched after refusal", data, memory[address(first+3, 3'(w))]);
    end
    check("record after refusal still valid", 64'(key_valid[first+3]), 1);
  endtask

  // The first zeroization after reset, refused for its empty range, holds no record, so a lookup
  // in its last cycle finds slot 0 free.
  task automatic test_first_zeroization();
    key_zero_rsp_t response;
    int unsigned   cycles;
    zeroize(1'b0, part_id_t'(1), 9'd5, 0, response, cycles);
    check("empty range refused", 64'(response.refused), 1);
    lookup_check(part_id_t'(1), 9'd0, 1'b0, 1'b0, 1'b0, "slot 0 after the first zeroization");
  endtask

  // A zeroized record is invalid in every slot of its range, header included.
  task automatic test_zeroized_invalid();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd200;
    set_owner(first, 3, 1'b1, part);
    fill_record(SHARED, part, first, 3, KEY_KIND_RSA);
    check("record valid before zeroization", 64'(key_valid[first]), 1);
    zeroize(1'b0, part, first, 3, response, cycles);
    check("zeroization ok", 64'(response.ok), 1);
    zero_model(first, 3);
    for (int s = first; s < first + 3; s++) begin
      check($sformatf("slot %0d invalid after zeroization", s), 64'(key_valid[s]), 0);
    end
    repeat (2) @(negedge clk);
    lookup_check(part, first, 1'b1, 1'b0, 1'b0, "record after zeroization");
  endtask

  // A slot whose owner changes before the last read-back word is refused only on that word, whose
  // response comes after the engine has issued its last access.
  task automatic test_late_refusal();
    key_zero_rsp_t response;
    int unsigned cycles;
    int unsigned issued = 0;
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd220;
    int length = 2;
    set_owner(first, length, 1'b1, part);
    fill_record(SHARED, part, first, length, KEY_KIND_P256);
    fork
      zeroize(1'b0, part, first, length, response, cycles);
      begin
        while (issued < 2 * SLOT_WORDS * length - 1) begin
          @(posedge clk);
          if (dut.engine_issue) issued++;
        end
        repeat (2) @(negedge clk);
        owner[first+length-1] = '{assigned: 1'b1, owner: part_id_t'(0)};
      end
    join
    check("late refusal not ok", 64'(response.ok), 0);
    check("late refusal flagged", 64'(response.refused), 1);
    zero_model(first, length);
    set_owner(first + length - 1, 1, 1'b1, part);
  endtask

  task automatic test_owner_change();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(0);
    slot_id_t first = 9'd200;
    logic [63:0] data;
    logic error;
    set_owner(first, 4, 1'b1, part);
    fill_record(SHARED, part, first, 4, KEY_KIND_RSA);
    use_event(1'b1, first);
    fork
      zeroize(1'b1, part, first + 2, 1, response, cycles);
      begin
        repeat (20) @(negedge clk);
        check("record invalid during owner change", 64'(key_valid[first]), 0);
        lookup_check(part, first, 1'b1, 1'b0, 1'b1, "record busy during owner change");
        use_event(1'b0, first);
      end
    join
    check("owner zeroization ok", 64'(response.ok), 1);
    zero_model(first + 2, 1);
    valid_model[first] = 1'b0;
    for (int w = 0; w < SLOT_WORDS; w++) begin
      issue(0, 1'b0, part, first + 2, 3'(w), '0, data, error);
      check("owner change zeroed slot", data, 0);
      issue(0, 1'b0, part, first + 1, 3'(w), '0, data, error);
      check("neighbour slot kept", data, memory[address(first+1, 3'(w))]);
    end
    lookup_check(part, first, 1'b1, 1'b0, 1'b0, "record after owner change");
  endtask

  // An owner change that waits behind a running job zeroization makes its record busy at once.
  task automatic test_owner_waiting();
    key_zero_rsp_t job_response;
    key_zero_rsp_t owner_response;
    int unsigned job_cycles;
    int unsigned owner_cycles;
    part_id_t job_part = part_id_t'(2 % PARTS);
    part_id_t owner_part = part_id_t'(0);
    set_owner(400, 3, 1'b1, job_part);
    set_owner(410, 3, 1'b1, owner_part);
    fill_record(SHARED, job_part, 400, 3, KEY_KIND_P256);
    fill_record(SHARED, owner_part, 410, 3, KEY_KIND_RSA);
    fork
      zeroize(1'b0, job_part, 400, 3, job_response, job_cycles);
      begin
        repeat (30) @(negedge clk);
        fork
          zeroize(1'b1, owner_part, 411, 1, owner_response, owner_cycles);
          begin
            repeat (3) @(negedge clk);
            check("owner change waits for the engine", 64'(owner_zero_ready), 0);
            lookup_check(owner_part, 410, 1'b1, 1'b0, 1'b1,
                         "record busy while its owner change waits");
            lookup_check(owner_part, 413, 1'b0, 1'b0, 1'b0, "slot past the record");
          end
        join
      end
    join
    check("job zeroization ok", 64'(job_response.ok), 1);
    check("waiting owner zeroization ok", 64'(owner_response.ok), 1);
    zero_model(400, 3);
    zero_model(411, 1);
    valid_model[410] = 1'b0;
    check("record invalid after owner change", 64'(key_valid[410]), 0);
  endtask

  task automatic test_read_back_mismatch();
    key_zero_rsp_t response;
    int unsigned cycles;
    part_id_t part = part_id_t'(PARTS - 1);
    slot_id_t first = 9'd300;
    logic [63:0] data;
    logic error;
    alarm_vec_t seen = '0;
    set_owner(first, 2, 1'b1, part);
    fill_record(SHARED, part, first, 2, KEY_KIND_P521);
    // A core writes the last word again between its zero write (frame 15 of the write pass) and
    // its read-back (frame 15 of the read pass), so the read-back is not zero.
    fork
      zeroize(1'b0, part, first, 2, response, cycles);
      begin
        repeat (8 * 2 * FRAME_LEN + 40) @(negedge clk);
        issue(CORES - 1, 1'b1, part, first + 1, 3'd7, 64'h0BAD, data, error);
      end
      begin
        repeat (1200) begin
          @(negedge clk);
          seen |= alarm;
        end
      end
    join
    check("mismatch not ok", 64'(response.ok), 0);
    check("mismatch not refused", 64'(response.refused), 0);
    check("zeroize alarm", 64'(seen[ALARM_ZEROIZE]), 64'(1 << part));
    zero_model(first, 2);
    memory[address(first+1, 3'd7)] = 64'h0BAD;
  endtask

  task automatic test_random(int unsigned cycles_to_run);
    pool_low  = 0;
    pool_size = 24;
    for (int s = 0; s < pool_size; s++) begin
      owner[s] = '{
          assigned: $urandom_range(4) != 0,
          owner: part_id_t'($urandom_range(PARTS - 1))
      };
    end
    random_cores   = 1'b1;
    random_shared  = 1'b1;
    random_lookups = 1'b1;
    random_owners  = 1'b1;
    repeat (cycles_to_run) @(negedge clk);
    random_owners  = 1'b0;
    random_cores   = 1'b0;
    random_shared  = 1'b0;
    random_lookups = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // A reset may cut off a write that was taken but not yet performed.
  task automatic test_reset_in_traffic(int unsigned after);
    random_cores  = 1'b1;
    random_shared = 1'b1;
    repeat (after) @(negedge clk);
    #2;
    rst_ni = 1'b0;
    random_cores = 1'b0;
    random_shared = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      if (i < 24 * SLOT_WORDS) known[i] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      valid_model[s] = 1'b0;
      use_model[s]   = 0;
    end
    repeat (3) @(negedge clk);
    #1;
    check("no key valid after reset", 64'(key_valid != 0), 0);
    check("no response in reset", 64'(core_rsp != 0 || shared_rsp.valid), 0);
    check("zeroization not ready in reset", 64'(job_zero_ready || owner_zero_ready), 0);
    @(posedge clk);
    #1;
    rst_ni = 1'b1;
    // rewrite the pool so later reads are checked again
    for (int s = 0; s < 24; s++) begin
      if (owner[s].assigned) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          logic [63:0] ignored;
          logic error;
          issue(SHARED, 1'b1, owner[s].owner, slot_id_t'(s), 3'(w), {$urandom, $urandom}, ignored,
                error);
        end
      end
    end
  endtask

  initial begin
    for (int i = 0; i < WORDS; i++) begin
      memory[i] = '0;
      known[i]  = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      valid_model[s] = 1'b0;
      use_model[s] = 0;
      frozen[s] = 1'b0;
      last_request[s] = 0;
      kind_model[s] = KEY_KIND_NONE;
      length_model[s] = '0;
    end
    for (int t = 0; t <= CORES; t++) begin
      directed[t] = '0;
      directed_pending[t] = 1'b0;
      directed_done[t] = 1'b0;
    end
    #1 rst_ni = 1'b0;
    test_first_cycle_after_reset();
`ifdef KEYSTORE_OWNER_MARK
    test_owner_first_at_mark();
`elsif KEYSTORE_OWNER_WRITER
    test_writer_in_owner_search();
`else
    test_first_zeroization();
    test_record_life();
    test_ecc_records();
    test_refused_zeroization();
    test_zeroized_invalid();
    test_late_refusal();
    test_owner_change();
    test_owner_waiting();
    test_read_back_mismatch();
    test_claims();
    test_valid_after_last_write();
    test_partition_clear();
    test_zero_claim();
    test_no_window();
    test_stale_flag();
    test_overlap();
    test_zero_beside();
    test_owner_in_zeroized_record();
    test_owner_after_refused_writer();
`ifndef SRG_SRAM_MACROS
    test_stuck_word();
`endif
    test_random(20000);
    test_reset_in_traffic(777);
    test_random(5000);
    test_reset_in_traffic(1234);
    test_random(3000);
    check("owner alarms were raised", 64'(owner_alarms > 100), 1);
`endif

    $display("keystore: %0d passed, %0d failed, ended at %0t", passed, failed, $time);
    if (failed != 0) $error("keystore: mismatches");
    $finish;
  end

  // Cycle watchdog, about twice the length of a full run.
  initial begin
    #1ms;
    $display("keystore: timeout");
    $error("keystore: timeout");
    $finish;
  end

  // ASSERTIONS
  stuck_word_fails :
  assert property (@(posedge clk) disable iff (!rst_ni)
    stuck_run_q && stuck_on && (job_zero_rsp.done || owner_zero_rsp.done)
      |-> !job_zero_rsp.ok && !owner_zero_rsp.ok)
  else $error("keystore: a zeroization over the stuck word %0d reported OK", stuck_address);

  stuck_word_zeroized :
  cover property (@(posedge clk) disable iff (!rst_ni)
    stuck_run_q && stuck_on && (job_zero_rsp.done || owner_zero_rsp.done));

endmodule
