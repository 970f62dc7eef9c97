  // SIGNATURE RATE
  // Four partitions sign with their own RSA-2048 keys. The rate is taken from the first doorbell
  // of the signatures to the last completion record, at 96 MHz.
  localparam real CLOCK_HZ = 96.0e6;

  task automatic test_perf_sign();
    int tag;
    int parts = 4;
    int per_partition = 8;
    int total;
    longint first_doorbell;
    longint steady_from;
    real rate;
    real steady_rate;
    load_fixtures();
    if (keys.size() == 0) return;
    if (keys[key_index(2048, 0)].bits != 2048) begin
      fail("no 2,048-bit key in the fixtures (made with --perf)");
      return;
    end
    void'($value$plusargs("signatures=%d", per_partition));
    watchdog_limit = 64'd40_000_000;
    stall_limit = 2_000_000;
    for (int p = 0; p < parts; p++) begin
      setup_partition(p, 8);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      import_key(p, keys[key_index(2048, p % 2)], SLOTS_PER_PART * p, tag);
    end
    wait_done(8_000_000, "RSA-2048 imports");

    record_cycles.delete();
    for (int p = 0; p < parts; p++) begin
      key_fixture_t key = keys[key_index(2048, p % 2)];
      for (int i = 0; i < per_partition; i++)
        crt_sign(p, 2048, SLOTS_PER_PART * p, random_below(key.modulus, 2048), tag, 0);
    end
    first_doorbell = longint'(cycle);
    for (int p = 0; p < parts; p++) doorbell(p);
    wait_done(longint'(per_partition) * parts * 600_000, "RSA-2048 signatures");
    total = record_cycles.size();
    if (total != parts * per_partition) begin
      fail($sformatf("%0d signature records of %0d", total, parts * per_partition));
      return;
    end
    rate = real'(total) * CLOCK_HZ / real'(record_cycles[total-1] - first_doorbell);
    steady_from = record_cycles[parts - 1];
    steady_rate = real'(total - parts) * CLOCK_HZ / real'(record_cycles[total-1] - steady_from);
    $display("perf-sign: %0d RSA-2048 signatures in %0d cycles, %0.1f a second at 96 MHz", total,
             record_cycles[total-1] - first_doorbell, rate);
    $display("perf-sign: after the first %0d completions, %0.1f a second", parts, steady_rate);
    if (rate < 700.0) fail($sformatf("%0.1f signatures a second, below 700", rate));
    else pass_check();
  endtask

  // JOB MIX
  // Private RSA-512 signatures (halves of 20,363 and 26,303 cycles on the default build) and
  // public modular exponentiations of 512, 1,024 and 2,048 bits (4,270 to 26,406 cycles).
  int mix_step[NP];
  bit mix_rounds;  // private 512-bit Miller-Rabin rounds in place of the 2,048-bit jobs

  task automatic queue_mix_job(int p, int slot);
    int tag;
    key_fixture_t small_key = keys[key_index(512, p % 2)];
    key_fixture_t medium_key = keys[key_index(1024, p % 2)];
    key_fixture_t large_key = keys[key_index(2048, p % 2)];
    wide_t exponent;
    case (mix_step[p] % 6)
      0: crt_sign(p, 512, slot, random_below(small_key.modulus, 512), tag, 0);
      1: modexp(p, 1024, random_below(medium_key.modulus, 1024), medium_key.e, 17,
                medium_key.modulus, tag, 0);
      2:
      if (mix_rounds) mr_round(p, prime_case(512, mix_step[p] / 6), 1'b0, tag, 0);
      else modexp(p, 2048, random_below(large_key.modulus, 2048), large_key.e, 17,
                  large_key.modulus, tag, 0);
      3: modexp(p, 512, random_below(small_key.modulus, 512), small_key.e, 17, small_key.modulus,
                tag, 0);
      4: begin
        exponent = random_below(small_key.modulus, 512) & ((wide_t'(1) << 128) - 1);
        exponent[127] = 1'b1;
        modexp(p, 512, random_below(small_key.modulus, 512), exponent, 128, small_key.modulus,
               tag, 0);
      end
      default: begin
        exponent = random_below(medium_key.modulus, 1024) & ((wide_t'(1) << 64) - 1);
        exponent[63] = 1'b1;
        modexp(p, 1024, random_below(medium_key.modulus, 1024), exponent, 64, medium_key.modulus,
               tag, 0);
      end
    endcase
    mix_step[p]++;
  endtask

  // The which-th prime Miller-Rabin case of a size, wrapping. Only primes are taken, because the
  // composite of two half-size primes can fall one bit short and complete with OUT_OF_RANGE.
  function automatic mr_fixture_t prime_case(int bits, int which);
    mr_fixture_t found[$];
    foreach (mr_cases[i])
      if (mr_cases[i].bits == bits && mr_cases[i].prime) found.push_back(mr_cases[i]);
    return found[which % found.size()];
  endfunction

  // Keeps every listed partition backlogged until stop is set.
  bit refill_stop;

  task automatic keep_backlogged(int parts[$], int depth);
    while (!refill_stop) begin
      foreach (parts[i]) begin
        int p = parts[i];
        consume(p);
        if (tlm_pending(p) < depth) begin
          while (tlm_pending(p) < depth) queue_mix_job(p, SLOTS_PER_PART * p);
          doorbell(p);
        end
      end
      repeat (500) @(posedge clk);
    end
  endtask

  function automatic bit shares_within(int parts[$], int weights[$], string name);
    return cycles_within(parts, weights, share_cycles, name);
  endfunction

  function automatic bit cycles_within(int parts[$], int weights[$], longint cycles[NP],
                                       string name);
    longint sum = 0;
    int weight_sum = 0;
    bit ok = 1'b1;
    foreach (parts[i]) begin
      sum += cycles[parts[i]];
      weight_sum += weights[i];
    end
    foreach (parts[i]) begin
      real share = real'(cycles[parts[i]]) / real'(sum);
      real target = real'(weights[i]) / real'(weight_sum);
      real error = (share - target) / target;
      $display("%s: partition %0d weight %0d: %0d core-cycles, share %0.4f of %0.4f (%0.2f%%)",
               name, parts[i], weights[i], cycles[parts[i]], share, target, 100.0 * error);
      if (error > 0.05 || error < -0.05) ok = 1'b0;
    end
    return ok;
  endfunction

  // FAIRNESS AND LIGHT LOAD
  // Partitions 0 to 3 stay backlogged with weights 1, 2, 4 and 8 for the measured window. A fifth
  // partition submits one short job at a time with idle gaps, and each of its jobs is checked
  // against the light-load bound.
  task automatic test_perf_fair();
    int tag;
    int backlogged[$] = '{0, 1, 2, 3};
    int weights[$] = '{1, 2, 4, 8};
    int light = 4;
    longint window = 3_000_000;
    longint start;
    load_fixtures();
    if (keys.size() == 0) return;
    if (keys[key_index(2048, 0)].bits != 2048) begin
      fail("no 2,048-bit key in the fixtures (made with --perf)");
      return;
    end
    if (NP < 5) begin
      fail("the run needs five partitions");
      return;
    end
    void'($value$plusargs("window=%d", window));
    watchdog_limit = 64'(window) + 64'd6_000_000;
    for (int p = 0; p <= light; p++) begin
      setup_partition(p, 8);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      import_key(p, keys[key_index(512, p % 2)], SLOTS_PER_PART * p, tag);
    end
    apb_write(REG_WEIGHT_BASE + 12'(4 * light), 4);
    wait_done(1_000_000, "imports");
    foreach (backlogged[i]) apb_write(REG_WEIGHT_BASE + 12'(4 * backlogged[i]), weights[i]);

    refill_stop = 1'b0;
    light_partition = light;
    fork
      keep_backlogged(backlogged, 24);
      begin
        repeat (300_000) @(posedge clk);
        share_on = 1'b1;
        start = longint'(cycle);
        while (longint'(cycle) - start < window) @(posedge clk);
        share_on = 1'b0;
        refill_stop = 1'b1;
      end
      begin
        while (!refill_stop) begin
          short_modexp(light, tag);
          while (tlm_pending(light) != 0) begin
            repeat (100) @(posedge clk);
            consume(light);
          end
          repeat ($urandom_range(20_000, 60_000)) @(posedge clk);
        end
      end
    join
    wait_done(3_000_000, "backlog after the window");
    light_partition = -1;
    for (int p = 0; p <= light; p++) begin
      logic [31:0] status;
      logic [31:0] head;
      page_read(p, PG_STATUS, status);
      page_read(p, PG_SQ_HEAD, head);
      $display("perf-fair: partition %0d: %0d dispatches, %0d records, STATUS %08h, SQ_HEAD %0d",
               p, dispatches[p], records_seen[p], status, head);
    end

    $display("perf-fair: %0d cycles measured from cycle %0d", window, start);
    if (!shares_within(backlogged, weights, "perf-fair"))
      fail("a share is more than 5% from its weight's share");
    else pass_check();
    $display("perf-fair: %0d light-load jobs, worst dispatch %0d cycles inside the bound",
             light_jobs, -light_worst);
    if (light_jobs < 10) fail($sformatf("only %0d light-load jobs", light_jobs));
  endtask

  // FAIRNESS WITH MILLER-RABIN ROUNDS
  // The mix of perf-fair on the two-core build, with a private 512-bit Miller-Rabin round, the
  // smallest round the RSA sizes allow, in place of each 2,048-bit job. Partitions 0 to 3 stay
  // backlogged with weights 1, 2, 4 and 8 over the same window.
  task automatic test_fair_rounds();
    int tag;
    int backlogged[$] = '{0, 1, 2, 3};
    int weights[$] = '{1, 2, 4, 8};
    longint window = 3_000_000;
    longint start;
    load_fixtures();
    if (keys.size() == 0) return;
    if (NP < 4) begin
      fail("the run needs four partitions");
      return;
    end
    void'($value$plusargs("window=%d", window));
    watchdog_limit = 64'(window) + 64'd6_000_000;
    for (int p = 0; p < 4; p++) begin
      setup_partition(p, 8);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      import_key(p, keys[key_index(512, p % 2)], SLOTS_PER_PART * p, tag);
    end
    wait_done(1_000_000, "imports");
    foreach (backlogged[i]) apb_write(REG_WEIGHT_BASE + 12'(4 * backlogged[i]), weights[i]);

    mix_rounds = 1'b1;
    refill_stop = 1'b0;
    fork
      keep_backlogged(backlogged, 24);
      begin
        repeat (300_000) @(posedge clk);
        share_on = 1'b1;
        start = longint'(cycle);
        while (longint'(cycle) - start < window) @(posedge clk);
        share_on = 1'b0;
        refill_stop = 1'b1;
      end
    join
    wait_done(3_000_000, "backlog after the window");
    for (int p = 0; p < 4; p++)
      $display("fair-rounds: partition %0d: %0d dispatches, %0d records", p, dispatches[p],
               records_seen[p]);

    $display("fair-rounds: %0d cycles measured from cycle %0d", window, start);
    if (!shares_within(backlogged, weights, "fair-rounds"))
      fail("a share is more than 5% from its weight's share");
    else pass_check();
  endtask

  // FLOODING TENANT
  // The same victim jobs run alone and then beside a partition that floods the engine. The
  // victim's records and results must be identical, and its share of the cores beside the flood
  // must be within 5% of its weight's share.
  typedef struct {
    host_word_t word0;
    host_word_t word1;
    host_word_t result[32];
  } victim_record_t;

  victim_record_t victim_alone[int];

  // After a global reset the victim's descriptors are still in its ring and its operands in
  // memory. They are fetched again from entry first on, with the result buffers refilled.
  task automatic replay_victim(int victim, int first, int count);
    for (int i = first; i < first + count; i++)
      void'(tlm_submit(victim, longint'(sq_base[victim] + 40'(64 * i))));
    sq_tail[victim] = first + count;
    doorbell(victim);
  endtask

  function automatic void refill_results(int victim);
    foreach (job_dst[key]) begin
      if (int'(key[39:32]) != victim) continue;
      for (int i = 0; i < job_dst_words[key]; i++)
        host_write(job_dst[key] + 40'(8 * i), dst_fill | 64'(i));
    end
  endfunction

  function automatic void keep_victim_records(int victim, ref victim_record_t kept[int]);
    kept.delete();
    foreach (job_dst[key]) begin
      if (int'(key[39:32]) != victim) continue;
      begin
        int tag = int'(key[31:0]);
        victim_record_t record;
        record.word0 = victim_words0[tag];
        record.word1 = victim_words1[tag];
        for (int i = 0; i < 32; i++)
          record.result[i] = i < job_dst_words[key] ? mem_read(job_dst[key] + 40'(8 * i)) : '0;
        kept[tag] = record;
      end
    end
  endfunction

  task automatic test_flood();
    int tag;
    int victim = 0;
    int flooder = 1;
    int jobs = 48;
    int pair[$] = '{0, 1};
    int flooders[$] = '{1};
    int equal[$] = '{1, 1};
    victim_record_t beside[int];
    load_fixtures();
    if (keys.size() == 0) return;
    if (keys[key_index(2048, 0)].bits != 2048) begin
      fail("no 2,048-bit key in the fixtures (made with --perf)");
      return;
    end
    watchdog_limit = 64'd20_000_000;
    flood_victim = victim;

    // alone
    setup_partition(victim, 8);
    assign_slots(victim, 0, SLOTS_PER_PART);
    import_key(victim, keys[key_index(512, 0)], 0, tag);
    wait_done(1_000_000, "victim import");
    mix_step[victim] = 0;
    for (int i = 0; i < jobs; i++) queue_mix_job(victim, 0);
    doorbell(victim);
    wait_done(6_000_000, "victim alone");
    keep_victim_records(victim, victim_alone);

    // global reset, then the same jobs beside the flood
    apply_reset(8);
    tlm_init(NP, CFG.num_cores, CFG.num_pe, CFG.max_operand_bits);
    tlm_set_import_computes_n(int'(import_computes_n));
    observe_clear();
    error_ranges.delete();
    for (int p = 0; p < int'(NP); p++) begin
      part_active[p] = 1'b0;
      cq_enabled[p] = 1'b0;
      next_tag[p] = 0;
    end
    victim_words0.delete();
    victim_words1.delete();
    @(posedge clk);
    setup_partition(victim, 8);
    setup_partition(flooder, 8);
    assign_slots(victim, 0, SLOTS_PER_PART);
    assign_slots(flooder, SLOTS_PER_PART, SLOTS_PER_PART);
    refill_results(victim);
    replay_victim(victim, 0, 1);
    import_key(flooder, keys[key_index(512, 1)], SLOTS_PER_PART, tag);
    wait_done(1_000_000, "imports beside the flood");

    refill_stop = 1'b0;
    fork
      keep_backlogged(flooders, 40);
      begin
        repeat (50_000) @(posedge clk);
        replay_victim(victim, 1, jobs);
        share_on = 1'b1;
        while (fetched[victim] < jobs + 1) begin
          repeat (200) @(posedge clk);
          consume(victim);
        end
        share_on = 1'b0;
        refill_stop = 1'b1;
      end
    join
    wait_done(6_000_000, "victim beside the flood");
    keep_victim_records(victim, beside);

    foreach (victim_alone[tag]) begin
      if (!beside.exists(tag)) fail($sformatf("victim tag %08h missing beside the flood", tag));
      else if (beside[tag] != victim_alone[tag])
        fail($sformatf("victim tag %08h: record %016h %016h beside the flood, %016h %016h alone",
                       tag, beside[tag].word0, beside[tag].word1, victim_alone[tag].word0,
                       victim_alone[tag].word1));
      else pass_check();
    end
    if (beside.size() != victim_alone.size())
      fail($sformatf("%0d victim records beside the flood, %0d alone", beside.size(),
                     victim_alone.size()));
    if (!shares_within(pair, equal, "flood")) fail("the victim's share is more than 5% off");
    else pass_check();
  endtask
