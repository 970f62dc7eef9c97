// RSA-512 from a directed stream: each prime is kept only after the rejects before it.
task automatic rsa_directed(string name, int part, int slot, logic [31:0] exponent);
  int errors_at_start;
  int taken_before;
  completion_t record;
  big_t modulus;
  errors_at_start = errors;
  assign_slots(slot, 14, part);
  load_stream(name);
  taken_before   = entropy_taken;
  sub_seen[part] = 0;
  request(part, OP_RSA_KEYGEN, 512, CURVE_NONE, slot, exponent);
  wait_completion(part, record, 1_000_000);
  check_done(name, part, record, ST_OK);
  wait_free(part);
  modulus = read_field(slot + 1 + 5 + 1, 8);
  if (record.data_words != 8 || record.data != modulus) begin
    fail($sformatf("%s: result is not the N field", name));
  end
  if (entropy_taken - taken_before != 28) begin
    fail($sformatf(
         "%s: %0d entropy words taken, the stream has 28", name, entropy_taken - taken_before));
  end
  // one composite caught by its first round, seven rounds for p and for q, then the preparation
  if (sub_seen[part] != 16) begin
    fail($sformatf("%s: %0d sub-jobs, expected 16", name, sub_seen[part]));
  end
  if (installs[part] != 1) begin
    fail($sformatf("%s: %0d installs", name, installs[part]));
  end
  installs[part] = 0;
  dump_rsa(part, slot, 512, record);
  $fdisplay(key_file, "expect %s 0 %h", name, read_field(slot + 1, 4));
  $fdisplay(key_file, "expect %s 1 %h", name, read_field(slot + 2, 4));
  finish_test(name, errors_at_start);
endtask

task automatic test_rsa_e65537();
  rsa_directed("rsa_e65537", 0, 0, 32'd65537);
endtask

task automatic test_rsa_e3();
  rsa_directed("rsa_e3", 1, 20, 32'd3);
endtask

task automatic ecc_one(int part, curve_e curve, int slot, int job_id);
  completion_t record;
  assign_slots(slot, int'(ecc_record_slots(curve)), part);
  request(part, OP_ECC_KEYGEN, int'(curve_bits(curve)), curve, slot, '0, job_id);
  wait_completion(part, record, 400_000);
  check_done($sformatf("ecc curve %0d", curve), part, record, ST_OK, job_id);
  wait_free(part);
  dump_ecc(part, slot, curve, record);
endtask

// P-256 from a stream that draws a scalar at n, then zero, then a good one; the other curves
// from the seed.
task automatic test_ecc();
  int errors_at_start;
  int taken_before;
  errors_at_start = errors;
  load_stream("p256");
  taken_before = entropy_taken;
  ecc_one(2, CURVE_P256, 40, 5);
  if (entropy_taken - taken_before != 12) begin
    fail($sformatf("p256: %0d entropy words taken, the stream has 12", entropy_taken - taken_before
         ));
  end
  $fdisplay(key_file, "expect p256 0 %h", read_field(41, 4));
  ecc_one(3, CURVE_X25519, 50, 6);
  ecc_one(2, CURVE_P384, 60, 7);
  ecc_one(3, CURVE_P521, 70, 8);
  if (installs[2] != 2 || installs[3] != 2) begin
    fail($sformatf("ecc: installs %0d and %0d, expected 2 each", installs[2], installs[3]));
  end
  installs[2] = 0;
  installs[3] = 0;
  finish_test("ecc", errors_at_start);
endtask

// RSA-512 and RSA-576 (a 288-bit prime, whose top word holds 32 bits) at the same time, with
// P-384 on a third partition.
task automatic test_two_partitions();
  int errors_at_start;
  completion_t first;
  completion_t second;
  completion_t third;
  errors_at_start = errors;
  assign_slots(100, 14, 4);
  assign_slots(120, 16, 5);
  assign_slots(140, 4, 6);
  request(4, OP_RSA_KEYGEN, 512, CURVE_NONE, 100, 32'd65537);
  request(5, OP_RSA_KEYGEN, 576, CURVE_NONE, 120, 32'd65537);
  request(6, OP_ECC_KEYGEN, 384, CURVE_P384, 140, '0);
  wait_completion(6, third, 400_000);
  check_done("two_partitions P-384", 6, third, ST_OK);
  if (!free[4] && !free[5]) begin
    $display("tb_keygen: P-384 done while both RSA generations run");
  end
  wait_completion(4, first, 2_000_000);
  check_done("two_partitions RSA-512", 4, first, ST_OK);
  wait_completion(5, second, 2_000_000);
  check_done("two_partitions RSA-576", 5, second, ST_OK);
  wait_free(4);
  wait_free(5);
  dump_rsa(4, 100, 512, first);
  dump_rsa(5, 120, 576, second);
  dump_ecc(6, 140, CURVE_P384, third);
  if (installs[4] != 1 || installs[5] != 1 || installs[6] != 1) begin
    fail("two_partitions: a record was not installed once");
  end
  finish_test("two_partitions", errors_at_start);
endtask

// p is the smallest prime of the candidate shape, so nearly every q lies above it. The q is kept
// on either side of p and the two are exchanged afterwards, so the generation ends after the usual
// number of candidates.
task automatic test_low_p();
  int errors_at_start;
  completion_t record;
  big_t low;
  errors_at_start = errors;
  assign_slots(220, 14, 2);
  load_stream("rsa_low_p");
  low = expected_value("rsa_low_p", 0);
  request(2, OP_RSA_KEYGEN, 512, CURVE_NONE, 220, 32'd65537);
  wait_completion(2, record, 2_000_000);
  check_done("low_p", 2, record, ST_OK);
  wait_free(2);
  if (read_field(222, 4) != low) begin
    fail($sformatf("low_p: q field %h, expected the low prime %h", read_field(222, 4), low));
  end
  dump_rsa(2, 220, 512, record);
  finish_test("low_p", errors_at_start);
endtask

// Words come one every 40 cycles while RSA-512 and P-256 generations draw on two partitions. A
// draw takes what the FIFO holds and yields to the other context.
task automatic test_slow_entropy();
  int errors_at_start;
  int yields_before;
  completion_t first;
  completion_t second;
  errors_at_start = errors;
  yields_before = draw_yields;
  entropy_gap = 40;
  assign_slots(240, 14, 3);
  assign_slots(260, 3, 4);
  request(3, OP_RSA_KEYGEN, 512, CURVE_NONE, 240, 32'd65537);
  request(4, OP_ECC_KEYGEN, 256, CURVE_P256, 260, '0);
  wait_completion(4, second, 400_000);
  check_done("slow_entropy P-256", 4, second, ST_OK);
  wait_completion(3, first, 2_000_000);
  check_done("slow_entropy RSA-512", 3, first, ST_OK);
  wait_free(3);
  wait_free(4);
  entropy_gap = 0;
  if (draw_yields == yields_before) fail("slow_entropy: no draw yielded");
  $display("tb_keygen: slow_entropy: %0d draws yielded", draw_yields - yields_before);
  dump_rsa(3, 240, 512, first);
  dump_ecc(4, 260, CURVE_P256, second);
  finish_test("slow_entropy", errors_at_start);
endtask

// A reset of partition 6 while its RSA generation runs; partition 7's generation completes.
task automatic test_part_reset();
  int errors_at_start;
  int unsigned waited;
  completion_t record;
  errors_at_start = errors;
  assign_slots(160, 14, 6);
  assign_slots(180, 14, 7);
  sub_seen[6] = 0;
  installs[6] = 0;
  request(6, OP_RSA_KEYGEN, 512, CURVE_NONE, 160, 32'd65537);
  request(7, OP_RSA_KEYGEN, 512, CURVE_NONE, 180, 32'd65537);
  waited = 0;
  while (sub_seen[6] < 3 && waited < 2_000_000) begin
    @(posedge clk);
    waited++;
  end
  if (sub_seen[6] < 3) fail("part_reset: partition 6 never reached its rounds");
  repeat ($urandom_range(200)) @(posedge clk);
  reset_seen[6] = 1'b1;
  part_reset[6] <= 1'b1;
  repeat (4) @(posedge clk);
  part_reset[6] <= 1'b0;
  wait_free(6);
  if (!part_idle[6]) fail("part_reset: partition 6 not idle after its reset");
  check_zero(6, 160, 14);
  foreach (completions[position]) begin
    if (completions[position].part == part_id_t'(6)) begin
      fail("part_reset: completion for the reset partition");
    end
  end
  if (installs[6] != 0) fail("part_reset: the reset partition's record was installed");
  reset_seen[6] = 1'b0;
  wait_completion(7, record, 2_000_000);
  check_done("part_reset other partition", 7, record, ST_OK);
  wait_free(7);
  dump_rsa(7, 180, 512, record);
  finish_test("part_reset", errors_at_start);
endtask

// The health latch sets while partition 0 is in its Miller-Rabin rounds.
task automatic test_entropy_fail();
  int errors_at_start;
  int unsigned waited;
  completion_t record;
  errors_at_start = errors;
  sub_seen[0] = 0;
  request(0, OP_RSA_KEYGEN, 512, CURVE_NONE, 0, 32'd65537);
  waited = 0;
  while (sub_seen[0] < 2 && waited < 2_000_000) begin
    @(posedge clk);
    waited++;
  end
  entropy_latch = 1'b1;
  wait_completion(0, record, 400_000);
  check_done("entropy_fail", 0, record, ST_ENTROPY);
  wait_free(0);
  check_zero(0, 0, 14);
  entropy_latch = 1'b0;
  if (installs[0] != 0) fail("entropy_fail: record installed");
  finish_test("entropy_fail", errors_at_start);
endtask

// Slot 205 of the record belongs to partition 2: the generation ends with KEY_SLOT, and that
// slot keeps its contents.
task automatic test_not_owned();
  int errors_at_start;
  completion_t record;
  errors_at_start = errors;
  assign_slots(200, 14, 1);
  assign_slots(205, 1, 2);
  store_write(205, 3, 64'h0123_4567_89AB_CDEF);
  request(1, OP_RSA_KEYGEN, 512, CURVE_NONE, 200, 32'd65537);
  wait_completion(1, record, 400_000);
  check_done("not_owned", 1, record, ST_KEY_SLOT);
  wait_free(1);
  if (store_read(205, 3) != 64'h0123_4567_89AB_CDEF) fail("not_owned: foreign slot written");
  check_zero(1, 200, 5);
  check_zero(1, 206, 8);
  finish_test("not_owned", errors_at_start);
endtask

task automatic test_bad_exponent();
  int errors_at_start;
  int writes_before;
  completion_t record;
  errors_at_start = errors;
  writes_before   = key_writes;
  request(1, OP_RSA_KEYGEN, 512, CURVE_NONE, 200, 32'd4);
  wait_completion(1, record, 100_000);
  check_done("bad_exponent", 1, record, ST_KEY_INVALID);
  wait_free(1);
  if (key_writes != writes_before) fail("bad_exponent: the record was written");
  finish_test("bad_exponent", errors_at_start);
endtask

// The health latch sets after partition 0's first Miller-Rabin round was dispatched and before
// its core starts, so the round itself ends with ENTROPY.
task automatic test_entropy_at_start();
  int errors_at_start;
  int unsigned waited;
  completion_t record;
  errors_at_start = errors;
  installs[0] = 0;
  request(0, OP_RSA_KEYGEN, 512, CURVE_NONE, 0, 32'd65537);
  waited = 0;
  while (!(sub_valid && sub_ready && sub.job.part == part_id_t'(0)
           && sub.job.opcode == OP_KG_MR_ROUND) && waited < 400_000) begin
    @(negedge clk);
    waited++;
  end
  if (waited == 400_000) fail("entropy_at_start: no round dispatched");
  entropy_latch = 1'b1;
  wait_completion(0, record, 400_000);
  check_done("entropy_at_start", 0, record, ST_ENTROPY);
  wait_free(0);
  check_zero(0, 0, 14);
  entropy_latch = 1'b0;
  if (installs[0] != 0) fail("entropy_at_start: record installed");
  finish_test("entropy_at_start", errors_at_start);
endtask

// One word of partition 0's record keeps a nonzero value through every write. A generation that
// fails at its first draw must then end with FAULT and raise the ZEROIZE alarm of the partition.
task automatic test_zeroize_fault();
  int errors_at_start;
  logic alarm_seen;
  completion_t record;
  errors_at_start = errors;
  installs[0] = 0;
  store_write(3, 2, 64'h5A5A_0000_0000_A5A5);
  stuck_address = 3 * SLOT_WORDS + 2;
  entropy_latch = 1'b1;
  request(0, OP_RSA_KEYGEN, 512, CURVE_NONE, 0, 32'd65537);
  alarm_seen = 1'b0;
  fork
    begin
      wait_completion(0, record, 400_000);
      wait_free(0);
    end
    begin
      forever begin
        @(posedge clk);
        if (alarm[ALARM_ZEROIZE][0]) alarm_seen = 1'b1;
      end
    end
  join_any
  disable fork;
  check_done("zeroize_fault", 0, record, ST_FAULT);
  if (!alarm_seen) fail("zeroize_fault: no ZEROIZE alarm for partition 0");
  if (installs[0] != 0) fail("zeroize_fault: record installed");
  entropy_latch = 1'b0;
  stuck_address = -1;
  store_write(3, 2, '0);
  finish_test("zeroize_fault", errors_at_start);
endtask

// Divstep operations of one kind and size all took the same cycles (checked as they ran); the
// 32-bit inversion must have run on at least 50 inputs.
task automatic check_divstep();
  foreach (divstep_count[key]) begin
    $display("tb_keygen: divstep %s ran %0d times in %0d cycles each", key, divstep_count[key],
             divstep_cycles[key]);
  end
  if (!divstep_count.exists("DIV_INVERSE/32") || divstep_count["DIV_INVERSE/32"] < 50) begin
    fail("fewer than 50 inputs for the 32-bit inversion");
  end
endtask

// RESETS IN EXECUTOR STEPS
// Partition 5 is reset in every executor step that can stop early, at a divstep response, in
// a result write, while the final sub-job runs and while a draw waits for entropy. Each time the
// record must be zeroized and nothing completed or installed.
function automatic logic step_reached(string target, int part);
  if (target == "final") begin
    return u_dut.context_q[part].step == STEP_FINAL && u_dut.context_q[part].out;
  end
  if (target == "waiting") begin
    return u_dut.context_q[part].active && u_dut.context_q[part].step == STEP_DRAW
        && !u_dut.context_q[part].out && !(u_dut.exec_busy && int'(u_dut.exec_part_q) == part);
  end
  if (!u_dut.exec_busy || int'(u_dut.exec_part_q) != part) return 1'b0;
  if (target == "DV_WAIT") return u_dut.u_exec.u_div.state_q.name() == target;
  if (target == "DV_RESULT_WRITE") begin
    return u_dut.u_exec.u_div.state_q.name() == target && u_dut.u_exec.ticket_q.step == STEP_QINV;
  end
  return u_dut.u_exec.state_q.name() == target;
endfunction

task automatic test_reset_in_steps();
  string targets[] = '{
      "EX_CLEAR",
      "EX_DRAW_TAKE",
      "EX_SIEVE_READ",
      "EX_SIEVE_REF",
      "DV_WAIT",
      "DV_RESULT_WRITE",
      "EX_SWAP_READ_A",
      "EX_HEADER",
      "final",
      "waiting"
  };
  int errors_at_start;
  errors_at_start = errors;
  assign_slots(300, 14, 5);
  foreach (targets[index]) begin
    int unsigned waited;
    installs[5] = 0;
    entropy_gap = (targets[index] == "waiting") ? 5000 : 0;
    request(5, OP_RSA_KEYGEN, 512, CURVE_NONE, 300, 32'd65537);
    waited = 0;
    while (!step_reached(targets[index], 5) && waited < 1_000_000) begin
      @(posedge clk);
      waited++;
    end
    if (!step_reached(targets[index], 5)) begin
      fail($sformatf("reset_in_steps: %s never reached", targets[index]));
    end
    reset_seen[5] = 1'b1;
    part_reset[5] <= 1'b1;
    repeat (4) @(posedge clk);
    part_reset[5] <= 1'b0;
    wait_free(5);
    entropy_gap = 0;
    if (!part_idle[5]) fail($sformatf("reset_in_steps: partition 5 busy after %s", targets[index]));
    check_zero(5, 300, 14);
    for (int position = completions.size() - 1; position >= 0; position--) begin
      if (completions[position].part == part_id_t'(5)) begin
        fail($sformatf("reset_in_steps: completion after a reset in %s", targets[index]));
        completions.delete(position);
      end
    end
    if (installs[5] != 0) fail($sformatf("reset_in_steps: install after %s", targets[index]));
    reset_seen[5] = 1'b0;
  end
  finish_test("reset_in_steps", errors_at_start);
endtask
