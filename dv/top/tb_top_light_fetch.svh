  // LIGHT LOAD BEHIND A FETCHED BACKLOG
  // One partition fills every core and queues more jobs through its ring with one doorbell, and
  // 1,500 cycles after its first dispatch an idle partition submits one short job. The light job
  // must be dispatched within 200 cycles of the first core end after both its doorbell and its
  // last operand beat. The hand-off on chip is printed only, because it can come after the core
  // frees and would then move the reference past the case.
  int     lf_light = -1;
  longint lf_handoff = -1;
  longint lf_dispatch = -1;

  always @(posedge clk) begin
    if (rst_n && lf_light >= 0 && lf_handoff < 0 && u_dut.job_valid && u_dut.job_ready &&
        int'(u_dut.job.part) == lf_light)
      lf_handoff = longint'(cycle);
  end

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_light_fetch
    always @(posedge clk) begin
      if (rst_n && lf_light >= 0 && lf_dispatch < 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == lf_light)
        lf_dispatch = longint'(cycle);
    end
  end

  task automatic test_light_fetch(int busy, int light, int exp_bits);
    int tag;
    int jobs = 2 * int'(CFG.num_cores) - 1 > 4 ? 2 * int'(CFG.num_cores) - 1 : 4;
    key_fixture_t key;
    wide_t exponent;
    longint doorbell_cycle;
    longint read_done;
    longint reference;
    longint first;
    longint limit;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, busy % 2)];
    setup_partition(busy, 8);
    setup_partition(light, 8);

    // busy partition's backlog, one doorbell
    for (int i = 0; i < jobs; i++) begin
      exponent = random_below(key.modulus, 512) & ((wide_t'(1) << exp_bits) - 1);
      exponent[exp_bits-1] = 1'b1;
      modexp(busy, 512, random_below(key.modulus, 512), exponent, exp_bits, key.modulus, tag, 0);
    end
    limit = longint'(work_limit(400_000));
    watchdog_limit = 64'(cycle) + 64'(limit) + 64'd400_000;
    doorbell(busy);
    while (dispatches[busy] == 0 && longint'(cycle) < longint'(watchdog_limit) - 1000)
      @(posedge clk);
    if (dispatches[busy] == 0) begin
      fail($sformatf("partition %0d: no job dispatched", busy));
      return;
    end

    // light job
    repeat (1500) @(posedge clk);
    if (cores_busy() != int'(CFG.num_cores) || dispatches[light] != 0)
      fail($sformatf("%0d of %0d cores busy at the light doorbell", cores_busy(), CFG.num_cores));
    lf_light = light;
    doorbell_cycle = longint'(cycle);
    short_modexp(light, tag);
    while (lf_dispatch < 0 && longint'(cycle) < longint'(watchdog_limit) - 1000) @(posedge clk);
    read_done = last_read_beat[light];
    lf_light = -1;
    if (lf_dispatch < 0) begin
      fail($sformatf("light job of partition %0d never dispatched", light));
      return;
    end

    reference = read_done > doorbell_cycle ? read_done : doorbell_cycle;
    first = first_free_after(reference);
    $display("light-fetch: busy %0d, light %0d, exp_bits %0d: doorbell %0d, last read beat %0d, hand-off %0d, first core free %0d, dispatch %0d, %0d cycles after the core freed",
             busy, light, exp_bits, doorbell_cycle, read_done, lf_handoff, first, lf_dispatch,
             lf_dispatch - first);
    if (lf_dispatch > first + 200)
      fail($sformatf("light job dispatched %0d cycles after the first core freed, bound 200",
                     lf_dispatch - first));
    else pass_check();

    wait_done(limit, "light-load jobs");
    check_heads(busy);
    check_heads(light);
  endtask
