// Scenarios of tb_sched on the one-core build, included inside the module.

// Both partitions send CRT signatures and plain jobs. The second half waits for the only core,
// and a newly backlogged partition must not keep it from running.
task automatic test_one_core();
  int errors_at_start = errors;
  int id;
  for (int round = 0; round < 6; round++) begin
    submit(0, OP_RSA_CRT_SIGN, 600 + 40 * round, 1'b0, 1, id);
    submit(1, OP_RSA_CRT_SIGN, 500 + 30 * round, 1'b0, 2, id);
    submit(1, OP_RSA_MODEXP, 300, 1'b1, 0, id);
    wait_idle();
  end
  for (int round = 0; round < 4; round++) begin
    submit(0, OP_RSA_CRT_SIGN, 700, 1'b0, 1, id);
    submit(0, OP_RSA_MODEXP, 200, 1'b0, 0, id);
    submit(1, OP_RSA_CRT_SIGN, 700, 1'b0, 2, id);
    submit(1, OP_RSA_MR_ROUND, 250, 1'b1, 0, id);
  end
  wait_idle();
  check_entries("one_core");
  check_charges("one_core");
  finish_test("one_core", errors_at_start);
endtask

// A light partition beside four staged jobs of the other, in both ring orders.
task automatic test_light_staged();
  int errors_at_start = errors;
  light_beside_staged(0, 1, 4, "light_staged_0");
  light_beside_staged(1, 0, 4, "light_staged_1");
  finish_test("light_staged", errors_at_start);
endtask

// A generation of partition 0 beside light partition 1, at round lengths that end the rounds on
// every frame phase, then a generation of partition 0 from idle while partition 1 holds the core
// and has a job queued. With two partitions, ring order alone puts the first round ahead there.
task automatic test_light_generation();
  int errors_at_start = errors;
  int unsigned delays[3] = '{150, 1201, 2403};
  for (int unsigned length = 3000; length < 3005; length++) begin
    int unsigned offsets[6] = '{200, length / 2, length - 40, length - 7, length - 2, length + 1};
    foreach (offsets[index]) begin
      light_beside_generation(1, 0, 1, length, offsets[index],
                              $sformatf("light_generation length %0d", length));
    end
  end
  foreach (delays[index]) begin
    first_round_after_idle(1, 1, 0, delays[index], "light_generation first round");
  end
  finish_test("light_generation", errors_at_start);
endtask

// Partition 0's queue job at each offset around its round's dispatch, light partition 1 behind.
task automatic test_light_same_cycle();
  int errors_at_start = errors;
  light_same_cycle_sweep(1, 0, 1);
  finish_test("light_same_cycle", errors_at_start);
endtask
