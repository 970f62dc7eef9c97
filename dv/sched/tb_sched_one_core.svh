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
