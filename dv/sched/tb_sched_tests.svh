// Scenarios of tb_sched on the default build, included inside the module.

// SERVICE ORDER
// One free core at a time is contested: a newly backlogged partition goes before a pending
// second half, which goes before a round-robin partition in credit, even from a partition in debt.
task automatic test_order();
  int errors_at_start = errors;
  int crt_id;
  int filler_id[3];
  int rr_id[2];
  int fresh_id;
  int expected[$];
  reset_all();
  base_quantum <= cost_t'(100000);
  repeat (20) @(posedge clk);
  submit(0, OP_RSA_CRT_SIGN, 800, 1'b0, 3, crt_id);
  wait_dispatches(0, crt_id, 1);
  submit(2, OP_RSA_MODEXP, 1000, 1'b0, 0, filler_id[0]);
  submit(3, OP_RSA_MODEXP, 1500, 1'b0, 0, filler_id[1]);
  submit(4, OP_RSA_MODEXP, 2000, 1'b0, 0, filler_id[2]);
  submit(1, OP_RSA_MODEXP, 800, 1'b0, 0, rr_id[0]);
  submit(1, OP_RSA_MODEXP, 300, 1'b0, 0, rr_id[1]);
  wait_dispatches(0, crt_id, 2);
  submit(5, OP_RSA_MODEXP, 300, 1'b0, 0, fresh_id);
  wait_idle();
  // the first five are the CRT first half and the fillers, in arrival and ring order
  expected = '{0 * 100 + crt_id * 2 + 1, 5 * 100 + fresh_id * 2, 1 * 100 + rr_id[1] * 2};
  if (dispatch_order.size() != 8 || dispatch_order[5:7] != expected) begin
    fail($sformatf("dispatch order %p ends other than %p", dispatch_order, expected));
  end
  check_charges("order");
  finish_test("order", errors_at_start);
endtask

// CRT HALVES ON TWO CORES
task automatic test_crt_basic();
  int errors_at_start = errors;
  int id;
  reset_all();
  for (int round = 0; round < 3; round++) begin
    for (int part = 0; part < 3; part++) begin
      submit(part, OP_RSA_CRT_SIGN, 400 + 100 * part + 37 * round, 1'b0, part * 16 + round, id);
    end
  end
  submit(3, OP_RSA_MODEXP, 700, 1'b1, 0, id);
  submit(3, OP_RSA_MR_ROUND, 500, 1'b1, 0, id);
  wait_idle();
  check_entries("crt_basic");
  check_charges("crt_basic");
  finish_test("crt_basic", errors_at_start);
endtask

// SECOND HALF WAITS FOR ANOTHER CORE
task automatic test_second_waits();
  int errors_at_start = errors;
  int long_id[3];
  int crt_id;
  longint unsigned first_free;
  reset_all();
  for (int part = 1; part <= 3; part++) begin
    submit(part, OP_RSA_MODEXP, 3000 + 50 * part, 1'b0, 0, long_id[part-1]);
  end
  repeat (12) @(posedge clk);
  submit(0, OP_RSA_CRT_SIGN, 1600, 1'b0, 5, crt_id);
  wait_dispatches(0, crt_id, 1);
  // the only free core is the first half's own, so the second half must wait for a long job
  wait_dispatches(0, crt_id, 2);
  first_free = job_start_at[1][long_id[0]] + longint'(job_length[1][long_id[0]][0]);
  if (cycle < first_free) begin
    fail($sformatf(
         "second half started at %0d, errors_at_start any other core was free (%0d)",
         cycle,
         first_free
         ));
  end
  if (cycle > first_free + 3 * FRAME_LEN) begin
    fail($sformatf("second half started at %0d, core free since %0d", cycle, first_free));
  end
  wait_idle();
  check_entries("second_waits");
  check_charges("second_waits");
  finish_test("second_waits", errors_at_start);
endtask

// ENTROPY FAILURE BETWEEN THE HALVES
task automatic test_entropy_between();
  int errors_at_start = errors;
  int long_id[3];
  int crt_id;
  int later_id;
  reset_all();
  for (int part = 1; part <= 3; part++) begin
    submit(part, OP_RSA_MODEXP, 2500, 1'b0, 0, long_id[part-1]);
  end
  repeat (12) @(posedge clk);
  submit(0, OP_RSA_CRT_SIGN, 1200, 1'b0, 7, crt_id);
  wait_dispatches(0, crt_id, 1);
  repeat (20) @(posedge clk);
  entropy_fail <= 1'b1;
  job_cancelled[0][crt_id] = 1'b1;
  // a CRT job that never starts, and a plain job that needs no entropy
  submit(4, OP_RSA_CRT_SIGN, 900, 1'b0, 9, later_id);
  job_cancelled[4][later_id] = 1'b1;
  submit(5, OP_RSA_MODEXP, 300, 1'b0, 0, later_id);
  wait_idle();
  if (job_dispatches[0][crt_id] != 1) begin
    fail("second half dispatched after the entropy failure");
  end
  if (job_used[0][crt_id] != longint'(job_length[0][crt_id][0])) begin
    fail("CRT job charged other than its first half");
  end
  entropy_fail <= 1'b0;
  check_entries("entropy_between");
  check_charges("entropy_between");
  finish_test("entropy_between", errors_at_start);
endtask

// PARTITION RESET WHILE BOTH HALVES RUN
task automatic test_reset_crt();
  int errors_at_start = errors;
  int crt_id;
  int other_id[2];
  int queued_id[2];
  int after_id;
  int unsigned waited;
  reset_all();
  submit(2, OP_RSA_CRT_SIGN, 6000, 1'b0, 11, crt_id);
  submit(3, OP_RSA_MODEXP, 2000, 1'b0, 0, other_id[0]);
  submit(3, OP_RSA_CRT_SIGN, 3000, 1'b0, 12, other_id[1]);
  wait_dispatches(2, crt_id, 2);
  submit(2, OP_RSA_MODEXP, 800, 1'b0, 0, queued_id[0]);
  submit(2, OP_RSA_CRT_SIGN, 800, 1'b0, 11, queued_id[1]);
  repeat (100) @(posedge clk);
  part_reset[2] <= 1'b1;
  for (int id = 0; id < IDS; id++) begin
    if (job_state[2][id] == JOB_WAITING) begin
      job_reset[2][id] = 1'b1;
    end
  end
  @(posedge clk);
  waited = 0;
  while (!part_idle[2] && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (!part_idle[2]) begin
    fail("partition 2 not idle 1000 cycles after its reset");
  end
  if (job_ho_frees[2][crt_id] != 1) begin
    fail($sformatf("reset CRT job freed its entry %0d times", job_ho_frees[2][crt_id]));
  end
  for (int core = 0; core < NC; core++) begin
    if (cores[core].busy && cores[core].job.part == 2) begin
      fail($sformatf("core %0d still runs partition 2 after its reset", core));
    end
  end
  part_reset[2] <= 1'b0;
  for (int id = 0; id < IDS; id++) begin
    if (job_reset[2][id]) begin
      job_state[2][id] = JOB_FREE;
      job_reset[2][id] = 1'b0;
      outstanding[2]--;
    end
  end
  @(posedge clk);
  // the same key runs again, so the reset released its locks
  submit(2, OP_RSA_CRT_SIGN, 900, 1'b0, 11, after_id);
  wait_idle();
  if (job_state[2][after_id] != JOB_DONE) begin
    fail("CRT job on the reset partition's key did not complete");
  end
  check_charges("reset_crt");
  finish_test("reset_crt", errors_at_start);
endtask

// SECOND HALF CANCELLED WHILE IT WAITS
// Three long jobs leave one core free, so each second half waits for another core. A first half
// that fails cancels its second half, and so does a partition reset during the first half.
task automatic test_second_cancelled();
  int errors_at_start = errors;
  int long_id[3];
  int fault_id;
  int reset_id;
  int unsigned waited = 0;
  reset_all();
  for (int part = 1; part <= 3; part++) begin
    submit(part, OP_RSA_MODEXP, 3000, 1'b0, 0, long_id[part-1]);
  end
  repeat (12) @(posedge clk);

  // first half fails
  submit(0, OP_RSA_CRT_SIGN, 1200, 1'b0, 5, fault_id);
  job_fault[0][fault_id][0] = ST_FAULT;
  while (job_state[0][fault_id] == JOB_WAITING && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (job_state[0][fault_id] != JOB_DONE || job_dispatches[0][fault_id] != 1) begin
    fail($sformatf("failed first half: state %0d after %0d dispatches", job_state[0][fault_id],
                   job_dispatches[0][fault_id]));
  end

  // partition reset during the first half
  submit(4, OP_RSA_CRT_SIGN, 1600, 1'b0, 6, reset_id);
  wait_dispatches(4, reset_id, 1);
  repeat (50) @(posedge clk);
  part_reset[4] <= 1'b1;
  job_reset[4][reset_id] = 1'b1;
  @(posedge clk);
  waited = 0;
  while (!part_idle[4] && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (!part_idle[4]) begin
    fail("partition 4 not idle 1000 cycles after its reset");
  end
  part_reset[4] <= 1'b0;
  job_state[4][reset_id] = JOB_FREE;
  job_reset[4][reset_id] = 1'b0;
  outstanding[4]--;
  if (job_dispatches[4][reset_id] != 1 || job_ho_frees[4][reset_id] != 1) begin
    fail($sformatf("reset CRT job: %0d dispatches, entry freed %0d times",
                   job_dispatches[4][reset_id], job_ho_frees[4][reset_id]));
  end

  wait_idle();
  if (job_dispatches[0][fault_id] != 1) begin
    fail("second half dispatched after its first half failed");
  end
  check_entries("second_cancelled");
  check_charges("second_cancelled");
  finish_test("second_cancelled", errors_at_start);
endtask

// BLINDING LOCK ACROSS HALVES
task automatic test_lock();
  int errors_at_start = errors;
  int first_id;
  int second_id;
  int other_id;
  reset_all();
  // a large quantum keeps partition 0 in credit, so only the lock holds its second job back
  base_quantum <= cost_t'(100000);
  repeat (20) @(posedge clk);
  submit(0, OP_RSA_CRT_SIGN, 2000, 1'b0, 21, first_id);
  submit(0, OP_RSA_CRT_SIGN, 2000, 1'b0, 21, second_id);
  // two cores stay free while the first job runs
  wait_dispatches(0, first_id, 2);
  repeat (200) @(posedge clk);
  submit(1, OP_RSA_CRT_SIGN, 2000, 1'b0, 22, other_id);
  wait_idle();
  // the dispatch monitor checks every dispatch against the running halves
  if (job_start_at[0][second_id] < job_start_at[0][first_id] + longint'(job_length[0][first_id][0])) begin
    fail("second job on the key started before the first released its lock");
  end
  check_entries("lock");
  check_charges("lock");
  finish_test("lock", errors_at_start);
endtask

// LIGHT LOAD
// Three partitions keep every core busy. A light partition that ran a large job goes idle long
// enough to repay its debt, then its next job must start within the remaining run time of the
// first core to free plus 200 cycles.
task automatic test_light_load();
  int errors_at_start = errors;
  int id;
  int light_id;
  longint unsigned next_light;
  int lights = 0;
  reset_all();
  next_light = cycle + 2000;
  while (lights < 6) begin
    logic submitted = 1'b0;
    for (int part = 0; part < 3 && !submitted; part++) begin
      if (outstanding[part] < 5) begin
        submit(part, OP_RSA_MODEXP, 3000 + $urandom_range(3000), 1'b0, 0, id);
        submitted = 1'b1;
      end
    end
    if (!submitted && cycle >= next_light) begin
      int unsigned remaining = '1;
      for (int core = 0; core < NC; core++) begin
        if (!cores[core].busy) begin
          remaining = 0;
        end else if (cores[core].length - cores[core].age < remaining) begin
          remaining = cores[core].length - cores[core].age;
        end
      end
      submit(7, OP_RSA_MODEXP, (lights == 0) ? 20000 : 2000, 1'b0, 0, light_id);
      wait_dispatches(7, light_id, 1);
      if (job_start_at[7][light_id] - job_ready_at[7][light_id] > longint'(remaining) + 200) begin
        fail($sformatf(
             "light job waited %0d cycles, first core free after %0d",
             job_start_at[7][light_id] - job_ready_at[7][light_id],
             remaining
             ));
      end
      lights++;
      next_light = cycle + 40000;
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end
  wait_idle(400_000);
  check_charges("light_load");
  finish_test("light_load", errors_at_start);
endtask

// LIGHT LOAD BESIDE A STAGED BACKLOG
// One partition holds all four cores and has a fifth job staged, on both sides of the light
// partition in ring order.
task automatic test_light_staged();
  int errors_at_start = errors;
  light_beside_staged(0, 5, 7, "light_staged_0");
  light_beside_staged(6, 2, 7, "light_staged_6");
  finish_test("light_staged", errors_at_start);
endtask

// FAIRNESS
// Four backlogged partitions with weights 1:2:4:8 and mixed jobs. Core-cycles are counted at
// the cores after a warm-up, and each share must be within 5% of its weight's share.
task automatic test_fairness();
  int errors_at_start = errors;
  int id;
  int unsigned weights[4] = '{1, 2, 4, 8};
  longint unsigned start_held[4];
  longint unsigned total;
  longint unsigned run_cycles = 1_000_000;
  longint unsigned warmup = 50_000;
  longint unsigned stop_at;
  logic measuring = 1'b0;
  bit no_crt = $test$plusargs("no_crt");
  string fairness_cycles;
  if ($value$plusargs("fairness_cycles=%d", run_cycles)) begin
  end
  reset_all();
  for (int part = 0; part < 4; part++) begin
    part_cfg[part] <= '{weight: 8'(weights[part]), quota: 4'd8};
  end
  @(posedge clk);
  stop_at = cycle + warmup + run_cycles;
  while (cycle < stop_at) begin
    logic submitted = 1'b0;
    if (!measuring && cycle >= stop_at - run_cycles) begin
      measuring = 1'b1;
      for (int part = 0; part < 4; part++) begin
        start_held[part] = held[part];
      end
    end
    for (int part = 0; part < 4 && !submitted; part++) begin
      if (outstanding[part] < 7) begin
        if (!no_crt && $urandom_range(3) == 0) begin
          submit(part, OP_RSA_CRT_SIGN, 4000 + $urandom_range(4000), 1'b0,
                 part * 16 + next_id[part], id);
        end else begin
          submit(part, OP_RSA_MODEXP, 2000 + $urandom_range(6000), 1'($urandom_range(1)), 0, id);
        end
        submitted = 1'b1;
      end
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end
  total = 0;
  for (int part = 0; part < 4; part++) begin
    total += held[part] - start_held[part];
  end
  for (int part = 0; part < 4; part++) begin
    real share;
    real expected;
    share = real'(held[part] - start_held[part]) / real'(total);
    expected = real'(weights[part]) / 15.0;
    $display("tb_sched: fairness partition %0d weight %0d share %0.4f expected %0.4f", part,
             weights[part], share, expected);
    if (share < expected * 0.95 || share > expected * 1.05) begin
      fail($sformatf("partition %0d share %0.4f outside 5%% of %0.4f", part, share, expected));
    end
  end
  if (total < longint'(NC) * run_cycles * 95 / 100) begin
    fail($sformatf("cores busy %0d of %0d core-cycles", total, longint'(NC) * run_cycles));
  end
  wait_idle(400_000);
  check_charges("fairness");
  finish_test("fairness", errors_at_start);
endtask

// FAIRNESS WITH A STAGED PARTITION
// As in the fairness test, but the weight-8 partition's jobs are handed over one at a time, each
// 10 cycles after the dispatch of the one before, so its queue runs empty while it holds cores
// and has credit. The shares are checked together, so a miss is one failed check.
task automatic test_fair_staged();
  int errors_at_start = errors;
  int id;
  int unsigned weights[4] = '{1, 2, 4, 8};
  int staged = 3;
  int staged_id = -1;
  int unsigned stage_gap = 10;
  longint unsigned start_held[4];
  longint unsigned total;
  longint unsigned run_cycles = 2_000_000;
  longint unsigned warmup = 100_000;
  longint unsigned stop_at;
  logic measuring = 1'b0;
  logic missed = 1'b0;
  reset_all();
  base_quantum <= cost_t'(4096);
  for (int part = 0; part < 4; part++) begin
    part_cfg[part] <= '{weight: 8'(weights[part]), quota: 4'd8};
  end
  @(posedge clk);
  stop_at = cycle + warmup + run_cycles;
  while (cycle < stop_at) begin
    logic submitted = 1'b0;
    if (!measuring && cycle >= stop_at - run_cycles) begin
      measuring = 1'b1;
      for (int part = 0; part < 4; part++) begin
        start_held[part] = held[part];
      end
    end

    if (outstanding[staged] < 8 && (staged_id < 0 || (job_dispatches[staged][staged_id] != 0
        && cycle >= job_start_at[staged][staged_id] + longint'(stage_gap)))) begin
      submit(staged, OP_RSA_MODEXP, 2000 + $urandom_range(6000), 1'b0, 0, staged_id);
      submitted = 1'b1;
    end
    for (int part = 0; part < 4 && !submitted; part++) begin
      if (part != staged && outstanding[part] < 7) begin
        submit(part, OP_RSA_MODEXP, 2000 + $urandom_range(6000), 1'b0, 0, id);
        submitted = 1'b1;
      end
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end

  total = 0;
  for (int part = 0; part < 4; part++) begin
    total += held[part] - start_held[part];
  end
  for (int part = 0; part < 4; part++) begin
    real share;
    real expected;
    share = real'(held[part] - start_held[part]) / real'(total);
    expected = real'(weights[part]) / 15.0;
    $display("tb_sched: fair_staged partition %0d weight %0d share %0.4f expected %0.4f (%0.2f%%)",
             part, weights[part], share, expected, 100.0 * (share - expected) / expected);
    if (share < expected * 0.95 || share > expected * 1.05) begin
      missed = 1'b1;
    end
  end
  if (missed) begin
    fail("a share is more than 5% from its weight's share");
  end
  if (total < longint'(NC) * run_cycles * 95 / 100) begin
    fail($sformatf("cores busy %0d of %0d core-cycles", total, longint'(NC) * run_cycles));
  end
  wait_idle(400_000);
  check_charges("fair_staged");
  finish_test("fair_staged", errors_at_start);
endtask

// FAIRNESS WITH REFUNDS
// As in the fairness test, but the weight-8 partition sends only short public jobs, charged 5,100
// to 6,300 cycles and running 2,240 cycles less, and the others send private jobs. Its refunds
// often arrive while its deficit is close to its quantum, and none of them may be cut.
task automatic test_fair_public();
  int errors_at_start = errors;
  int id;
  int unsigned weights[4] = '{1, 2, 4, 8};
  int public_part = 3;
  int unsigned saving = 2240;
  longint unsigned start_held[4];
  longint unsigned total;
  longint unsigned run_cycles = 1_000_000;
  longint unsigned warmup = 50_000;
  longint unsigned stop_at;
  logic measuring = 1'b0;
  reset_all();
  base_quantum <= cost_t'(1000);
  for (int part = 0; part < 4; part++) begin
    part_cfg[part] <= '{weight: 8'(weights[part]), quota: 4'd8};
  end
  @(posedge clk);
  stop_at = cycle + warmup + run_cycles;
  while (cycle < stop_at) begin
    logic submitted = 1'b0;
    if (!measuring && cycle >= stop_at - run_cycles) begin
      measuring = 1'b1;
      for (int part = 0; part < 4; part++) begin
        start_held[part] = held[part];
      end
    end
    for (int part = 0; part < 4 && !submitted; part++) begin
      if (outstanding[part] < 7) begin
        if (part == public_part) begin
          int unsigned cost;
          cost = 5100 + $urandom_range(1200);
          submit(part, OP_RSA_MODEXP, cost, 1'b1, 0, id, cost - saving);
        end else if ($urandom_range(3) == 0) begin
          submit(part, OP_RSA_CRT_SIGN, 4000 + $urandom_range(4000), 1'b0,
                 part * 16 + next_id[part], id);
        end else begin
          submit(part, OP_RSA_MODEXP, 2000 + $urandom_range(6000), 1'b0, 0, id);
        end
        submitted = 1'b1;
      end
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end

  total = 0;
  for (int part = 0; part < 4; part++) begin
    total += held[part] - start_held[part];
  end
  for (int part = 0; part < 4; part++) begin
    real share;
    real expected;
    share = real'(held[part] - start_held[part]) / real'(total);
    expected = real'(weights[part]) / 15.0;
    $display("tb_sched: fair_public partition %0d weight %0d share %0.4f expected %0.4f (%0.2f%%)",
             part, weights[part], share, expected, 100.0 * (share - expected) / expected);
    if (share < expected * 0.95 || share > expected * 1.05) begin
      fail($sformatf("partition %0d share %0.4f outside 5%% of %0.4f", part, share, expected));
    end
  end
  if (total < longint'(NC) * run_cycles * 95 / 100) begin
    fail($sformatf("cores busy %0d of %0d core-cycles", total, longint'(NC) * run_cycles));
  end
  wait_idle(400_000);
  check_charges("fair_public");
  finish_test("fair_public", errors_at_start);
endtask

// LIGHT JOB BESIDE A KEY GENERATION
// Partition 2 generates beside partition 0's long jobs and before light partition 3 in ring
// order. Round lengths of 3,000 to 3,004 cycles end the rounds on every frame phase. Then a
// generation of partition 2 starts from idle while partitions 3 and 4 hold the cores. Partition
// 4 comes after the ring pointer and before partition 2 and has jobs queued, so a first round
// without its priority would wait for the second core to free, 700 cycles after the first.
task automatic test_light_generation();
  int errors_at_start = errors;
  int unsigned delays[3] = '{150, 1201, 2403};
  for (int unsigned length = 3000; length < 3005; length++) begin
    int unsigned offsets[6] = '{200, length / 2, length - 40, length - 7, length - 2, length + 1};
    foreach (offsets[index]) begin
      light_beside_generation(0, 2, 3, length, offsets[index],
                              $sformatf("light_generation length %0d", length));
    end
  end
  foreach (delays[index]) begin
    first_round_after_idle(4, 3, 2, delays[index], "light_generation first round");
  end
  finish_test("light_generation", errors_at_start);
endtask

// LIGHT JOB BEHIND A QUEUE JOB AT A ROUND'S DISPATCH
// Partition 2's queue job is handed over at each offset from 5 cycles before to 5 cycles after
// the dispatch of its round, with partition 3's light job waiting behind it.
task automatic test_light_same_cycle();
  int errors_at_start = errors;
  light_same_cycle_sweep(0, 2, 3);
  finish_test("light_same_cycle", errors_at_start);
endtask

// KEY-GENERATION SUB-JOBS
// Rounds of one request report back to the key generator and free their output slots; only the
// last one completes the request, charged with the cycles of all of them. A request at the head
// of its queue goes to a free context, a finish record completes it without a core, and a waiting
// sub-job is reported aborted by a partition reset or rejected by the entropy latch.
task automatic test_subjobs();
  int errors_at_start = errors;
  int id;
  int kg_id;
  cost_t carried;
  srg_keygen_pkg::kg_sub_end_t report;
  reset_all();
  sub_end_log.delete();
  for (int part = 0; part < NP; part++) begin
    for (int index = 0; index < IDS; index++) kg_handed[part][index] = 0;
  end

  // rounds, then the last sub-job, among other partitions' jobs
  submit(0, OP_RSA_MODEXP, 3000, 1'b0, 0, id);
  submit(1, OP_RSA_MODEXP, 2500, 1'b0, 0, id);
  open_request(2, 7, 900);
  carried = '0;
  for (int round = 0; round < 3; round++) begin
    send_sub(2, 7, OP_KG_MR_ROUND, 900, 1'b0, 1'b0, ST_OK, carried, 2);
    wait_sub_end(2, report);
    if (report.aborted || report.status != ST_OK || report.used != cost_t'(900)
        || report.result != 8'd8) begin
      fail($sformatf("round %0d ended %p", round, report));
    end
    carried += report.used;
  end
  if (job_state[2][7] != JOB_WAITING) fail("a round completed the request");
  send_sub(2, 7, OP_KG_RSA_PREP, 900, 1'b1, 1'b0, ST_OK, carried, 2);
  wait_sub_end(2, report);
  wait_idle();
  if (job_state[2][7] != JOB_DONE) fail("the last sub-job did not complete the request");

  // request handed to a free context, then completed by a finish record
  kg_free <= '0;
  kg_free[4] <= 1'b1;
  submit(4, OP_RSA_KEYGEN, 0, 1'b0, 0, kg_id);
  repeat (10) @(posedge clk);
  if (kg_handed[4][kg_id] != 1) fail($sformatf("request handed %0d times", kg_handed[4][kg_id]));
  kg_free <= '0;
  job_fault[4][kg_id][0] = ST_KEY_SLOT;
  send_sub(4, kg_id, OP_RSA_KEYGEN, 0, 1'b1, 1'b1, ST_KEY_SLOT, '0);
  wait_sub_end(4, report);
  if (report.status != ST_KEY_SLOT || report.aborted) fail("finish record ended wrong");
  wait_idle();

  // a request waits at its head while its context is busy, and holds no core
  submit(5, OP_RSA_KEYGEN, 0, 1'b0, 0, kg_id);
  repeat (50) @(posedge clk);
  if (kg_handed[5][kg_id] != 0) fail("request handed to a busy context");
  kg_free[5] <= 1'b1;
  repeat (10) @(posedge clk);
  kg_free[5] <= 1'b0;
  if (kg_handed[5][kg_id] != 1) fail("request not handed when its context became free");
  job_fault[5][kg_id][0] = ST_ENTROPY;
  send_sub(5, kg_id, OP_ECC_KEYGEN, 0, 1'b1, 1'b1, ST_ENTROPY, cost_t'(0));
  wait_sub_end(5, report);
  wait_idle();

  // a reset drops a sub-job that waits behind four long jobs
  for (int part = 0; part < NC; part++) submit(part, OP_RSA_MODEXP, 4000, 1'b0, 0, id);
  repeat (30) @(posedge clk);
  open_request(6, 9, 500);
  send_sub(6, 9, OP_KG_MR_ROUND, 500, 1'b0, 1'b0, ST_OK, '0, 2);
  repeat (20) @(posedge clk);
  part_reset[6] <= 1'b1;
  repeat (3) @(posedge clk);
  part_reset[6] <= 1'b0;
  wait_sub_end(6, report);
  if (!report.aborted) fail("dropped sub-job not reported aborted");
  if (job_dispatches[6][9] != 0) fail("dropped sub-job was dispatched");
  job_state[6][9] = JOB_FREE;
  outstanding[6]--;
  wait_idle();

  // the entropy latch rejects a round and then the last sub-job
  open_request(3, 2, 500);
  job_cancelled[3][2] = 1'b1;
  entropy_fail <= 1'b1;
  send_sub(3, 2, OP_KG_MR_ROUND, 500, 1'b0, 1'b0, ST_OK, cost_t'(0), 2);
  wait_sub_end(3, report);
  if (report.status != ST_ENTROPY) fail("round not rejected for entropy");
  if (job_state[3][2] != JOB_WAITING) fail("an entropy reject of a round completed the request");
  send_sub(3, 2, OP_KG_RSA_PREP, 500, 1'b1, 1'b0, ST_OK, cost_t'(0), 2);
  wait_sub_end(3, report);
  wait_idle();
  entropy_fail <= 1'b0;
  if (job_state[3][2] != JOB_DONE) fail("entropy reject of the last sub-job did not complete");

  check_charges("subjobs");
  finish_test("subjobs", errors_at_start);
endtask

// IDLE PARTITION AFTER A REFUND
// Partition 1 runs one public job charged 60,000 that uses 30,000 cycles, while partition 0's
// backlog brings quantum steps that repay the charge before the job ends. Partition 0 then drains,
// so no step follows the refund. An idle partition must hold no more than its quantum, and once
// partition 1 and then partitions 0 and 2 are backlogged again, partition 1 must not take more
// than its turns.
task automatic test_idle_bank();
  int errors_at_start = errors;
  int id;
  int big_id;
  int mark;
  int ones = 0;
  int run = 0;
  int longest = 0;
  longint signed deficit_after;
  longint signed deficit_later;
  longint signed quantum;
  reset_all();
  repeat (5) @(posedge clk);
  submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
  submit(1, OP_RSA_MODEXP, 60000, 1'b1, 0, big_id);
  job_length[1][big_id][0] = 30000;
  wait_dispatches(1, big_id, 1);
  while (cycle < job_start_at[1][big_id] + 20000) begin
    if (outstanding[0] < 5) begin
      submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
    end else begin
      @(posedge clk);
    end
  end
  wait_idle();
  deficit_after = $signed(u_sched.u_deficit.deficit_q[1]);
  quantum = longint'(u_sched.u_deficit.quantum_q[1]);
  repeat (20000) @(posedge clk);
  deficit_later = $signed(u_sched.u_deficit.deficit_q[1]);
  $display("tb_sched: idle_bank partition 1 deficit %0d after its refund, %0d after 20,000 idle cycles, quantum %0d",
           deficit_after, deficit_later, quantum);
  if (deficit_later > quantum) begin
    fail($sformatf("idle partition 1 holds %0d, above its quantum %0d", deficit_later, quantum));
  end

  mark = dispatch_order.size();
  for (int count = 0; count < 5; count++) begin
    submit(1, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
  end
  for (int part = 0; part < 3; part++) begin
    $display("tb_sched: idle_bank partition %0d deficit %0d before the backlog", part,
             $signed(u_sched.u_deficit.deficit_q[part]));
  end
  while (dispatch_order.size() < mark + 30) begin
    logic submitted = 1'b0;
    for (int part = 0; part < 3 && !submitted; part++) begin
      if (outstanding[part] < 5) begin
        submit(part, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
        submitted = 1'b1;
      end
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end
  for (int index = mark; index < mark + 30; index++) begin
    if (dispatch_order[index] / 100 == 1) begin
      ones++;
      run++;
      if (run > longest) longest = run;
    end else begin
      run = 0;
    end
  end
  $display("tb_sched: idle_bank order %p", dispatch_order[mark:mark+29]);
  $display("tb_sched: idle_bank partition 1 took %0d of the first 30 dispatches, %0d in a row",
           ones, longest);
  if (ones > 12) begin
    fail($sformatf("partition 1 took %0d of 30 dispatches beside two equal partitions", ones));
  end
  wait_idle();
  check_charges("idle_bank");
  finish_test("idle_bank", errors_at_start);
endtask

// REFUND OF A JOB THAT QUANTUM STEPS REPAID
// As idle_bank, but partition 1 queues short jobs 1,000 cycles before its long job ends, so it is
// backlogged when the refund comes. Partitions 0 and 2 are backlogged after the refund.
task automatic test_refund_burst();
  int errors_at_start = errors;
  int id;
  int big_id;
  int mark;
  int ones = 0;
  int run = 0;
  int longest = 0;
  reset_all();
  repeat (5) @(posedge clk);
  submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
  submit(1, OP_RSA_MODEXP, 60000, 1'b1, 0, big_id);
  job_length[1][big_id][0] = 30000;
  wait_dispatches(1, big_id, 1);
  while (cycle < job_start_at[1][big_id] + 20000) begin
    if (outstanding[0] < 5) begin
      submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
    end else begin
      @(posedge clk);
    end
  end
  while (cycle < job_start_at[1][big_id] + 29000) @(posedge clk);
  $display("tb_sched: refund_burst partition 1 deficit %0d before its short jobs",
           $signed(u_sched.u_deficit.deficit_q[1]));
  mark = dispatch_order.size();
  while (job_state[1][big_id] != JOB_DONE || cycle < job_start_at[1][big_id] + 30100) begin
    if (outstanding[1] < 5) begin
      submit(1, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
    end else begin
      @(posedge clk);
    end
  end
  $display("tb_sched: refund_burst partition 1 deficit %0d after the refund",
           $signed(u_sched.u_deficit.deficit_q[1]));
  mark = dispatch_order.size();
  while (dispatch_order.size() < mark + 30) begin
    logic submitted = 1'b0;
    for (int part = 0; part < 3 && !submitted; part++) begin
      if (outstanding[part] < 5) begin
        submit(part, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
        submitted = 1'b1;
      end
    end
    if (!submitted) begin
      @(posedge clk);
    end
  end
  for (int index = mark; index < mark + 30; index++) begin
    if (dispatch_order[index] / 100 == 1) begin
      ones++;
      run++;
      if (run > longest) longest = run;
    end else begin
      run = 0;
    end
  end
  $display("tb_sched: refund_burst order %p", dispatch_order[mark:mark+29]);
  $display("tb_sched: refund_burst partition 1 took %0d of the first 30 dispatches, %0d in a row",
           ones, longest);
  if (ones > 12) begin
    fail($sformatf("partition 1 took %0d of 30 dispatches beside two equal partitions", ones));
  end
  wait_idle();
  check_charges("refund_burst");
  finish_test("refund_burst", errors_at_start);
endtask

// IDLE CAP AT A HAND-OVER
// Partition 1 runs one public job at a time, charged 6,000 and using 1,000, beside a backlog of
// partition 0. Each next job is handed over from 0 to 2 cycles after the cycle in which the last
// one's refund is taken, so some arrive in the first cycle the partition holds nothing. A
// partition newly backlogged there must not carry the refund above its quantum.
task automatic test_idle_handover();
  int errors_at_start = errors;
  int id;
  int episodes = 0;
  int fresh_checks = 0;
  longint unsigned mark;
  longint signed deficit;
  longint signed quantum;
  reset_all();
  repeat (5) @(posedge clk);
  while (episodes < 60) begin
    submit(1, OP_RSA_MODEXP, 6000, 1'b1, 0, id, 1000);
    mark = refund_at[1];
    while (refund_at[1] == mark) begin
      if (outstanding[0] < 5) submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
      else @(posedge clk);
    end
    repeat (episodes % 3) @(posedge clk);
    submit(1, OP_RSA_MODEXP, 6000, 1'b1, 0, id, 1000);
    repeat (3) @(posedge clk);
    deficit = $signed(u_sched.u_deficit.deficit_q[1]);
    quantum = longint'(u_sched.u_deficit.quantum_q[1]);
    if (u_sched.u_pick.fresh_q[1]) begin
      fresh_checks++;
      if (deficit > quantum) begin
        fail($sformatf("partition 1 newly backlogged with %0d above its quantum %0d", deficit,
                       quantum));
      end
    end
    while (outstanding[1] != 0) begin
      if (outstanding[0] < 5) submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
      else @(posedge clk);
    end
    episodes++;
  end
  $display("tb_sched: idle_handover %0d episodes, %0d newly backlogged hand-overs checked",
           episodes, fresh_checks);
  if (fresh_checks < 10) fail($sformatf("only %0d hand-overs found the partition idle",
                                        fresh_checks));
  wait_idle();
  check_charges("idle_handover");
  finish_test("idle_handover", errors_at_start);
endtask

// IDLE CAP AND A WEIGHT WRITE
// As idle_handover, with partition 1's weight raised from 1 to 8 in the cycle after its refund and
// lowered again 20 cycles later. The cap may only lower a deficit, which the deficit unit's own
// check watches on every cycle.
task automatic test_idle_weight();
  int errors_at_start = errors;
  int id;
  longint unsigned mark;
  reset_all();
  repeat (5) @(posedge clk);
  for (int episode = 0; episode < 30; episode++) begin
    submit(1, OP_RSA_MODEXP, 6000, 1'b1, 0, id, 1000);
    mark = refund_at[1];
    while (refund_at[1] == mark) begin
      if (outstanding[0] < 5) submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
      else @(posedge clk);
    end
    repeat (episode % 3) @(posedge clk);
    part_cfg[1] <= '{weight: 8'd8, quota: 4'd8};
    repeat (20) @(posedge clk);
    part_cfg[1] <= '{weight: 8'd1, quota: 4'd8};
    while (outstanding[0] >= 5) @(posedge clk);
    submit(0, OP_RSA_MODEXP, 2000, 1'b0, 0, id);
  end
  wait_idle();
  check_charges("idle_weight");
  finish_test("idle_weight", errors_at_start);
endtask
