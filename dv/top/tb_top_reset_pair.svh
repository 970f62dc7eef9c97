  // PARTITION RESET AROUND THE BLINDING-PAIR WRITE-BACK
  // Each half of a signature writes its blinding pair back to the key record early in its run. The
  // partition is reset at a sweep of offsets after the dispatch of one half, and a signature with
  // the same key after every reset must complete with OK and raise no alarm. The sweep covers the
  // write-backs of both halves on every build.
  int     pair_partition = -1;
  longint pair_dispatch[2];  // last dispatch of the watched partition, by half

  always @(posedge clk) begin
    if (rst_n && pair_partition >= 0 && u_dut.dispatch_valid != '0 &&
        int'(u_dut.dispatch.job.part) == pair_partition && u_dut.dispatch.half != HALF_NONE)
      pair_dispatch[u_dut.dispatch.half == HALF_SECOND] = longint'(cycle);
  end

  function automatic bit pair_holds_core(int p);
    for (int c = 0; c < int'(CFG.num_cores); c++)
      if (core_busy[c] && int'(core_job_key[c][7:5]) == p) return 1'b1;
    return 1'b0;
  endfunction

  localparam int PAIR_LEAD = 3;  // cycles from the call of apb_write to the write itself

  task automatic pair_wait_reset_done(int p);
    logic [31:0] data;
    longint start = longint'(cycle);
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (10) @(posedge clk);
    end while (!data[p] && longint'(cycle) - start < 400_000);
    if (!data[p]) fail($sformatf("partition %0d: PART_RESET_DONE never set", p));
    else pass_check();
    in_part_reset[p] = 1'b0;
    cq_enabled[p] = 1'b0;
    observe_part_reset_done(p);
    apb_write(REG_PART_RESET_DONE, 32'(1 << p));
  endtask

  // One signature stopped by a reset at dispatch + offset of the given half, then a checked one.
  // A broken key is imported again, so that every offset is judged on its own.
  task automatic pair_case(int target, int other, key_fixture_t key, key_fixture_t other_key,
                           int slot, int half, int offset);
    int tag;
    int other_tag;
    int m = 512 / 32;
    longint reset_at;
    longint landed;
    longint start;
    logic [31:0] cause;
    string name = $sformatf("reset at %s half dispatch + %0d", half ? "second" : "first", offset);

    pair_dispatch[0] = -1;
    pair_dispatch[1] = -1;
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    start = longint'(cycle);
    while (pair_dispatch[0] < 0 && longint'(cycle) - start < 400_000) @(posedge clk);
    crt_sign(other, 512, 0, random_below(other_key.modulus, 512), other_tag);
    while (pair_dispatch[half] < 0 && longint'(cycle) - start < 400_000) @(posedge clk);
    if (pair_dispatch[half] < 0) begin
      fail($sformatf("%s: the half was never dispatched", name));
      return;
    end

    // reset in the chosen cycle
    while (longint'(cycle) < pair_dispatch[half] + offset - PAIR_LEAD) @(posedge clk);
    apb_write(REG_PART_RESET, 32'(1 << target));
    reset_at = longint'(cycle);
    landed = reset_at - pair_dispatch[half];
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    $display("top: %s, written at dispatch + %0d", name, landed);
    if (landed != longint'(offset))
      fail($sformatf("%s: the reset was written at dispatch + %0d", name, landed));

    // the halves stop at their next product boundary
    start = longint'(cycle);
    while (pair_holds_core(target) && longint'(cycle) - start < 100_000) @(posedge clk);
    for (int c = 0; c < int'(CFG.num_cores); c++) begin
      if (abort_cycle[c] >= reset_at &&
          abort_cycle[c] - reset_at > longint'(tlm_product_cycles(m) + tlm_scrub_cycles() + 64))
        fail($sformatf("%s: core %0d ended its aborted half %0d cycles after the reset", name, c,
                       abort_cycle[c] - reset_at));
    end
    pair_wait_reset_done(target);
    wait_done(1_000_000, {name, ": the other partition's signature"});

    // the same key again
    next_tag[target] += 256;
    setup_partition(target, 4);
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    wait_done(400_000, {name, ": signature after the reset"});
    if (!record_status_of.exists({8'(target), tag}) || record_status_of[{8'(target), tag}] != 0)
      fail($sformatf("%s: the signature after the reset completed with %02h", name,
                     record_status_of.exists({8'(target), tag}) ?
                     record_status_of[{8'(target), tag}] : -1));
    else pass_check();
    apb_read(REG_ALARM_CAUSE, cause);
    if (cause != 0 || alarm) begin
      fail($sformatf("%s: ALARM_CAUSE %08h alarm_o %0d", name, cause, alarm));
      apb_write(REG_ALARM_CLEAR, cause);
      import_key(target, key, slot, tag);
      wait_done(1_000_000, {name, ": import of the key again"});
    end else pass_check();
  endtask

  task automatic test_part_reset_pair(bit full_sweep);
    int tag;
    int target = 1;
    int other = 0;
    int slot = SLOTS_PER_PART * target;
    int offsets[$];
    key_fixture_t key;
    key_fixture_t other_key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    other_key = keys[key_index(512, 1)];
    if (full_sweep) begin
      for (int offset = 280; offset <= 360; offset += 2) offsets.push_back(offset);
      watchdog_limit = 2 * 250_000 * offsets.size() + 2_000_000;
    end else offsets = '{290, 304, 316, 328, 350};

    // both keys, then one signature of each
    setup_partition(other, 4);
    setup_partition(target, 4);
    assign_slots(other, 0, SLOTS_PER_PART);
    assign_slots(target, slot, SLOTS_PER_PART);
    import_key(other, other_key, 0, tag);
    import_key(target, key, slot, tag);
    wait_done(2_000_000, "imports");
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    crt_sign(other, 512, 0, random_below(other_key.modulus, 512), tag);
    wait_done(400_000, "signatures before the resets");

    pair_partition = target;
    for (int half = 0; half < 2; half++)
      foreach (offsets[i]) pair_case(target, other, key, other_key, slot, half, offsets[i]);
    pair_partition = -1;

    // later signatures of both partitions
    for (int i = 0; i < 3; i++) begin
      crt_sign(target, 512, slot, random_below(key.modulus, 512), tag, 0);
      crt_sign(other, 512, 0, random_below(other_key.modulus, 512), tag, 0);
    end
    doorbell(target);
    doorbell(other);
    wait_done(1_000_000, "signatures after the sweep");
    check_pause(target);
    check_pause(other);
    apb_expect(REG_ALARM_CAUSE, '1, 0, "ALARM_CAUSE after the sweep");
  endtask
