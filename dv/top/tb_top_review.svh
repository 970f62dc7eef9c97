  // KEY SLOT ISOLATION
  // Partition 1 names the slots of partition 0's record in every way a descriptor can. Each job
  // completes with KEY_SLOT, no core reads a slot for partition 1, and the alarm stays low.
  task automatic isolation_case(int p, desc_t desc, string name);
    int tag;
    submit(p, desc, 0, tag);
    wait_done(200_000, name);
    if (tlm_expected_status(p, tag) != 8'h05) fail($sformatf("%s: the model expects %02h", name,
                                                             tlm_expected_status(p, tag)));
    check_pause(p);
    resume(p);
  endtask

  task automatic test_key_isolation();
    int tag;
    desc_t desc;
    key_fixture_t key;
    logic [31:0] cause;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    for (int p = 0; p < 2; p++) begin
      setup_partition(p, 4);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
    end
    import_key(0, key, 0, tag);
    wait_done(1_000_000, "import of partition 0");
    key_requests[1] = 0;

    desc = blank_desc(OP_RSA_CRT_SIGN, 512);
    desc.slot = 0;
    desc.src[0] = place_wide(1, random_below(key.modulus, 512), 8);
    desc.dst[0] = result_buffer(1, 8);
    isolation_case(1, desc, "signature on another partition's header slot");
    desc.slot = 5;
    isolation_case(1, desc, "signature inside another partition's record");
    desc = blank_desc(OP_KEY_ZEROIZE, 0);
    desc.slot = 0;
    isolation_case(1, desc, "zeroization of another partition's record");
    desc = blank_desc(OP_RSA_IMPORT, 512);
    desc.slot = 0;
    desc.src[0] = place_wide(1, key.p, 8);
    isolation_case(1, desc, "import over another partition's record");
    desc.slot = SLOTS_PER_PART - 4;
    isolation_case(1, desc, "import across the boundary of two partitions' slots");

    if (key_requests[1] != 0)
      fail($sformatf("cores made %0d key-store requests for partition 1", key_requests[1]));
    else pass_check();
    apb_read(REG_ALARM_CAUSE, cause);
    if (cause != 0) fail($sformatf("ALARM_CAUSE %08h after refused slots", cause));
    else pass_check();

    // the owner's record is intact
    crt_sign(0, 512, 0, random_below(key.modulus, 512), tag);
    wait_done(400_000, "signature of the owner");
    apb_expect(REG_KEY_OWNER_BASE, 32'h187, 32'h180, "KEY_OWNER[0] after the refused jobs");
  endtask

  // SIGNATURES ON EVERY PARTITION
  task automatic test_crt_all();
    int tag;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < int'(NP); p++) begin
      setup_partition(p, 4);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      import_key(p, keys[key_index(512, p % 2)], SLOTS_PER_PART * p, tag);
    end
    wait_done(4_000_000, "imports on every partition");
    for (int p = 0; p < int'(NP); p++) begin
      key_fixture_t key = keys[key_index(512, p % 2)];
      for (int i = 0; i < 3; i++)
        crt_sign(p, 512, SLOTS_PER_PART * p, random_below(key.modulus, 512), tag, 0);
      doorbell(p);
    end
    wait_done(6_000_000, "signatures on every partition");
    for (int p = 0; p < int'(NP); p++) begin
      check_heads(p);
      check_pause(p);
    end
  endtask

  // PARTITION RESET WITH CRT HALVES AND COMPLETION WRITES IN FLIGHT
  // Write responses come late, so a record of the partition's short jobs is often on the bus
  // while both halves of one of its signatures run. The reset is written in the first such cycle.
  task automatic test_reset_crt_in_flight();
    int tag;
    int target = 1;
    int parts = NP > 3 ? 3 : NP;
    int m = 512 / 32;
    longint reset_at;
    longint start;
    logic [31:0] data;
    key_fixture_t key;
    load_fixtures();
    if (keys.size() == 0) return;
    if (CFG.num_cores < 2) begin
      fail("the case needs two cores");
      return;
    end
    key = keys[key_index(512, 0)];
    for (int p = 0; p < parts; p++) setup_partition(p, 8);
    assign_slots(target, 0, SLOTS_PER_PART);
    import_key(target, key, 0, tag);
    wait_done(1_000_000, "import before the reset");

    latency_max = 200;
    for (int i = 0; i < 2; i++) crt_sign(target, 512, 0, random_below(key.modulus, 512), tag, 0);
    for (int i = 0; i < 6; i++) short_modexp(target, tag, 0);
    doorbell(target);
    start = longint'(cycle);
    while (!(cq_write_in_flight(target) && crt_on_two_cores(target)) &&
           longint'(cycle) - start < 600_000)
      @(posedge clk);
    apb_write(REG_PART_RESET, 32'(1 << target));
    reset_at = longint'(cycle);
    if (verbose)
      $display("top: cycle %0d partition %0d reset, W valid %0d ready %0d", cycle, target, m_wvalid,
               m_wready);
    if (!crt_on_two_cores(target)) fail("at the reset no two cores hold the halves of one job");
    else pass_check();
    if (!cq_write_in_flight(target)) fail("at the reset no completion write is in flight");
    else pass_check();
    #1 presented_at_reset[target] = m_wvalid;  // on the bus in the first cycle of the reset
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    latency_max = 24;
    for (int p = 0; p < parts; p++) if (p != target) short_modexp(p, tag);

    // both halves stop at their next product boundary and scrub
    start = longint'(cycle);
    while (crt_on_two_cores(target) && longint'(cycle) - start < 100_000) @(posedge clk);
    for (int c = 0; c < int'(CFG.num_cores); c++) begin
      if (abort_cycle[c] >= reset_at &&
          abort_cycle[c] - reset_at > longint'(tlm_product_cycles(m) + tlm_scrub_cycles() + 64))
        fail($sformatf("core %0d ended its aborted half %0d cycles after the reset", c,
                       abort_cycle[c] - reset_at));
    end

    start = longint'(cycle);
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (10) @(posedge clk);
    end while (!data[target] && longint'(cycle) - start < 400_000);
    if (!data[target]) fail("PART_RESET_DONE never set");
    else pass_check();
    in_part_reset[target] = 1'b0;
    cq_enabled[target] = 1'b0;
    observe_part_reset_done(target);
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    wait_done(1_000_000, "other partitions after the reset");

    // the first job after the reset signs with the same key, so the locks must be free
    next_tag[target] += 256;
    setup_partition(target, 2);
    crt_sign(target, 512, 0, random_below(key.modulus, 512), tag);
    wait_done(400_000, "signature after the reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // OVERFLOW FIFO AT A FULL QUOTA
  // Every record of a full quota goes to the overflow FIFO. The host resumes without reading it,
  // so the FIFO's records still count against the quota and nothing more may be fetched.
  task automatic test_overflow_quota();
    int tag;
    int quota = 4;
    longint start;
    logic [31:0] status;
    load_fixtures();
    if (keys.size() == 0) return;
    setup_partition(0, quota);
    setup_partition(1, 4);
    for (int i = 0; i < quota; i++) short_modexp(0, tag, 0);
    add_error_range(cq_base[0], cq_base[0] + 40'(16 << cq_log2[0]) - 1, 1'b1, 2'b10, 1'b0);
    doorbell(0);
    for (int i = 0; i < 3; i++) short_modexp(1, tag);
    start = longint'(cycle);
    do begin
      repeat (200) @(posedge clk);
      page_read(0, PG_OVF_COUNT, status);
    end while (status[3:0] < 4'(quota) && longint'(cycle) - start < 400_000);
    if (failed_records[0] < 1) fail("no completion write failed");
    void'(error_ranges.pop_back());
    check_pause(0);
    page_expect(0, PG_OVF_COUNT, 32'hF, 32'(quota), "OVF_COUNT at a full quota");
    page_read(0, PG_STATUS, status);
    if (status[19:16] != 4'(quota))
      fail($sformatf("STATUS %08h before the resume: %0d jobs in flight, FIFO holds %0d", status,
                     status[19:16], quota));
    else pass_check();

    // resume with the FIFO full, then ring more descriptors
    resume(0);
    for (int i = 0; i < 3; i++) short_modexp(0, tag, 0);
    doorbell(0);
    repeat (20_000) @(posedge clk);
    page_expect(0, PG_SQ_HEAD, 32'hFFF, 32'(quota), "SQ_HEAD with the FIFO holding the quota");
    page_read(0, PG_STATUS, status);
    if (status[19:16] != 4'(quota))
      fail($sformatf("STATUS %08h: %0d jobs in flight, FIFO holds %0d", status, status[19:16],
                     quota));
    else pass_check();
    page_expect(0, PG_OVF_COUNT, 32'hF, 32'(quota), "OVF_COUNT after the resume");

    // no core is held for the partition, and the other one still runs
    for (int i = 0; i < 3; i++) short_modexp(1, tag);
    wait_done_partition(1, 400_000, "other partition beside a full FIFO");
    if (cores_busy() != 0) fail($sformatf("%0d cores busy with nothing to run", cores_busy()));
    else pass_check();

    drain_overflow(0);
    wait_done(400_000, "jobs fetched after the FIFO was read");
    check_pause(0);
    check_heads(0);
    page_expect(0, PG_OVF_COUNT, 32'hF, 0, "OVF_COUNT at the end");
  endtask

  task automatic wait_done_partition(int p, longint unsigned limit, string what);
    longint unsigned start = cycle;
    while (tlm_pending(p) != 0 && cycle - start < limit) begin
      repeat (50) @(posedge clk);
      consume(p);
    end
    if (tlm_pending(p) != 0) fail($sformatf("%s: %0d records missing", what, tlm_pending(p)));
    else pass_check();
    while (cores_busy() != 0 && cycle - start < limit) @(posedge clk);
  endtask

  // IMPORT OF A COMPOSITE PRIME
  task automatic test_composite_import();
    int tag;
    key_fixture_t key;
    logic [31:0] cause;
    load_fixtures();
    if (keys.size() == 0) return;
    if (composite_keys.size() == 0) begin
      fail("no composite key in the fixtures");
      return;
    end
    key = keys[key_index(512, 0)];
    setup_partition(0, 4);
    setup_partition(1, 4);
    assign_slots(0, 0, SLOTS_PER_PART);
    assign_slots(1, SLOTS_PER_PART, SLOTS_PER_PART);
    import_key(1, key, SLOTS_PER_PART, tag);
    wait_done(1_000_000, "import of partition 1");

    import_key(0, composite_keys[0], 0, tag);
    mr_round(1, mr_case(512, 0), 1'b0, tag, 0);
    for (int i = 0; i < 2; i++)
      crt_sign(1, 512, SLOTS_PER_PART, random_below(key.modulus, 512), tag, 0);
    doorbell(1);
    wait_done(2_000_000, "import of a composite prime");
    if (tlm_expected_status(0, (0 << 24) | (next_tag[0] - 1)) != 8'h0B)
      fail("the model does not reject the composite prime");
    apb_expect(REG_KEY_OWNER_BASE, 32'h100, 0, "KEY_OWNER[0] valid after the rejected import");
    apb_read(REG_ALARM_CAUSE, cause);
    if (cause != 0) fail($sformatf("ALARM_CAUSE %08h after a rejected import", cause));
    else pass_check();

    // nothing usable is left, and a good key can go to the same slots
    crt_sign(0, 512, 0, random_below(composite_keys[0].modulus, 512), tag);
    wait_done(200_000, "signature on the rejected record");
    check_pause(0);
    resume(0);
    import_key(0, keys[key_index(512, 1)], 0, tag);
    wait_done(1_000_000, "import after the rejected one");
    crt_sign(0, 512, 0, random_below(keys[key_index(512, 1)].modulus, 512), tag);
    wait_done(400_000, "signature after the good import");
    check_pause(0);
    check_pause(1);
  endtask

  // ACCESS IN THE FIRST CYCLES AFTER A PARTITION RESET
  // The page of the partition is read back to back through the reset. Every read answers
  // SLVERR until the reset is done, and the first one that does not sees the reset values.
  task automatic test_reset_access();
    int tag;
    int target = 1;
    int parts = NP > 3 ? 3 : NP;
    longint start;
    longint first_ok = -1;
    longint done_seen = -1;
    int apb_during = 0;
    logic [31:0] data;
    logic [1:0] resp;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      for (int i = 0; i < 4; i++) short_modexp(p, tag, 0);
      doorbell(p);
    end
    repeat (3000) @(posedge clk);

    apb_write(REG_PART_RESET, 32'(1 << target));
    #1 presented_at_reset[target] = m_wvalid;  // on the bus in the first cycle of the reset
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    start = longint'(cycle);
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
        while (done_seen < 0 && longint'(cycle) - start < 400_000) begin
          apb_read(REG_PART_RESET_DONE, data);
          apb_during++;
          if (data[target]) done_seen = longint'(cycle);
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

    // a write in the first cycles after the reset takes effect
    page_write(target, PG_SQ_BASE_LO, 32'h0000_0440);
    page_expect(target, PG_SQ_BASE_LO, '1, 32'h0000_0440, "SQ_BASE_LO written after the reset");
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    apb_expect(REG_PART_RESET_DONE, 32'hFF, 0, "PART_RESET_DONE cleared");
    wait_done(1_000_000, "other partitions through the reset");
    next_tag[target] += 256;
    setup_partition(target, 2);
    short_modexp(target, tag);
    wait_done(200_000, "partition after its reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // CHARGE COUNTERS
  task automatic test_charges();
    int tag;
    int parts = NP > 3 ? 3 : NP;
    key_fixture_t key;
    longint value;
    logic [31:0] data;
    load_fixtures();
    if (keys.size() == 0) return;
    if (!counters_on) begin
      fail("the charge counters are not enabled (+charge_counters)");
      return;
    end
    key = keys[key_index(512, 0)];
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    assign_slots(0, 0, SLOTS_PER_PART);
    import_key(0, key, 0, tag);
    for (int p = 0; p < parts; p++) begin
      short_modexp(p, tag, 0);
      mr_round(p, mr_case(512, p), p % 2 == 0, tag, 0);
      modexp(p, 512, random_below(key.modulus, 512), key.d, 512, key.modulus, tag, 0);
      doorbell(p);
    end
    wait_done(2_000_000, "first mix");
    for (int i = 0; i < 2; i++) crt_sign(0, 512, 0, random_below(key.modulus, 512), tag, 0);
    doorbell(0);
    wait_done(1_000_000, "signatures");
    check_counters("after the mix");

    // clear one partition only
    apb_write(REG_CHARGE_CLEAR, 32'h1);
    counters_cleared(0);
    for (int offset = 0; offset < 16; offset += 4) begin
      apb_read(REG_BUSY_BASE + 12'(offset), data);
      if (data != 0) fail($sformatf("counter word %0d of partition 0 is %08h after the clear",
                                    offset / 4, data));
      else pass_check();
    end
    check_counters("after CHARGE_CLEAR");

    // a partition reset keeps the aborted cycles
    modexp(1, 512, random_below(key.modulus, 512), key.d, 512, key.modulus, tag);
    repeat (6000) @(posedge clk);
    apb_write(REG_PART_RESET, 32'h2);
    in_part_reset[1] = 1'b1;
    tlm_part_reset(1);
    part_active[1] = 1'b0;
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (10) @(posedge clk);
    end while (!data[1]);
    in_part_reset[1] = 1'b0;
    cq_enabled[1] = 1'b0;
    observe_part_reset_done(1);
    apb_write(REG_PART_RESET_DONE, 32'h2);
    read_counter(1, 0, value);
    if (aborted_total[1] == 0) fail("the reset partition had no aborted job");
    check_counters("after a partition reset");
  endtask

  // GLOBAL RESET ALONE
  // The page and entropy ports present a transfer while rst_ni is low and keep it into the first
  // cycle after, so each must be taken in that cycle and none before. The APB presents an access
  // phase in reset and a new transfer from the first cycle. The AXI4 manager sees every ready
  // high throughout. On the one-core build the entropy word taken in the first cycle is the
  // blinding word of an import, and the signature after it is predicted from the words that
  // follow, so a lost or repeated first word changes r and s.
  task automatic test_reset_idle();
    int tag;
    int slot = 0;
    bit exact_nonce = CFG.num_cores == 1;
    int nonce_words = (256 + 64 + 63) / 64;
    localparam host_word_t FIRST_WORD = 64'h5352_4703_F125_7C1E;
    logic [7:0] p256 = 8'h01;  // the ECC curve constants are declared further down
    wide_t big_e;
    bit aw_first;
    bit w_first;
    bit ar_first;
    bit entropy_first;
    bit apb_first;
    bit read_done = 1'b0;
    bit write_done = 1'b0;
    int waited = 0;
    longint busy;
    load_fixtures();
    load_ecc_fixtures();
    if (keys.size() == 0) return;

    // state away from the reset values
    setup_partition(0, 3);
    set_window(0, 1, region(0) + OUTSIDE, region(0) + OUTSIDE + 40'hFFF, 1'b1, 1'b0);
    apb_write(REG_CTRL, 1);
    apb_write(REG_BASE_QUANTUM, 1000);
    apb_write(REG_WEIGHT_BASE + 12'(4 * (NP - 1)), 7);
    assign_slots(0, 0, 4);
    short_modexp(0, tag);
    wait_done(200_000, "job before the reset");
    health_failure();
    if (irq[0] !== 1'b1) fail("irq_o[0] low with a completion pending before the reset");

    // reset with every port driven
    @(posedge clk);
    rst_n <= 1'b0;
    apb_psel <= 1'b1;
    apb_penable <= 1'b1;
    apb_pwrite <= 1'b1;
    apb_paddr <= REG_CTRL;
    apb_pwdata <= 32'h1;
    apb_pstrb <= 4'hF;
    axil_arvalid <= 1'b1;
    axil_araddr <= 15'(PG_CQ_SIZE);
    axil_rready <= 1'b1;
    axil_awvalid <= 1'b1;
    axil_awaddr <= 15'(PG_IRQ_ENABLE);
    axil_wvalid <= 1'b1;
    axil_wdata <= 32'h5;
    axil_wstrb <= 4'hF;
    axil_bready <= 1'b1;
    force entropy_valid = 1'b1;
    force entropy_data = FIRST_WORD;
    force m_arready = 1'b1;
    force m_awready = 1'b1;
    force m_wready = 1'b1;
    repeat (7) @(posedge clk);

    // An APB access phase cannot run on into the first cycle, so it ends one cycle early.
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    @(posedge clk);

    // The testbench copy of the windows is emptied with the design's, so any burst from here
    // on fails its window check until a partition is set up again.
    for (int p = 0; p < int'(NP); p++) begin
      for (int w = 0; w < 4; w++) begin
        win_base[p][w] = 40'h1;
        win_limit[p][w] = 40'h0;
      end
    end

    // the words after the first, each followed by a filler for the key-generation buffer
    big_e = random_below(curve_n(p256), 256) + 1;
    entropy_source_on = 1'b0;
    if (exact_nonce) begin
      entropy_script.push_back(64'h5352_4702_0000_0000);
      for (int i = 0; i <= nonce_words; i++) begin
        entropy_script.push_back(i < nonce_words ? big_e[64*i+:64] : 64'h5352_4701_0000_0001);
        entropy_script.push_back(64'h5352_4702_0000_0001 + 64'(i));
      end
    end

    // first cycle: APB setup phase, page read and write, entropy word
    rst_n <= 1'b1;
    apb_psel <= 1'b1;
    apb_pwrite <= 1'b0;
    apb_paddr <= REG_WEIGHT_BASE;
    @(posedge clk);
    ar_first = axil_arready;
    aw_first = axil_awready;
    w_first = axil_wready;
    entropy_first = entropy_ready;
    release entropy_valid;
    release entropy_data;
    release m_arready;
    release m_awready;
    release m_wready;
    if (axil_arready) axil_arvalid <= 1'b0;
    if (axil_awready) axil_awvalid <= 1'b0;
    if (axil_wready) axil_wvalid <= 1'b0;
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_first = apb_pready;
    if (apb_pready && (apb_pslverr || apb_prdata !== 32'h1))
      fail($sformatf("WEIGHT[0] read in the first cycles after reset: %08h, PSLVERR %0d",
                     apb_prdata, apb_pslverr));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    if (!ar_first) fail("page read not accepted in the first cycle after reset");
    else pass_check();
    if (!aw_first || !w_first) fail("page write not accepted in the first cycle after reset");
    else pass_check();
    if (!entropy_first) fail("entropy word not taken in the first cycle after reset");
    else pass_check();
    if (!apb_first) fail("APB transfer started in the first cycle not completed in two cycles");
    else pass_check();
    while (!(read_done && write_done) && waited < 100) begin
      if (axil_rvalid && axil_rready && !read_done) begin
        read_done = 1'b1;
        axil_rready <= 1'b0;
        if (axil_rresp != 0 || axil_rdata != 1)
          fail($sformatf("CQ_SIZE read after reset: response %0d data %08h", axil_rresp,
                         axil_rdata));
        else pass_check();
      end
      if (axil_bvalid && axil_bready && !write_done) begin
        write_done = 1'b1;
        axil_bready <= 1'b0;
        if (axil_bresp != 0)
          fail($sformatf("IRQ_ENABLE write after reset: response %0d", axil_bresp));
        else pass_check();
      end
      @(posedge clk);
      if (axil_arvalid && axil_arready) axil_arvalid <= 1'b0;
      if (axil_awvalid && axil_awready) axil_awvalid <= 1'b0;
      if (axil_wvalid && axil_wready) axil_wvalid <= 1'b0;
      waited++;
    end
    if (!(read_done && write_done)) fail("page accesses after reset got no response");
    axil_arvalid <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid <= 1'b0;
    axil_rready <= 1'b0;
    axil_bready <= 1'b0;

    // the model and the testbench start over
    tlm_init(NP, CFG.num_cores, CFG.num_pe, CFG.max_operand_bits);
    tlm_set_import_computes_n(int'(import_computes_n));
    tlm_ecc_enable(1);
    observe_clear();
    error_ranges.delete();
    for (int p = 0; p < int'(NP); p++) begin
      part_active[p] = 1'b0;
      cq_enabled[p] = 1'b0;
      next_tag[p] = next_tag[p] + 256;
    end

    // reset values, the page write of the first cycle excepted
    apb_expect(REG_CTRL, '1, 0, "CTRL after a write presented in reset");
    apb_expect(REG_STATUS, '1, 0, "STATUS after reset");
    apb_expect(REG_ENTROPY_STATUS, '1, 0, "ENTROPY_STATUS after reset");
    apb_expect(REG_ALARM_CAUSE, '1, 0, "ALARM_CAUSE after reset");
    apb_expect(REG_PART_RESET_DONE, '1, 0, "PART_RESET_DONE after reset");
    apb_expect(REG_BASE_QUANTUM, '1, 4096, "BASE_QUANTUM after reset");
    for (int p = 0; p < int'(NP); p++) begin
      apb_expect(REG_WEIGHT_BASE + 12'(4 * p), '1, 1, "WEIGHT after reset");
      apb_expect(REG_QUOTA_BASE + 12'(4 * p), '1, 8, "QUOTA after reset");
      for (int w = 0; w < 4; w++) begin
        logic [31:0] window[4];
        logic [39:0] base;
        logic [39:0] limit;
        for (int i = 0; i < 4; i++)
          apb_read(REG_WINDOW_BASE + 12'(64 * p + 16 * w + 4 * i), window[i]);
        base = {window[1][7:0], window[0]};
        limit = {window[3][7:0], window[2]};
        if (base <= limit && window[3][17:16] != 2'b00)
          fail($sformatf("window %0d of partition %0d after reset: %010h to %010h, permissions %b",
                         w, p, base, limit, window[3][17:16]));
        else pass_check();
      end
      read_counter(p, 0, busy);
      if (busy != 0) fail($sformatf("BUSY of partition %0d is %0d after reset", p, busy));
      else pass_check();
    end
    for (int s = 0; s < 4; s++)
      apb_expect(REG_KEY_OWNER_BASE + 12'(4 * s), 32'h8000_0180, 0, "KEY_OWNER after reset");
    page_expect(0, PG_IRQ_ENABLE, '1, 32'h5, "IRQ_ENABLE written in the first cycle");
    page_expect(0, PG_CTRL, '1, 0, "page CTRL after reset");
    page_expect(0, PG_SQ_SIZE, '1, 1, "SQ_SIZE after reset");
    page_expect(0, PG_SQ_TAIL, '1, 0, "SQ_TAIL after reset");
    page_expect(0, PG_SQ_HEAD, '1, 0, "SQ_HEAD after reset");
    page_expect(0, PG_CQ_TAIL, '1, 0, "CQ_TAIL after reset");
    page_expect(0, PG_IRQ_STATUS, '1, 0, "IRQ_STATUS after reset");
    if (irq !== '0 || alarm !== 1'b0) fail("interrupt or alarm high after reset");

    // the first jobs after the reset
    apb_write(REG_CTRL, 0);
    setup_partition(0, 2);
    if (exact_nonce) begin
      watchdog_limit = cycle + 64'd30_000_000;
      stall_limit = 6_000_000;
      assign_slots(0, 0, SLOTS_PER_PART);
      void'(ecc_import(0, p256, slot, ecc_key(p256, 0).d));
      doorbell(0);
      ecc_wait(20_000_000, "import after the reset");
      for (int i = 0; i <= nonce_words; i++)
        tlm_ecc_next_entropy(i, i < nonce_words ? big_e[64*i+:64] : 64'h5352_4701_0000_0001);
      void'(ecc_sign(0, p256, slot, ecc_hash(p256, 0)));
      doorbell(0);
      ecc_wait(20_000_000, "signature after the reset");
    end
    entropy_source_on = 1'b1;
    short_modexp(0, tag);
    wait_done(200_000, "modexp after the reset");
    check_pause(0);
    check_heads(0);
  endtask

  // PARTITION RESET ALONE
  // The partition is idle when its reset is written. Its page is then written back to back, each
  // write with its own SQ_BASE_LO value, and the first write that is accepted must be the one
  // that the page holds afterwards.
  task automatic test_part_reset_idle();
    int tag;
    int target = 1;
    int parts = NP > 3 ? 3 : NP;
    int slot = SLOTS_PER_PART * target;
    int attempts = 0;
    longint start;
    longint first_ok = -1;
    longint done_seen = -1;
    logic [31:0] accepted = '0;
    logic [31:0] data;
    logic [1:0] resp;
    key_fixture_t key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    set_quota(target, 3);
    apb_write(REG_WEIGHT_BASE + 12'(4 * target), 9);
    set_window(target, 2, region(target) + OUTSIDE, region(target) + OUTSIDE + 40'hFFF, 1'b1,
               1'b0);
    assign_slots(target, slot, SLOTS_PER_PART);
    import_key(target, key, slot, tag);
    short_modexp(0, tag);
    wait_done(1_000_000, "jobs before the reset");
    short_modexp(target, tag);
    wait_done(200_000, "job before the reset");
    if (irq[target] !== 1'b1) fail("irq_o low with a completion pending before the reset");

    // reset of an idle partition
    apb_write(REG_PART_RESET, 32'(1 << target));
    #1 presented_at_reset[target] = m_wvalid;
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    start = longint'(cycle);
    fork
      begin
        while (first_ok < 0 && longint'(cycle) - start < 400_000) begin
          logic [31:0] value = 32'(attempts + 1) << 6;
          attempts++;
          page_access_write(15'(4096 * target + int'(PG_SQ_BASE_LO)), value, resp);
          if (resp == 2'b00) begin
            first_ok = longint'(cycle);
            accepted = value;
          end else if (resp != 2'b10) fail($sformatf("page write in reset: response %0d", resp));
        end
      end
      begin
        while (done_seen < 0 && longint'(cycle) - start < 400_000) begin
          apb_read(REG_PART_RESET_DONE, data);
          if (data[target]) done_seen = longint'(cycle);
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
    page_expect(target, PG_SQ_BASE_LO, '1, accepted, "SQ_BASE_LO of the first accepted write");

    // the page is back at its reset values, and management's tables are kept
    page_expect(target, PG_CTRL, '1, 0, "CTRL after the partition reset");
    page_expect(target, PG_SQ_SIZE, '1, 1, "SQ_SIZE after the partition reset");
    page_expect(target, PG_CQ_SIZE, '1, 1, "CQ_SIZE after the partition reset");
    page_expect(target, PG_SQ_TAIL, '1, 0, "SQ_TAIL after the partition reset");
    page_expect(target, PG_SQ_HEAD, '1, 0, "SQ_HEAD after the partition reset");
    page_expect(target, PG_CQ_HEAD, '1, 0, "CQ_HEAD after the partition reset");
    page_expect(target, PG_CQ_TAIL, '1, 0, "CQ_TAIL after the partition reset");
    page_expect(target, PG_STATUS, '1, 0, "STATUS after the partition reset");
    page_expect(target, PG_IRQ_ENABLE, '1, 0, "IRQ_ENABLE after the partition reset");
    page_expect(target, PG_IRQ_STATUS, '1, 0, "IRQ_STATUS after the partition reset");
    page_expect(target, PG_OVF_COUNT, '1, 0, "OVF_COUNT after the partition reset");
    if (irq[target] !== 1'b0) fail("irq_o high after the partition reset");
    apb_expect(REG_WEIGHT_BASE + 12'(4 * target), '1, 9, "WEIGHT kept");
    apb_expect(REG_QUOTA_BASE + 12'(4 * target), '1, 3, "QUOTA kept");
    apb_expect(REG_WINDOW_BASE + 12'(64 * target + 32 + 12), 32'h3_00FF,
               32'h1_0000 | 32'(target + 1), "WIN_LIMIT_HI[2] kept");
    apb_expect(REG_KEY_OWNER_BASE + 12'(4 * slot), 32'h187, 32'h180 | 32'(target),
               "KEY_OWNER of the record kept");
    page_expect(0, PG_CTRL, '1, 1, "CTRL of another partition");
    page_expect(0, PG_SQ_TAIL, '1, 32'(sq_tail[0]), "SQ_TAIL of another partition");
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    apb_expect(REG_PART_RESET_DONE, 32'hFF, 0, "PART_RESET_DONE cleared");

    // the kept record signs after the partition starts again
    next_tag[target] += 256;
    setup_partition(target, 2);
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    short_modexp(0, tag);
    wait_done(400_000, "jobs after the partition reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // RESPONSES HELD ACROSS A PARTITION RESET
  // The memory holds back the read data or the write responses of one partition, by moving the
  // ready cycle of each of its queued bursts past the end of the run. It answers in order, so
  // the other partitions' bursts behind them wait too. A burst issued before the reset completes
  // on the bus, and the reset must not end until it has.
  localparam longint HELD = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int HOLD_CYCLES = 4000;
  int held_partition = -1;
  bit held_writes;

  always @(negedge clk) begin
    if (held_partition >= 0 && !held_writes) begin
      foreach (read_queue[i])
        if (owner_of(read_queue[i].addr) == held_partition) read_queue[i].ready_at = HELD;
    end
    if (held_partition >= 0 && held_writes) begin
      foreach (resp_queue[i])
        if (owner_of(resp_queue[i].addr) == held_partition) resp_queue[i].ready_at = HELD;
    end
  end

  function automatic int held_bursts();
    int count = 0;
    foreach (read_queue[i]) count += read_queue[i].ready_at == HELD;
    foreach (resp_queue[i]) count += resp_queue[i].ready_at == HELD;
    return count;
  endfunction

  function automatic void release_held();
    held_partition = -1;
    foreach (read_queue[i]) if (read_queue[i].ready_at == HELD) read_queue[i].ready_at = cycle;
    foreach (resp_queue[i]) if (resp_queue[i].ready_at == HELD) resp_queue[i].ready_at = cycle;
  endfunction

  task automatic test_part_reset_bus(bit writes);
    int tag;
    int target = 1;
    int parts = NP > 3 ? 3 : NP;
    string kind = writes ? "write response" : "read data";
    longint start;
    logic [31:0] data;
    logic [1:0] resp;
    bit done_early = 1'b0;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    held_writes = writes;
    held_partition = target;
    for (int p = 0; p < parts; p++) begin
      for (int i = 0; i < 4; i++) short_modexp(p, tag, 0);
      doorbell(p);
    end
    start = longint'(cycle);
    while (held_bursts() == 0 && longint'(cycle) - start < 400_000) @(posedge clk);
    if (held_bursts() == 0) begin
      fail($sformatf("no %s of partition %0d to hold", kind, target));
      release_held();
      return;
    end

    // reset while the burst waits
    apb_write(REG_PART_RESET, 32'(1 << target));
    if (verbose)
      $display("top: cycle %0d partition %0d reset with %0d bursts held", cycle, target,
               held_bursts());
    #1 presented_at_reset[target] = m_wvalid;
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    page_access_read(15'(4096 * target + int'(PG_STATUS)), data, resp);
    if (resp != 2'b10) fail($sformatf("page of a partition in reset: response %0d", resp));
    else pass_check();
    start = longint'(cycle);
    while (longint'(cycle) - start < HOLD_CYCLES && !done_early) begin
      apb_read(REG_PART_RESET_DONE, data);
      done_early = data[target];
      repeat (100) @(posedge clk);
    end
    if (done_early)
      fail($sformatf("PART_RESET_DONE set while a %s of the partition was still held", kind));
    else pass_check();
    release_held();

    start = longint'(cycle);
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (20) @(posedge clk);
    end while (!data[target] && longint'(cycle) - start < 400_000);
    if (!data[target]) fail("PART_RESET_DONE never set");
    else pass_check();
    in_part_reset[target] = 1'b0;
    cq_enabled[target] = 1'b0;
    observe_part_reset_done(target);
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    wait_done(1_000_000, "other partitions after the held bursts");

    // fresh jobs of the partition see none of the late data
    next_tag[target] += 256;
    setup_partition(target, 4);
    for (int i = 0; i < 3; i++) short_modexp(target, tag, 0);
    doorbell(target);
    wait_done(400_000, "partition after its reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask
