  // LIGHT LOAD BESIDE A LONE GENERATION
  // Partition 0 runs an RSA-512 generation and nothing else, so it holds no core between two of
  // its sub-jobs. Filler partitions keep every other core on 1,024-bit public modexps, one job
  // each in flight. The light partition, later in ring order than partition 0, submits one short
  // job in the middle of a round and then at the end of later rounds, where its hand-off meets
  // the arrival of the generation's next round. Each light job must be dispatched within 200
  // cycles of the first core end after its hand-off.
  localparam int END_POINTS = 8;
  localparam int PICK_CYCLES = 2;  // a hand-off this close to a dispatch misses its pick

  int     round_part = -1;
  int     rounds_dispatched;
  longint round_start = -1;
  longint round_end = -1;
  longint round_length = -1;  // hold of the first round
  longint round_gap = -1;  // from the last round's end to this round's dispatch
  longint shortest_gap = -1;
  int     round_core = -1;
  int     short_part = -1;
  longint short_handoff = -1;
  longint short_dispatch = -1;
  bit     short_beside;  // the generation held a core at the hand-off
  longint round_after = -1;  // first round dispatched after the hand-off
  bit     filler_on;
  longint light_quantum;

  function automatic bit holds_core(int p);
    for (int c = 0; c < int'(CFG.num_cores); c++)
      if (core_busy[c] && int'(core_job_key[c][7:5]) == p) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && short_part >= 0 && short_handoff < 0 && u_dut.job_valid && u_dut.job_ready &&
        int'(u_dut.job.part) == short_part) begin
      short_handoff = longint'(cycle);
      short_beside = holds_core(round_part);
    end
  end

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_light_generation
    always @(posedge clk) begin
      if (rst_n && round_part >= 0) begin
        if (u_dut.core_done_valid[c] && c == round_core) begin
          round_end = longint'(cycle);
          if (round_length < 0) round_length = round_end - round_start + 1;
          round_core = -1;
        end
        if (u_dut.dispatch_valid[c] && int'(u_dut.dispatch.job.part) == round_part &&
            u_dut.dispatch.job.opcode == OP_KG_MR_ROUND) begin
          round_gap = round_end < 0 ? -1 : longint'(cycle) - round_end;
          if (round_gap >= 0 && (shortest_gap < 0 || round_gap < shortest_gap))
            shortest_gap = round_gap;
          rounds_dispatched++;
          round_start = longint'(cycle);
          if (short_handoff >= 0 && round_after < 0) round_after = round_start;
          round_core = c;
        end
      end
      if (rst_n && short_part >= 0 && short_dispatch < 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == short_part)
        short_dispatch = longint'(cycle);
    end
  end

  task automatic keep_core_busy(int p, key_fixture_t key);
    wide_t exponent;
    int tag;
    while (filler_on) begin
      if (tlm_pending(p) == 0) begin
        exponent = random_below(key.modulus, 1024);
        exponent[1023] = 1'b1;
        modexp(p, 1024, random_below(key.modulus, 1024), exponent, 1024, key.modulus, tag);
      end
      consume(p);
      repeat (100) @(posedge clk);
    end
  endtask

  // One light job, rung at the given cycle. A job handed off in the two cycles before a round's
  // dispatch misses that pick, so the core the round takes is not free for it and its bound runs
  // from the next core to free after that dispatch.
  task automatic light_between_rounds(int light, longint doorbell_at, string where,
                                      output longint handoff_delay, output bit checked);
    int tag;
    longint first;
    longint charge;
    bit missed;
    checked = 1'b0;
    handoff_delay = -1;
    while (longint'(cycle) < doorbell_at) @(posedge clk);
    short_handoff = -1;
    short_dispatch = -1;
    round_after = -1;
    short_part = light;
    short_modexp(light, tag);
    charge = longint'(tlm_expected_charge(light, tag));
    while (short_dispatch < 0 && cycle < watchdog_limit - 1000) @(posedge clk);
    short_part = -1;
    if (short_dispatch < 0 || short_handoff < 0) begin
      fail($sformatf("light job of partition %0d never dispatched", light));
      return;
    end
    if (charge > light_quantum)
      fail($sformatf("light job charged %0d, more than its quantum %0d", charge, light_quantum));
    handoff_delay = short_handoff - doorbell_at;

    missed = round_after > short_handoff && round_after <= short_handoff + PICK_CYCLES;
    first = first_free_after(missed ? round_after : short_handoff);
    $display("light-generation: %s of round %0d, hand-off %0d with the generation %s, next round %s, first core free %0d, dispatch %0d, %0d cycles after the core freed%s",
             where, rounds_dispatched, short_handoff, short_beside ? "on a core" : "off the cores",
             round_after < 0 ? "after it" : $sformatf("at %0d", round_after), first,
             short_dispatch, short_dispatch - first, missed ? ", pick missed" : "");
    if (short_dispatch > first + 200)
      fail($sformatf("light job dispatched %0d cycles after the first core freed, bound 200",
                     short_dispatch - first));
    else pass_check();
    checked = 1'b1;
  endtask

  // A light job goes in only once two rounds have been dispatched after the last one. A round
  // costs more than partition 0's quantum, so a quantum step comes between the two, and it repays
  // the light job's charge, which is below the light partition's quantum. The bus answers without
  // wait states, so that the hand-off follows the doorbell by a nearly fixed delay and can be
  // placed a few cycles before the next round's dispatch (shift, counted back from the last cycle
  // before it). Most points take shift 2, the latest hand-off that still reaches the pick.
  task automatic test_light_generation();
    int generator = 0;
    int light = NP > 2 ? 3 : 1;
    int fillers[$];
    int shift[END_POINTS] = '{2, 3, 2, 4, 2, 2, 5, 2};
    int measured = 0;
    int next_round;
    longint delay;
    longint handoff_delay;
    longint target;
    bit checked;
    logic [31:0] base_quantum;
    logic [31:0] weight;
    key_fixture_t long_key;
    kg_request_t request;

    for (int c = 1; c < int'(CFG.num_cores); c++) fillers.push_back(light + c);
    kg_setup(fillers.size() > 0 ? fillers[$] + 1 : light + 1);
    watchdog_limit = 40_000_000;
    stall_limit = 6_000_000;
    ready_percent = 100;
    valid_percent = 100;
    latency_max = 1;
    long_key = keys[key_index(1024, 0)];
    apb_read(REG_BASE_QUANTUM, base_quantum);
    apb_read(REG_WEIGHT_BASE + 12'(4 * light), weight);
    light_quantum = longint'(base_quantum) * longint'(weight);

    // generation and fillers
    round_part = generator;
    rounds_dispatched = 0;
    round_length = -1;
    round_end = -1;
    shortest_gap = -1;
    request = rsa_keygen(generator, 512, 65537);
    doorbell(generator);
    filler_on = 1'b1;
    foreach (fillers[i]) begin
      automatic int p = fillers[i];
      fork
        keep_core_busy(p, long_key);
      join_none
    end

    // light job in mid-round
    while (rounds_dispatched < 2 && tlm_pending(generator) != 0 && cycle < watchdog_limit - 1000)
      @(posedge clk);
    if (rounds_dispatched < 2 || round_length < 0) begin
      fail("the generation ran fewer than two Miller-Rabin rounds");
      filler_on = 1'b0;
      return;
    end
    if (round_length <= longint'(base_quantum))
      fail($sformatf("a round holds its core %0d cycles, not more than the quantum %0d",
                     round_length, base_quantum));
    light_between_rounds(light, round_start + round_length / 2, "middle", handoff_delay, checked);
    if (!checked) begin
      filler_on = 1'b0;
      return;
    end
    measured++;
    next_round = rounds_dispatched + 2;

    // light jobs against the next round's arrival
    for (int point = 0; point < END_POINTS; point++) begin
      while (tlm_pending(generator) != 0 &&
             (rounds_dispatched < next_round || round_gap != shortest_gap))
        @(posedge clk);
      if (tlm_pending(generator) == 0) break;
      target = round_start + round_length - 1 + shortest_gap - 1 - shift[point];
      light_between_rounds(light, target - handoff_delay, $sformatf("end, shift %0d", shift[point]),
                           delay, checked);
      if (delay > 0 && delay < handoff_delay) handoff_delay = delay;
      measured += checked;
      next_round = rounds_dispatched + 2;
    end
    $display("light-generation: %0d light jobs checked, rounds of %0d cycles, shortest gap %0d",
             measured, round_length, shortest_gap);
    if (measured < 3)
      fail($sformatf("only %0d light jobs were checked before the generation ended", measured));

    // the new key
    filler_on = 1'b0;
    kg_wait(20_000_000, "generation beside light jobs");
    round_part = -1;
    if (kg_returned(request)) begin
      check_public(request);
      for (int k = 0; k < 2; k++) use_record(request, k);
      doorbell(generator);
      kg_wait(10_000_000, "uses of the generated key");
    end
    check_pause(generator);
    check_pause(light);
    foreach (fillers[i]) check_pause(fillers[i]);
  endtask
