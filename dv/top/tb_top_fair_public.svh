  // FAIRNESS WITH SHORT PUBLIC JOBS
  // Partitions 0 to 3 stay backlogged at weights 1, 2, 4 and 8 with RSA-512 exponentiations on
  // random odd moduli of full length. Partition 3 runs only exponents of 2 to 11 bits, whose
  // refund at completion is close to half of their charge at dispatch. The shares are taken from
  // BUSY_LO and BUSY_HI, read at both ends of the window.
  import "DPI-C" function longint unsigned cost_modexp_charged(int n, int exp_bits);

  localparam int PUBLIC_REFILL_BELOW = 12;  // unfetched descriptors
  localparam int PUBLIC_REFILL_TO = 16;
  localparam int PUBLIC_MIN_UNFETCHED = 5;
  localparam int PUBLIC_CONSUME_LIMIT = 100;  // cycles from record to CQ_HEAD
  localparam int PUBLIC_SHORT_PART = 3;

  bit     public_on;
  int     public_queued[NP];
  int     public_rung[NP];
  int     public_consumed[NP];
  int     public_least_unfetched[NP];
  longint public_arrivals[NP][$];
  int     public_seen[NP];
  longint public_oldest_record;
  longint public_charge_min;
  longint public_charge_max;
  longint public_refund_min;
  int     public_long_jobs[NP];

  task automatic queue_public_job(int p);
    int tag;
    int exp_bits;
    wide_t modulus = random_bits(512);
    wide_t exponent;
    modulus[511] = 1'b1;
    modulus[0] = 1'b1;
    if (p == PUBLIC_SHORT_PART) begin
      exp_bits = $urandom_range(2, 11);
    end else if ($urandom_range(0, 99) < 70) begin
      exp_bits = $urandom_range(2, 41);
    end else begin
      exp_bits = $urandom_range(60, 159);
      public_long_jobs[p]++;
    end
    exponent = random_bits(exp_bits);
    exponent[exp_bits-1] = 1'b1;
    modexp(p, 512, random_below(modulus, 512), exponent, exp_bits, modulus, tag, 1'b0);
    public_queued[p]++;

    if (p == PUBLIC_SHORT_PART) begin
      longint charge = longint'(cost_modexp_charged(512, exp_bits));
      longint refund = charge - longint'(tlm_expected_charge(p, tag));
      if (charge < public_charge_min) public_charge_min = charge;
      if (charge > public_charge_max) public_charge_max = charge;
      if (refund < public_refund_min) public_refund_min = refund;
    end
  endtask

  // The tail is taken before the write, so every record up to it is consumed once it returns.
  task automatic consume_public(int p);
    int seen = records_seen[p];
    consume(p);
    public_consumed[p] = seen;
  endtask

  task automatic keep_public_backlogged(int parts[$]);
    while (!refill_stop) begin
      foreach (parts[i]) begin
        int p = parts[i];
        consume_public(p);
        if (public_queued[p] - fetched[p] < PUBLIC_REFILL_BELOW) begin
          while (public_queued[p] - fetched[p] < PUBLIC_REFILL_TO) queue_public_job(p);
          doorbell(p);
          public_rung[p] = public_queued[p];
        end
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // STIMULUS MONITOR
  // Every backlogged partition keeps five rung descriptors unfetched, and no record waits more
  // than 100 cycles for CQ_HEAD.
  always @(posedge clk) begin
    if (rst_n && public_on) begin
      for (int p = 0; p <= PUBLIC_SHORT_PART; p++) begin
        while (public_seen[p] < records_seen[p]) begin
          public_arrivals[p].push_back(longint'(cycle));
          public_seen[p]++;
        end
        while (public_arrivals[p].size() > public_seen[p] - public_consumed[p])
          void'(public_arrivals[p].pop_front());
        if (public_arrivals[p].size() > 0 &&
            longint'(cycle) - public_arrivals[p][0] > public_oldest_record)
          public_oldest_record = longint'(cycle) - public_arrivals[p][0];
        if (public_rung[p] - fetched[p] < public_least_unfetched[p])
          public_least_unfetched[p] = public_rung[p] - fetched[p];
      end
    end
  end

  // BUSY AT THE WINDOW ENDS
  // The probe count is kept beside each read, for a check of the register against the cores.
  longint public_busy_first[NP];
  longint public_busy_last[NP];
  longint public_probe_first[NP];
  longint public_probe_last[NP];

  task automatic read_busy_all(int parts[$], ref longint busy[NP], ref longint probe[NP]);
    foreach (parts[i]) begin
      probe[parts[i]] = share_cycles[parts[i]];
      read_counter(parts[i], 0, busy[parts[i]]);
    end
  endtask

  task automatic test_fair_public(string name);
    int backlogged[$] = '{0, 1, 2, 3};
    int weights[$] = '{1, 2, 4, 8};
    longint window_start = 100_000;
    longint window = 3_000_000;
    longint busy_cycles[NP];
    longint tolerance = 4 * longint'(CFG.num_cores);
    logic [31:0] base_quantum;
    if (NP < 4) begin
      fail("the run needs four partitions");
      return;
    end
    void'($value$plusargs("window=%d", window));
    watchdog_limit = 64'(window_start + window) + 64'd3_000_000;

    // Read data starts 2 to 12 cycles after its address is taken, behind the bursts ahead of it.
    latency_max = 11;
    valid_percent = 100;

    // partitions
    apb_read(REG_BASE_QUANTUM, base_quantum);
    if (base_quantum != 32'd4096) fail($sformatf("BASE_QUANTUM %0d after reset", base_quantum));
    foreach (backlogged[i]) apb_write(REG_WEIGHT_BASE + 12'(4 * backlogged[i]), weights[i]);
    foreach (backlogged[i]) begin
      int p = backlogged[i];
      setup_partition(p, 8);
      public_queued[p] = 0;
      public_rung[p] = 0;
      public_consumed[p] = 0;
      public_seen[p] = 0;
      public_least_unfetched[p] = PUBLIC_REFILL_TO;
      public_long_jobs[p] = 0;
      public_arrivals[p].delete();
    end
    public_oldest_record = 0;
    public_charge_min = 64'h7FFF_FFFF_FFFF_FFFF;
    public_charge_max = 0;
    public_refund_min = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (backlogged[i]) begin
      int p = backlogged[i];
      while (public_queued[p] < PUBLIC_REFILL_TO) queue_public_job(p);
    end
    foreach (backlogged[i]) begin
      doorbell(backlogged[i]);
      public_rung[backlogged[i]] = public_queued[backlogged[i]];
    end
    if (longint'(cycle) >= window_start)
      fail($sformatf("set-up ran to cycle %0d, past the window's start", cycle));

    // backlog and window
    refill_stop = 1'b0;
    public_on = 1'b1;
    fork
      keep_public_backlogged(backlogged);
      begin
        while (longint'(cycle) < window_start) @(posedge clk);
        share_on = 1'b1;
        read_busy_all(backlogged, public_busy_first, public_probe_first);
        while (longint'(cycle) < window_start + window) @(posedge clk);
        read_busy_all(backlogged, public_busy_last, public_probe_last);
        share_on = 1'b0;
        refill_stop = 1'b1;
      end
    join
    public_on = 1'b0;
    wait_done(2_000_000, "backlog after the window");

    // stimulus
    foreach (backlogged[i]) begin
      int p = backlogged[i];
      $display("%s: partition %0d: %0d jobs queued, %0d with 60 to 159 exponent bits, %0d dispatches, %0d records, at least %0d unfetched",
               name, p, public_queued[p], public_long_jobs[p], dispatches[p], records_seen[p],
               public_least_unfetched[p]);
      if (public_least_unfetched[p] < PUBLIC_MIN_UNFETCHED)
        fail($sformatf("partition %0d: %0d descriptors unfetched, below %0d", p,
                       public_least_unfetched[p], PUBLIC_MIN_UNFETCHED));
    end
    $display("%s: partition %0d charged %0d to %0d at dispatch, refunds of at least %0d", name,
             PUBLIC_SHORT_PART, public_charge_min, public_charge_max, public_refund_min);
    $display("%s: records consumed within %0d cycles", name, public_oldest_record);
    if (public_oldest_record > PUBLIC_CONSUME_LIMIT)
      fail($sformatf("a record waited %0d cycles for CQ_HEAD", public_oldest_record));
    if (public_charge_min < 5099 || public_charge_max > 6331 || public_refund_min < 2239)
      fail("partition 3's charges are outside 5,099 to 6,331 or refund less than 2,239");

    // BUSY against the cores
    foreach (backlogged[i]) begin
      int p = backlogged[i];
      longint probe = public_probe_last[p] - public_probe_first[p];
      busy_cycles[p] = public_busy_last[p] - public_busy_first[p];
      if (busy_cycles[p] - probe > tolerance || probe - busy_cycles[p] > tolerance)
        fail($sformatf("partition %0d: BUSY rose by %0d over the window, the cores held %0d", p,
                       busy_cycles[p], probe));
      else pass_check();
    end

    // shares
    $display("%s: BUSY read at cycles %0d and %0d", name, window_start, window_start + window);
    if (!cycles_within(backlogged, weights, busy_cycles, name))
      fail("a share is more than 5% from its weight's share");
    else pass_check();
  endtask
