  // PARTITION RESET AROUND THE BLINDING-PAIR WRITE-BACK
  // Each half of a signature writes its blinding pair back to the key record early in its run. The
  // partition is reset at a list of offsets after the dispatch of one half, and a signature with
  // the same key after every reset must complete with OK and raise no alarm. Every reset is placed
  // against the pair write-back that the half's core requests from the key store.
  int     pair_partition = -1;
  longint pair_dispatch[2];  // last dispatch of the watched partition, by half
  int     pair_core[2];  // core of that dispatch
  int     pair_slot;  // header slot of the watched record
  int     pair_bits;

  typedef struct {
    longint first;  // first and last write request, -1 before any
    longint last;
    int     words;
  } pair_write_t;

  typedef struct {
    bit     seen;
    longint start;  // first r^e R request, from the dispatch
    longint finish;  // last r^-1 R request, from the dispatch
    int     words;
  } pair_window_t;

  typedef enum {PAIR_BEFORE, PAIR_AT_START, PAIR_INSIDE, PAIR_AT_END, PAIR_AFTER} pair_place_e;

  int           pair_core_half[CFG.num_cores];  // half of the watched partition a core runs, or -1
  pair_write_t  pair_write[2][2];  // by half, then r^e R and r^-1 R
  pair_window_t pair_window[2][CFG.num_cores];  // of a half that ran to its end, by half and core

  always @(posedge clk) begin
    if (rst_n && pair_partition >= 0 && u_dut.dispatch_valid != '0 &&
        int'(u_dut.dispatch.job.part) == pair_partition && u_dut.dispatch.half != HALF_NONE)
      pair_dispatch[u_dut.dispatch.half == HALF_SECOND] = longint'(cycle);
  end

  // Slot of field 0 (r^e R) or 1 (r^-1 R) of a half's pair
  function automatic int pair_field_slot(int half, int field);
    int half_slots = (pair_bits + 1023) / 1024;
    int full_slots = (pair_bits + 511) / 512;
    return pair_slot + 1 + 7 * half_slots + 2 * full_slots + (2 * half + field) * half_slots;
  endfunction

  function automatic void pair_dispatched(int c, dispatch_t info);
    int half = info.half == HALF_SECOND;
    pair_core_half[c] = -1;
    if (int'(info.job.part) != pair_partition || info.half == HALF_NONE) return;
    pair_core_half[c] = half;
    pair_core[half] = c;
    pair_write[half][0] = '{-1, -1, 0};
    pair_write[half][1] = '{-1, -1, 0};
  endfunction

  function automatic void pair_key_write(int c, int slot);
    for (int half = 0; half < 2; half++) begin
      for (int field = 0; field < 2; field++) begin
        if (slot != pair_field_slot(half, field)) continue;
        if (pair_core_half[c] != half) begin
          fail($sformatf("core %0d writes slot %0d of the %s half's pair, running half %0d", c,
                         slot, half ? "second" : "first", pair_core_half[c]));
          return;
        end
        if (pair_write[half][field].first < 0) pair_write[half][field].first = longint'(cycle);
        pair_write[half][field].last = longint'(cycle);
        pair_write[half][field].words++;
      end
    end
  endfunction

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_pair_write
    always @(posedge clk) begin
      if (!rst_n || pair_partition < 0) begin
        pair_core_half[c] = -1;
      end else begin
        if (u_dut.dispatch_valid[c]) pair_dispatched(c, u_dut.dispatch);
        if (u_dut.core_key_req[c].valid && u_dut.core_key_req[c].write &&
            int'(u_dut.core_key_req[c].part) == pair_partition)
          pair_key_write(c, int'(u_dut.core_key_req[c].slot));
      end
    end
  end

  // The pair as the last run of a half wrote it
  function automatic pair_window_t pair_written(int half);
    return '{pair_write[half][0].first >= 0,
             pair_write[half][0].first - pair_dispatch[half],
             pair_write[half][1].last - pair_dispatch[half], pair_write[half][0].words};
  endfunction

  // A half that ran to its end writes both values whole, at the same offsets every time it runs
  // on the same core. The offsets differ by a few cycles between cores, because each core has its
  // own key port phase.
  function automatic void pair_window_check(int half, string name);
    string which = half ? "second" : "first";
    int c = pair_core[half];
    pair_window_t window = pair_written(half);
    if (!window.seen || pair_write[half][1].first < 0 ||
        pair_write[half][0].words != pair_write[half][1].words) begin
      fail($sformatf("%s: %s half wrote %0d r^e R and %0d r^-1 R words", name, which,
                     pair_write[half][0].words, pair_write[half][1].words));
      return;
    end
    if (!pair_window[half][c].seen) begin
      pair_window[half][c] = window;
      $display("top: %s half on core %0d, r^e R at dispatch + %0d to %0d, r^-1 R at %0d to %0d",
               which, c, window.start, pair_write[half][0].last - pair_dispatch[half],
               pair_write[half][1].first - pair_dispatch[half], window.finish);
    end else if (window != pair_window[half][c]) begin
      fail({$sformatf("%s: %s half on core %0d wrote its pair at dispatch + %0d to %0d, ", name,
                      which, c, window.start, window.finish),
            $sformatf("%0d words, earlier at %0d to %0d, %0d words", window.words,
                      pair_window[half][c].start, pair_window[half][c].finish,
                      pair_window[half][c].words)});
    end else pass_check();
  endfunction

  // Window of a half on a core. A core that has not run the half to its end takes the latest
  // window seen on the others, so that a reset is never judged late against another core's phase.
  function automatic pair_window_t pair_reference(int half, int c);
    pair_window_t latest = '{1'b0, 0, 0, 0};
    if (pair_window[half][c].seen) return pair_window[half][c];
    for (int other = 0; other < int'(CFG.num_cores); other++)
      if (pair_window[half][other].seen &&
          (!latest.seen || pair_window[half][other].start > latest.start))
        latest = pair_window[half][other];
    return latest;
  endfunction

  function automatic pair_place_e pair_place(pair_window_t window, longint landed);
    if (landed < window.start) return PAIR_BEFORE;
    if (landed == window.start) return PAIR_AT_START;
    if (landed < window.finish) return PAIR_INSIDE;
    if (landed == window.finish) return PAIR_AT_END;
    return PAIR_AFTER;
  endfunction

  function automatic string pair_place_name(pair_place_e place);
    case (place)
      PAIR_BEFORE: return "before";
      PAIR_AT_START: return "on the first request of";
      PAIR_INSIDE: return "inside";
      PAIR_AT_END: return "on the last request of";
      default: return "after";
    endcase
  endfunction

  // Longest time from the reset to the end report of an aborted half. The sequencer stops within
  // one product of h words, or after both pair writes when the reset falls in the r^e R write,
  // then takes its end step and the scrub. The reset reaches the core's abort input a few cycles
  // after the register write, and since no figure is given for that path we allow 8 cycles.
  localparam int PAIR_ABORT_LATENCY = 8;

  function automatic longint pair_abort_bound(int bits);
    int half_words = bits / 64;
    int even_words = half_words + half_words % 2;
    longint product = longint'(tlm_product_cycles(half_words)) + 1;
    longint pair = 2 * (longint'(tlm_key_out_cycles(even_words)) + 1);
    return (product > pair ? product : pair) + 2 + longint'(tlm_scrub_cycles()) +
           PAIR_ABORT_LATENCY;
  endfunction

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
                           int slot, int half, int offset, output pair_place_e place);
    int tag;
    int other_tag;
    longint reset_at;
    longint landed;
    longint start;
    longint bound = pair_abort_bound(512);
    bit held[CFG.num_cores];
    logic [31:0] cause;
    pair_window_t written;
    pair_window_t reference;
    pair_window_t window;
    string name = $sformatf("reset at %s half dispatch + %0d", half ? "second" : "first", offset);

    place = PAIR_BEFORE;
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
    for (int c = 0; c < int'(CFG.num_cores); c++)
      held[c] = core_busy[c] && int'(core_job_key[c][7:5]) == target;
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    if (landed != longint'(offset))
      fail($sformatf("%s: the reset was written at dispatch + %0d", name, landed));

    // the halves stop at their next product boundary
    start = longint'(cycle);
    while (pair_holds_core(target) && longint'(cycle) - start < 100_000) @(posedge clk);
    for (int c = 0; c < int'(CFG.num_cores); c++) begin
      if (abort_cycle[c] >= reset_at && abort_cycle[c] - reset_at > bound)
        fail($sformatf("%s: core %0d ended its aborted half %0d cycles after the reset, over %0d",
                       name, c, abort_cycle[c] - reset_at, bound));
      else if (held[c] && abort_cycle[c] < reset_at)
        fail($sformatf("%s: core %0d reported no aborted end", name, c));
      else if (held[c]) begin
        $display("top: %s, core %0d ended %0d cycles after the reset, bound %0d", name, c,
                 abort_cycle[c] - reset_at, bound);
        pass_check();
      end
    end

    // where the reset fell against the pair write-back
    written = pair_written(half);
    reference = pair_reference(half, pair_core[half]);
    window = written.seen ? written : reference;
    place = pair_place(window, landed);
    $display("top: %s, written at dispatch + %0d, %s the pair write-back at %0d to %0d%s", name,
             landed, pair_place_name(place), window.start, window.finish,
             $sformatf(" (%s), %0d and %0d words written",
                       written.seen ? "this run" : "an earlier run", pair_write[half][0].words,
                       pair_write[half][1].words));
    if (pair_write[half][0].words != pair_write[half][1].words ||
        !(pair_write[half][0].words inside {0, reference.words}))
      fail($sformatf("%s: the aborted half wrote %0d r^e R and %0d r^-1 R words", name,
                     pair_write[half][0].words, pair_write[half][1].words));
    else if (written.seen && pair_window[half][pair_core[half]].seen &&
             (written.start != reference.start || written.finish != reference.finish))
      fail($sformatf("%s: the aborted half wrote its pair at dispatch + %0d to %0d on core %0d",
                     name, written.start, written.finish, pair_core[half]));
    else if (!written.seen && landed > reference.start)
      fail($sformatf("%s: the reset came after the write-back started, and the half wrote nothing",
                     name));
    else pass_check();

    pair_wait_reset_done(target);
    wait_done(1_000_000, {name, ": the other partition's signature"});

    // the same key again
    next_tag[target] += 256;
    setup_partition(target, 4);
    pair_dispatch[0] = -1;
    pair_dispatch[1] = -1;
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    wait_done(400_000, {name, ": signature after the reset"});
    if (!record_status_of.exists({8'(target), tag}) || record_status_of[{8'(target), tag}] != 0)
      fail($sformatf("%s: the signature after the reset completed with %02h", name,
                     record_status_of.exists({8'(target), tag}) ?
                     record_status_of[{8'(target), tag}] : -1));
    else pass_check();
    for (int h = 0; h < 2; h++) pair_window_check(h, {name, ": signature after the reset"});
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
    int placed[2][5];  // by half and place
    pair_place_e place;
    key_fixture_t key;
    key_fixture_t other_key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    other_key = keys[key_index(512, 1)];
    if (full_sweep) begin
      for (int offset = 280; offset <= 380; offset += 2) offsets.push_back(offset);
      watchdog_limit = 2 * 250_000 * offsets.size() + 2_000_000;
    end else offsets = '{290, 304, 316, 328, 350, 380};

    // both keys, then one signature of each
    setup_partition(other, 4);
    setup_partition(target, 4);
    assign_slots(other, 0, SLOTS_PER_PART);
    assign_slots(target, slot, SLOTS_PER_PART);
    import_key(other, other_key, 0, tag);
    import_key(target, key, slot, tag);
    wait_done(2_000_000, "imports");
    pair_partition = target;
    pair_slot = slot;
    pair_bits = 512;
    foreach (pair_window[half, c]) pair_window[half][c].seen = 1'b0;
    crt_sign(target, 512, slot, random_below(key.modulus, 512), tag);
    crt_sign(other, 512, 0, random_below(other_key.modulus, 512), tag);
    wait_done(400_000, "signatures before the resets");
    for (int half = 0; half < 2; half++) pair_window_check(half, "signature before the resets");
    if (!pair_reference(0, 0).seen || !pair_reference(1, 0).seen) begin
      pair_partition = -1;
      return;
    end

    for (int half = 0; half < 2; half++)
      foreach (offsets[i]) begin
        pair_case(target, other, key, other_key, slot, half, offsets[i], place);
        placed[half][int'(place)]++;
      end
    pair_partition = -1;

    // every half reset before, inside and after its write-back
    for (int half = 0; half < 2; half++) begin
      string which = half ? "second" : "first";
      int count_before = placed[half][int'(PAIR_BEFORE)];
      int count_inside = placed[half][int'(PAIR_INSIDE)];
      int count_after = placed[half][int'(PAIR_AFTER)];
      $display("top: %s half, %0d resets before its pair write-back, %0d inside, %0d after%s",
               which, count_before, count_inside, count_after,
               $sformatf(", %0d on its ends",
                         placed[half][int'(PAIR_AT_START)] + placed[half][int'(PAIR_AT_END)]));
      if (count_inside == 0)
        fail($sformatf("no reset fell inside the %s half's pair write-back", which));
      else if (count_before == 0 || count_after == 0)
        fail($sformatf("no reset fell before or after the %s half's pair write-back", which));
      else pass_check();
    end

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
