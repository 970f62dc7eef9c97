  // PARTITION RESET AGAINST THE STAGE OF A JOB
  // Partition 1 has a job in one stage of the queue manager when management writes its reset.
  // The memory, busy cores or a record's user hold the job there, and the other partitions keep
  // jobs in flight across the reset. From the reset on, the partition gets no completion write and
  // no dispatch, its reset must end, its page must answer in the first cycles after that, and a
  // new job of the partition must then run.
  localparam int STAGE_PART = 1;
  localparam int STAGE_HOLD_CYCLES = 4000;

  // WATCH ON THE RESET PARTITION
  // A record write already presented when the reset is written must still be taken, as AXI
  // requires, so one such address is let through.
  int stage_watch_part = -1;
  bit stage_aw_presented;

  function automatic bit in_cq_region(int p, logic [39:0] addr);
    return owner_of(addr) == p && addr >= cq_base[p] &&
        addr < cq_base[p] + 40'(16 << cq_log2[p]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && stage_watch_part >= 0) begin
      if (m_awvalid && m_awready && in_cq_region(stage_watch_part, m_awaddr)) begin
        if (stage_aw_presented) stage_aw_presented = 1'b0;
        else
          fail($sformatf("partition %0d: completion write at %010h after its reset",
                         stage_watch_part, m_awaddr));
      end
      for (int c = 0; c < int'(CFG.num_cores); c++) begin
        if (u_dut.dispatch_valid[c] && int'(u_dut.dispatch.job.part) == stage_watch_part)
          fail($sformatf("core %0d: job %0d of partition %0d dispatched after its reset", c,
                         u_dut.dispatch.job.job_id, stage_watch_part));
      end
    end
  end

  // HELD READS
  // Descriptor reads of every partition, or operand reads of one, wait in the memory until they
  // are released. The memory answers in order, so bursts queued behind them wait too. Released
  // bursts are answered on every cycle, so the cycle at which each beat arrives follows from the
  // release alone.
  bit stage_hold_desc;
  int stage_hold_operands = -1;

  always @(negedge clk) begin
    foreach (read_queue[i]) begin
      int p;
      p = owner_of(read_queue[i].addr);
      if (read_queue[i].ready_at == HELD || p < 0) continue;
      if (stage_hold_desc && in_sq(read_queue[i].addr)) read_queue[i].ready_at = HELD;
      else if (p == stage_hold_operands && !in_sq(read_queue[i].addr))
        read_queue[i].ready_at = HELD;
    end
  end

  function automatic int held_reads(int p, bit descriptors);
    int count = 0;
    foreach (read_queue[i])
      count += read_queue[i].ready_at == HELD && owner_of(read_queue[i].addr) == p &&
          in_sq(read_queue[i].addr) == descriptors;
    return count;
  endfunction

  function automatic void stage_release();
    stage_hold_desc = 1'b0;
    stage_hold_operands = -1;
    valid_percent = 100;
    foreach (read_queue[i])
      if (read_queue[i].ready_at == HELD) read_queue[i].ready_at = longint'(cycle);
  endfunction

  // The last beat of a descriptor read of the partition is taken at the next rising edge.
  function automatic bit descriptor_arrives(int p);
    return m_rvalid && m_rready && m_rlast && read_queue.size() > 0 &&
        owner_of(read_queue[0].addr) == p && in_sq(read_queue[0].addr);
  endfunction

  task automatic wait_descriptor(int p, longint unsigned limit, string what);
    longint unsigned start = cycle;
    do @(negedge clk); while (!descriptor_arrives(p) && cycle - start < limit);
    if (!descriptor_arrives(p))
      fail($sformatf("%s: no descriptor of partition %0d arrives", what, p));
    @(posedge clk);
  endtask

  // RESET AND ITS END
  longint stage_reset_at;

  task automatic stage_write_reset(int target);
    apb_write(REG_PART_RESET, 32'(1 << target));
    stage_reset_at = longint'(cycle);
    #1 presented_at_reset[target] = m_wvalid;
    stage_aw_presented = m_awvalid && in_cq_region(target, m_awaddr);
    stage_watch_part = target;
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    if (verbose) $display("top: cycle %0d partition %0d reset written", cycle, target);
  endtask

  // The page is read back to back while PART_RESET_DONE is polled. Every read answers SLVERR
  // until the reset ends, and the first one that does not sees the reset value of CQ_SIZE.
  task automatic stage_wait_reset(int target);
    longint start = longint'(cycle);
    longint first_ok = -1;
    longint done_seen = -1;
    logic [31:0] data;
    logic [1:0] resp;
    fork
      begin
        while (first_ok < 0 && longint'(cycle) - start < 400_000) begin
          page_access_read(15'(4096 * target + int'(PG_CQ_SIZE)), data, resp);
          if (resp == 2'b00) begin
            first_ok = longint'(cycle);
            if (data != 1) fail($sformatf("first page read after the reset: CQ_SIZE %08h", data));
            else pass_check();
          end else if (resp != 2'b10) fail($sformatf("page read in reset: response %0d", resp));
        end
      end
      begin
        logic [31:0] done;
        while (done_seen < 0 && longint'(cycle) - start < 400_000) begin
          apb_read(REG_PART_RESET_DONE, done);
          if (done[target]) done_seen = longint'(cycle);
        end
      end
    join
    if (first_ok < 0 || done_seen < 0) fail("the partition reset never ended");
    else if (first_ok > done_seen + 8 || done_seen > first_ok + 8)
      fail($sformatf("page accepted at cycle %0d, PART_RESET_DONE seen at %0d", first_ok,
                     done_seen));
    else pass_check();
    in_part_reset[target] = 1'b0;
    cq_enabled[target] = 1'b0;
    observe_part_reset_done(target);
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    apb_expect(REG_PART_RESET_DONE, 32'hFF, 0, "PART_RESET_DONE cleared");
    page_expect(target, PG_CTRL, '1, 0, "CTRL after the partition reset");
    page_expect(target, PG_SQ_HEAD, '1, 0, "SQ_HEAD after the partition reset");
    page_expect(target, PG_STATUS, '1, 0, "STATUS after the partition reset");
  endtask

  // PART_RESET_DONE stays clear while a burst of the partition is held.
  task automatic stage_done_stays_clear(int target, string what);
    longint start = longint'(cycle);
    logic [31:0] data;
    bit done_early = 1'b0;
    while (longint'(cycle) - start < STAGE_HOLD_CYCLES && !done_early) begin
      apb_read(REG_PART_RESET_DONE, data);
      done_early = data[target];
      repeat (100) @(posedge clk);
    end
    if (done_early) fail($sformatf("PART_RESET_DONE set while %s", what));
    else pass_check();
  endtask

  // The others finish, then the partition runs a job of its own again.
  task automatic stage_restart(int target, int parts, string what);
    int tag;
    stage_watch_part = -1;
    valid_percent = 75;
    wait_done(2_000_000, {what, ": other partitions after the reset"});
    next_tag[target] += 256;
    setup_partition(target, 4);
    short_modexp(target, tag);
    wait_done(400_000, {what, ": partition after its reset"});
    for (int p = 0; p < parts; p++) check_pause(p);
    expect_no_alarm();
  endtask

  function automatic int stage_parts();
    return NP > 3 ? 3 : NP;
  endfunction

  // A 512-bit exponentiation with a full-length exponent, about 50,000 core-cycles.
  task automatic long_modexp(int p, output int tag, input bit ring = 1'b1);
    key_fixture_t key = keys[key_index(512, 1)];
    wide_t exponent = random_below(key.modulus, 512);
    exponent[511] = 1'b1;
    modexp(p, 512, random_below(key.modulus, 512), exponent, 512, key.modulus, tag, ring);
  endtask

  task automatic wait_cores_busy(int count, string what);
    longint unsigned start = cycle;
    while (cores_busy() < count && cycle - start < 200_000) @(posedge clk);
    if (cores_busy() < count) fail($sformatf("%s: %0d cores busy", what, cores_busy()));
  endtask

  function automatic bit part_on_core(int p);
    for (int c = 0; c < int'(CFG.num_cores); c++)
      if (core_busy[c] && int'(core_job_key[c][7:5]) == p) return 1'b1;
    return 1'b0;
  endfunction

  // Every core stays idle for 1,000 cycles while jobs are still owed, because their results
  // have nowhere to go.
  task automatic wait_cores_blocked(string what);
    longint unsigned start = cycle;
    longint unsigned idle_since = cycle;
    while (cycle - idle_since < 1_000 && cycle - start < 400_000) begin
      @(posedge clk);
      if (cores_busy() != 0 || pending_all() == 0) idle_since = cycle;
    end
    if (cycle - idle_since < 1_000) fail($sformatf("%s: the cores do not stop", what));
  endtask

  task automatic wait_sq_head(int p, int head, longint unsigned limit, string what);
    longint unsigned start = cycle;
    logic [31:0] data;
    do begin
      page_read(p, PG_SQ_HEAD, data);
      repeat (20) @(posedge clk);
    end while (data[11:0] != 12'(head) && cycle - start < limit);
    if (data[11:0] != 12'(head))
      fail($sformatf("%s: SQ_HEAD of partition %0d is %0d, not %0d", what, p, data[11:0], head));
  endtask

  // DESC
  // One descriptor read of each partition waits in the memory, the reset partition's last. All
  // are released at once, so the other partitions' descriptors arrive first and hold the
  // validator while the last one waits. The reset is written as its last beat arrives.
  task automatic test_reset_stage_desc();
    int tag;
    int target = STAGE_PART;
    int parts = NP > 4 ? 4 : NP;
    longint unsigned start;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    stage_hold_desc = 1'b1;
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      for (int i = 0; i < 3; i++) short_modexp(p, tag, 1'b0);
      doorbell(p);
      start = cycle;
      while (held_reads(p, 1'b1) == 0 && cycle - start < 2_000) @(posedge clk);
      if (held_reads(p, 1'b1) == 0) fail($sformatf("no descriptor read of partition %0d", p));
    end
    short_modexp(target, tag);
    start = cycle;
    while (held_reads(target, 1'b1) == 0 && cycle - start < 2_000) @(posedge clk);
    if (held_reads(target, 1'b1) == 0) fail("no descriptor read of the reset partition");
    @(negedge clk);
    stage_release();
    wait_descriptor(target, 2_000, "descriptor behind the others");
    stage_write_reset(target);
    stage_wait_reset(target);
    stage_restart(target, parts, "reset with a descriptor waiting for validation");
  endtask

  // CHECK
  // The other partitions' jobs are validated and run, so the validator takes the reset
  // partition's descriptor as it arrives, and the reset is written in that cycle.
  task automatic test_reset_stage_check();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      long_modexp(p, tag, 1'b0);
      for (int i = 0; i < 2; i++) short_modexp(p, tag, 1'b0);
      doorbell(p);
    end
    for (int p = 0; p < parts; p++) if (p != target) wait_sq_head(p, 3, 20_000, "other jobs");
    short_modexp(target, tag);
    wait_descriptor(target, 2_000, "descriptor of the reset partition");
    stage_write_reset(target);
    stage_wait_reset(target);
    stage_restart(target, parts, "reset during validation");
  endtask

  // STAGE
  // The other partitions hold both cores with long jobs. The reset partition then queues three
  // RSA-2048 exponentiations of 65 staged words each. Two fit the 192-word staging region and
  // wait for a core, and the third is validated and waits for staging space.
  task automatic test_reset_stage_stage();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    wide_t modulus;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      long_modexp(p, tag, 1'b0);
      short_modexp(p, tag, 1'b0);
      doorbell(p);
    end
    wait_cores_busy(int'(CFG.num_cores), "long jobs of the other partitions");
    for (int j = 0; j < 3; j++) begin
      for (int i = 0; i < 64; i++) modulus[32*i+:32] = $urandom;
      modulus[2047] = 1'b1;
      modulus[0] = 1'b1;
      modexp(target, 2048, random_below(modulus, 2048), 65537, 17, modulus, tag, 1'b0);
    end
    doorbell(target);
    wait_sq_head(target, 3, 20_000, "exponentiations of the reset partition");
    repeat (500) @(posedge clk);
    if (part_on_core(target)) fail("a job of the reset partition runs before the reset");
    stage_write_reset(target);
    stage_wait_reset(target);
    stage_restart(target, parts, "reset with a job waiting for staging");
  endtask

  // READ
  // The operand reads of the reset partition's job are held by the memory across the reset.
  // The reset must not end while they are, and the partition's next job sees none of the late
  // data.
  task automatic test_reset_stage_read();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    longint unsigned start;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      for (int i = 0; i < 3; i++) short_modexp(p, tag, 1'b0);
      doorbell(p);
    end
    stage_hold_operands = target;
    short_modexp(target, tag);
    start = cycle;
    while (held_reads(target, 1'b0) == 0 && cycle - start < 20_000) @(posedge clk);
    if (held_reads(target, 1'b0) == 0) fail("no operand read of the reset partition to hold");
    repeat (100) @(posedge clk);
    stage_write_reset(target);
    stage_done_stays_clear(target, "an operand read of the partition was held");
    stage_release();
    stage_wait_reset(target);
    stage_restart(target, parts, "reset during operand reads");
  endtask

  // READY
  // A job's operands are on chip for one cycle before the job is handed to the scheduler. The
  // operand reads are held and released at once, so the job reaches the hand-off at a fixed
  // cycle after the release. The first round measures that cycle on job_valid, and each later
  // round writes the reset one cycle earlier, from the hand-off itself back to well before it.
  // The other partitions hold both cores meanwhile, so no job of the reset partition runs.
  task automatic test_reset_stage_ready();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    int rounds = 10;
    longint unsigned start;
    longint released;
    longint handed = -1;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      long_modexp(p, tag);
    end
    wait_cores_busy(int'(CFG.num_cores), "long jobs of the other partitions");
    for (int round = 0; round <= rounds; round++) begin
      if (round > 0) begin
        next_tag[target] += 256;
        setup_partition(target, 4);
      end
      stage_hold_operands = target;
      short_modexp(target, tag);
      start = cycle;
      while (held_reads(target, 1'b0) == 0 && cycle - start < 20_000) @(posedge clk);
      if (held_reads(target, 1'b0) == 0) fail("no operand read of the reset partition to hold");
      repeat (100) @(posedge clk);
      @(negedge clk);
      stage_release();
      released = longint'(cycle);
      if (verbose) $display("top: cycle %0d operand reads released", cycle);
      if (round == 0) begin
        start = cycle;
        do @(posedge clk);
        while (!(u_dut.job_valid && u_dut.job_ready && int'(u_dut.job.part) == target) &&
               cycle - start < 2_000);
        handed = longint'(cycle) - released;
        if (verbose) $display("top: job handed over %0d cycles after the release", handed);
      end else begin
        while (longint'(cycle) - released < handed - round) @(posedge clk);
      end
      stage_write_reset(target);
      stage_wait_reset(target);
      stage_watch_part = -1;
    end
    stage_restart(target, parts, "reset around the hand-off to the scheduler");
  endtask

  // ZERO
  // A KEY_ZEROIZE waits for a signature of its own partition on the record. The reset ends the
  // signature and completes without waiting for the zeroization, which then runs with no record.
  // An import into the same slots afterwards succeeds, so the record's claims are gone.
  task automatic test_reset_stage_zero();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    int slot = SLOTS_PER_PART * target;
    key_fixture_t key;
    key_fixture_t new_key;
    longint reset_done;
    longint engine_bound;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    assign_slots(target, slot, SLOTS_PER_PART);
    import_key(target, key, slot, tag);
    wait_done(1_000_000, "import before the reset");
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag, 1'b0);
    tag = queue_zeroize(target, slot);
    doorbell(target);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      for (int i = 0; i < 3; i++) short_modexp(p, tag, 1'b0);
      doorbell(p);
    end
    wait_sq_head(target, sq_tail[target], 20_000, "signature and zeroization");
    if (!part_on_core(target)) fail("the signature does not run at the reset");
    stage_write_reset(target);
    stage_wait_reset(target);
    reset_done = longint'(cycle);
    expect_header(slot, 1'b0, "record of the zeroization after the reset");
    if (tlm_kept_zeroize_count() != 1)
      fail($sformatf("the model keeps %0d zeroizations through the reset",
                     tlm_kept_zeroize_count()));
    else pass_check();

    // The record is free once the reset has ended, and the engine has cleared it within 80
    // cycles a slot and ten a record of the waiting requests, one offer cycle each, by the time
    // the partition has run its next job. The model's mark ends there.
    stage_restart(target, parts, "reset with a zeroization waiting");
    engine_bound = 80 * tlm_kept_zeroize_slots() + 11 * tlm_kept_zeroize_count();
    if (longint'(cycle) < reset_done + engine_bound)
      fail($sformatf("the import would come %0d cycles after the reset, within the bound %0d",
                     longint'(cycle) - reset_done, engine_bound));
    else pass_check();
    tlm_kept_zeroize_done();
    import_key(target, new_key, slot, tag);
    wait_done(1_000_000, "import after the reset");
    expect_header(slot, 1'b1, "record imported after the reset");
    crt_sign(target, 512, slot, random_below(new_key.modulus, 512), tag);
    wait_done(400_000, "signature with the new key");
    check_pause(target);
  endtask

  // END
  // The write channel stops taking addresses, so records of every partition queue in the
  // writer. A descriptor of the reset partition with an unknown opcode then ends at
  // validation and waits for the writer.
  task automatic test_reset_stage_end();
    int tag;
    int target = STAGE_PART;
    int parts = stage_parts();
    desc_t desc;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 8);
    force m_awready = 1'b0;
    for (int p = 0; p < parts; p++) begin
      for (int i = 0; i < 3; i++) short_modexp(p, tag, 1'b0);
      doorbell(p);
    end
    wait_cores_blocked("jobs behind the held write addresses");
    desc = blank_desc(8'h3F, 512);
    submit(target, desc, 0, tag);
    wait_sq_head(target, 4, 20_000, "descriptor with an unknown opcode");
    repeat (100) @(posedge clk);
    stage_write_reset(target);
    repeat (100) @(posedge clk);
    release m_awready;
    stage_wait_reset(target);
    stage_restart(target, parts, "reset with a job waiting for the writer");
  endtask
