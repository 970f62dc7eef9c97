  // FAIRNESS WITH PRIVATE JOBS
  // Partitions 0 to 3 stay backlogged at weights 1, 2, 4 and 8 on perf-fair's mix, with one
  // private job of a single kind after every six jobs of the mix. Each kind runs as a test of its
  // own, because an RSA-2048 signature (513,577 core-cycles) or a P-256 signature (890,124) alone
  // outweighs the six other jobs of its cycle several times over.
  typedef enum int {
    PRIVATE_RSA2048,
    PRIVATE_P256,
    PRIVATE_ROUND
  } private_kind_e;

  localparam int PRIVATE_EVERY = 7;
  localparam int RSA2048_SLOT = 16;  // after the RSA-512 record of 14 slots
  localparam int P256_SLOT = 48;  // after the RSA-2048 record of 31 slots

  private_kind_e private_kind;
  int private_step[NP];

  task automatic queue_private_mix_job(int p);
    int tag;
    int which = private_step[p] / PRIVATE_EVERY;
    key_fixture_t large_key = keys[key_index(2048, p % 2)];
    if (private_step[p] % PRIVATE_EVERY != PRIVATE_EVERY - 1) begin
      queue_mix_job(p, SLOTS_PER_PART * p);
    end else begin
      case (private_kind)
        PRIVATE_RSA2048:
        crt_sign(p, 2048, SLOTS_PER_PART * p + RSA2048_SLOT, random_below(large_key.modulus, 2048),
                 tag, 0);
        PRIVATE_P256: begin
          tag = ecc_sign(p, CURVE_P256, SLOTS_PER_PART * p + P256_SLOT,
                         ecc_hash(CURVE_P256, which));
          cover_stall(p, tag);
        end
        default: mr_round(p, prime_case(512, which), 1'b0, tag, 0);
      endcase
    end
    private_step[p]++;
  endtask

  // ECC results are checked once their record is in, while the heap still holds them.
  function automatic void ecc_check_recorded();
    ecc_job_t open[$];
    ecc_job_t recorded[$];
    foreach (ecc_jobs[j]) begin
      bit [39:0] key = {8'(ecc_jobs[j].part), 32'(ecc_jobs[j].tag)};
      if (record_status_of.exists(key)) recorded.push_back(ecc_jobs[j]);
      else open.push_back(ecc_jobs[j]);
    end
    ecc_jobs = recorded;
    ecc_check_results();
    ecc_jobs = open;
  endfunction

  task automatic keep_private_backlogged(int parts[$], int depth);
    while (!refill_stop) begin
      foreach (parts[i]) begin
        int p = parts[i];
        consume(p);
        if (tlm_pending(p) < depth) begin
          while (tlm_pending(p) < depth) queue_private_mix_job(p);
          doorbell(p);
        end
      end
      ecc_check_recorded();
      repeat (500) @(posedge clk);
    end
  endtask

  task automatic test_fair_private(private_kind_e kind, string name);
    int tag;
    int backlogged[$] = '{0, 1, 2, 3};
    int weights[$] = '{1, 2, 4, 8};
    longint window = 3_000_000;
    longint start;
    load_fixtures();
    if (keys.size() == 0) return;
    if (keys[key_index(2048, 0)].bits != 2048) begin
      fail("no 2,048-bit key in the fixtures (made with --perf)");
      return;
    end
    if (kind == PRIVATE_P256) begin
      load_ecc_fixtures();
      tlm_ecc_enable(1);
    end
    void'($value$plusargs("window=%d", window));
    watchdog_limit = 64'(window) + 64'd40_000_000;
    stall_limit = 2_000_000;
    private_kind = kind;

    // keys
    for (int p = 0; p < 4; p++) begin
      setup_partition(p, 8);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      private_step[p] = 0;
      mix_step[p] = 0;
      import_key(p, keys[key_index(512, p % 2)], SLOTS_PER_PART * p, tag);
      if (kind == PRIVATE_RSA2048)
        import_key(p, keys[key_index(2048, p % 2)], SLOTS_PER_PART * p + RSA2048_SLOT, tag);
      if (kind == PRIVATE_P256) begin
        void'(ecc_import(p, CURVE_P256, SLOTS_PER_PART * p + P256_SLOT, ecc_key(CURVE_P256, p).d));
        doorbell(p);
      end
    end
    wait_done(8_000_000, "imports");
    ecc_check_results();
    foreach (backlogged[i]) apb_write(REG_WEIGHT_BASE + 12'(4 * backlogged[i]), weights[i]);

    // backlog and window
    mix_rounds = 1'b0;
    refill_stop = 1'b0;
    fork
      keep_private_backlogged(backlogged, 24);
      begin
        repeat (300_000) @(posedge clk);
        share_on = 1'b1;
        start = longint'(cycle);
        while (longint'(cycle) - start < window) @(posedge clk);
        share_on = 1'b0;
        refill_stop = 1'b1;
      end
    join
    wait_done(30_000_000, "backlog after the window");
    ecc_check_results();

    // shares
    for (int p = 0; p < 4; p++)
      $display("%s: partition %0d: %0d jobs queued, %0d private, %0d dispatches, %0d records",
               name, p, private_step[p], private_step[p] / PRIVATE_EVERY, dispatches[p],
               records_seen[p]);
    $display("%s: %0d cycles measured from cycle %0d", name, window, start);
    if (!shares_within(backlogged, weights, name))
      fail("a share is more than 5% from its weight's share");
    else pass_check();
  endtask
