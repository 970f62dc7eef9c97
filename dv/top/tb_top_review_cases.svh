  // HALT ON ALARM
  // With CTRL.HALT_ON_ALARM set, a point fault of partition 1's ECDH must stop the dispatch of
  // that partition alone until the halt is turned off or its cause is cleared. Its later jobs
  // are fetched but wait, while partition 0's jobs run on every core and match the model. The
  // halt is turned off once with the cause kept, then set again over the recorded cause, and
  // the cause's clear ends it.
  int  halt_part = -1;  // partition that no core may take
  bit  halt_job_offered;  // a job of halt_part reached the scheduler while it was halted
  longint halt_release = -1;
  longint halt_resumed = -1;  // first dispatch of the partition after its release
  int  release_part = -1;

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_halt
    always @(posedge clk) begin
      if (rst_n && halt_part >= 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == halt_part)
        fail($sformatf("core %0d: partition %0d dispatched while halted by its alarm", c,
                       halt_part));
      if (rst_n && release_part >= 0 && halt_resumed < 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == release_part)
        halt_resumed = longint'(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && halt_part >= 0 && u_dut.job_valid && int'(u_dut.job.part) == halt_part)
      halt_job_offered = 1'b1;
  end

  task automatic expect_alarm_state(logic [31:0] cause, logic [31:0] by_partition,
                                    logic [31:0] status, string what);
    apb_expect(REG_ALARM_CAUSE, 32'hFFFF_FFFF, cause, {what, ": ALARM_CAUSE"});
    apb_expect(REG_ALARM_PART, 32'hFFFF_FFFF, by_partition, {what, ": ALARM_PART"});
    apb_expect(REG_STATUS, 32'hFFFF_FFFF, status, {what, ": STATUS"});
    if (alarm !== (cause != 0)) fail($sformatf("%s: alarm_o is %b", what, alarm));
    else pass_check();
  endtask

  // ECDH of both partitions at once, the one of fault_at with its point check forced to fail
  task automatic ecdh_with_fault(int slots[2], int fault_at, string what);
    int tags[2];
    ecc_point_t peer;
    int hits = fault_hits;
    for (int p = 0; p < 2; p++) begin
      peer = ecc_peer(CURVE_P256, p);
      tags[p] = ecc_ecdh(p, CURVE_P256, slots[p], peer.x, peer.y);
    end
    if (tlm_ecc_fault(fault_at, tags[fault_at]) != 0)
      fail("the model takes no fault for the ECDH job");
    tlm_set_expected_status(fault_at, tags[fault_at], int'(STATUS_FAULT));
    fault_part = fault_at;
    fault_armed = 1'b1;
    doorbell(0);
    doorbell(1);
    ecc_wait(10_000_000, what);
    if (fault_hits != hits + 1) fail($sformatf("%s: the point check was forced %0d times", what,
                                               fault_hits - hits));
    else pass_check();
  endtask

  // Jobs of the halted partition wait while the other partition's run. Every core then stays
  // idle for 20,000 cycles with the halted jobs still on chip.
  task automatic halted_beside(int halted, int running, int halted_jobs, string what);
    key_fixture_t key = keys[key_index(512, 0)];
    wide_t exponent = random_below(key.modulus, 512);
    int tag;
    longint unsigned start;
    exponent[511] = 1'b1;
    halt_part = halted;
    halt_job_offered = 1'b0;
    for (int j = 0; j < halted_jobs; j++) short_modexp(halted, tag, 1'b0);
    doorbell(halted);
    for (int j = 0; j < 3; j++) short_modexp(running, tag, 1'b0);
    modexp(running, 512, random_below(key.modulus, 512), exponent, 512, key.modulus, tag);
    wait_pending(running, 0, 2_000_000, {what, ": the other partition's jobs"});
    start = cycle;
    while (cycle - start < 20_000) begin
      repeat (50) @(posedge clk);
      consume(running);
    end
    if (cores_busy() != 0) fail($sformatf("%s: a core is busy with nothing to run", what));
    if (tlm_pending(halted) != halted_jobs)
      fail($sformatf("%s: partition %0d has %0d jobs left of %0d", what, halted,
                     tlm_pending(halted), halted_jobs));
    else pass_check();
    page_expect(halted, PG_SQ_HEAD, 32'hFFF, 32'(sq_tail[halted]), {what, ": SQ_HEAD"});
    page_expect(halted, PG_STATUS, 32'hF_0001, 32'(halted_jobs) << 16, {what, ": page STATUS"});
    if (!halt_job_offered)
      $display("top: %s: no job of partition %0d reached the scheduler while it was halted", what,
               halted);
  endtask

  // The halt ends, and the waiting jobs are dispatched and complete as the model predicts.
  task automatic released(int p, string what);
    release_part = p;
    halt_resumed = -1;
    halt_release = longint'(cycle);
    wait_pending(p, 0, 2_000_000, what);
    if (halt_resumed < 0) fail($sformatf("%s: no dispatch of partition %0d", what, p));
    else $display("top: %s: first dispatch %0d cycles after the release", what,
                  halt_resumed - halt_release);
    release_part = -1;
  endtask

  task automatic test_halt_on_alarm();
    int slots[2];
    logic [31:0] point = 32'(1 << ALARM_POINT);
    ecc_setup(2, 4);
    for (int p = 0; p < 2; p++) begin
      slots[p] = ecc_new_record(p, CURVE_P256, ecc_key(CURVE_P256, p).d);
      doorbell(p);
    end
    ecc_wait(20_000_000, "imports");
    apb_write(REG_CTRL, 1);
    expect_alarm_state(0, 0, 0, "halt set, no cause");

    // The generic alarm monitor treats every alarm as an error, so it is told the alarm is
    // already seen, and this test checks the registers itself.
    tb_top.alarm_reported = 1'b1;

    // fault of partition 1, released by turning the halt off with the cause still set
    ecdh_with_fault(slots, 1, "ECDH with a point fault in partition 1");
    expect_alarm_state(point, point << 4, 32'h1 | 32'(1 << 17), "partition 1 halted");
    halted_beside(1, 0, 2, "partition 1 halted");
    halt_part = -1;
    apb_write(REG_CTRL, 0);
    released(1, "partition 1 with the halt turned off");
    expect_alarm_state(point, point << 4, 32'h1, "halt off, cause kept");

    // the halt set again over the recorded cause
    apb_write(REG_CTRL, 1);
    expect_alarm_state(point, point << 4, 32'h1 | 32'(1 << 17), "halt set over the cause");
    halted_beside(1, 0, 1, "partition 1 halted again");
    halt_part = -1;
    apb_write(REG_ALARM_CLEAR, point);
    released(1, "partition 1 after the cause's clear");
    expect_alarm_state(0, 0, 32'h0, "end");
    apb_write(REG_CTRL, 0);
    tb_top.alarm_reported = 1'b0;
    check_pause(0);
    check_pause(1);
  endtask

  // ZEROIZATION BEHIND A QUEUED SIGNATURE
  // Partition 1 holds both cores, so a signature of partition 0 on record A waits for a core
  // when a KEY_ZEROIZE of A and an import into A are validated. The zeroization waits for the
  // signature, which completes with the old key. The import finds A being zeroized and is
  // refused with KEY_SLOT, and the valid bit of A is clear from the zeroization's claim on.
  task automatic test_zeroize_queued_sign();
    int a = 0;
    key_fixture_t old_key;
    key_fixture_t new_key;
    wide_t messages[3];
    int sign_old;
    int zero;
    int refused_import;
    int late;
    int tag;
    kg_setup(2);
    set_quota(0, 8);
    old_key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];
    messages[0] = random_below(old_key.modulus, 512);
    messages[1] = random_below(old_key.modulus, 512);
    messages[2] = random_below(new_key.modulus, 512);
    import_key(0, old_key, a, tag);
    kr_wait(2_000_000, "import of the old key");
    expect_header(a, 1'b1, "record A before the zeroization");

    hold_cores(1);
    crt_sign(0, 512, a, messages[0], sign_old, 1'b0);
    zero = queue_zeroize(0, a);
    refused_import = queue_rsa_import(0, new_key, a);
    expect_prediction(0, sign_old, 8'h00, "signature queued ahead of the zeroization");
    expect_prediction(0, zero, 8'h00, "zeroization behind the queued signature");
    expect_prediction(0, refused_import, STATUS_KEY_SLOT, "import into the record being zeroized");
    doorbell(0);

    // the claim is visible while the signature still waits
    wait_record(0, refused_import, 400_000, "import into the record being zeroized");
    check_running(0, sign_old, "signature when the import is refused");
    check_running(0, zero, "zeroization when the import is refused");
    expect_header(a, 1'b0, "record A claimed by the zeroization");

    kr_wait(20_000_000, "signature, zeroization and refused import");
    check_order(0, sign_old, 0, zero, "signature before the zeroization of its record");
    rsa_libcrypto(0, sign_old, old_key, messages[0], "signature queued ahead of the zeroization");
    check_pause(0);
    resume(0);
    expect_header(a, 1'b0, "zeroized record A");

    // the zeroized record answers KEY_SLOT, and a new import makes it usable again
    crt_sign(0, 512, a, messages[1], late);
    expect_prediction(0, late, STATUS_KEY_SLOT, "signature on the zeroized record");
    kr_wait(2_000_000, "signature on the zeroized record");
    check_pause(0);
    resume(0);
    import_key(0, new_key, a, tag);
    kr_wait(2_000_000, "import after the zeroization");
    crt_sign(0, 512, a, messages[2], late);
    kr_wait(2_000_000, "signature with the new key");
    rsa_libcrypto(0, late, new_key, messages[2], "signature with the key imported afterwards");
    check_pause(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // ZEROIZATION OF A RECORD AN IMPORT HOLDS
  // Partition 1 holds both cores. An import into A waits for a signature queued ahead of it on
  // A, and an import into the empty record B waits for a core. A KEY_ZEROIZE and a signature
  // naming either record complete with KEY_STATE, without a pause, while the imports wait. Both
  // imports then complete, their keys sign, and zeroizations of both records complete.
  task automatic test_zeroize_waiting_import();
    int a = 0;
    int b = 14;
    key_fixture_t old_key;
    key_fixture_t new_key;
    wide_t messages[4];
    int sign_old;
    int import_a;
    int import_b;
    int zero_a;
    int zero_b;
    int user_a;
    int user_b;
    int sign_a;
    int sign_b;
    int tag;
    kg_setup(2);
    set_quota(0, 8);
    old_key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];
    messages[0] = random_below(old_key.modulus, 512);
    messages[1] = random_below(old_key.modulus, 512);
    messages[2] = random_below(new_key.modulus, 512);
    messages[3] = random_below(old_key.modulus, 512);
    import_key(0, old_key, a, tag);
    kr_wait(2_000_000, "import of the old key");

    hold_cores(1);
    crt_sign(0, 512, a, messages[0], sign_old, 1'b0);
    import_a = queue_rsa_import(0, new_key, a);
    zero_a = queue_zeroize(0, a);
    crt_sign(0, 512, a, messages[1], user_a, 1'b0);
    import_b = queue_rsa_import(0, old_key, b);
    zero_b = queue_zeroize(0, b);
    crt_sign(0, 512, b, messages[3], user_b, 1'b0);
    expect_prediction(0, import_a, 8'h00, "import into A behind its signature");
    expect_prediction(0, import_b, 8'h00, "import into the empty record B");
    expect_prediction(0, zero_a, STATUS_KEY_STATE, "zeroization of A held by its import");
    expect_prediction(0, zero_b, STATUS_KEY_STATE, "zeroization of B held by its import");
    expect_prediction(0, user_a, STATUS_KEY_STATE, "signature on A held by its import");
    expect_prediction(0, user_b, STATUS_KEY_STATE, "signature on B held by its import");
    doorbell(0);

    // the refusals complete while both imports still wait
    wait_record(0, user_b, 400_000, "KEY_STATE answers beside the waiting imports");
    check_running(0, sign_old, "signature on A at the KEY_STATE answers");
    check_running(0, import_a, "import into A at the KEY_STATE answers");
    check_running(0, import_b, "import into B at the KEY_STATE answers");
    expect_header(a, 1'b0, "record A held by its import");
    expect_header(b, 1'b0, "record B held by its import");

    kr_wait(20_000_000, "signature and imports");
    check_order(0, zero_a, 0, import_a, "KEY_STATE zeroization of A before the import");
    check_order(0, zero_b, 0, import_b, "KEY_STATE zeroization of B before the import");
    check_order(0, sign_old, 0, import_a, "signature before the import that waits for it");
    rsa_libcrypto(0, sign_old, old_key, messages[0], "signature queued ahead of the import");
    check_pause(0);
    expect_header(a, 1'b1, "record A after its import");
    expect_header(b, 1'b1, "record B after its import");

    // the new keys sign, then both records are zeroized
    crt_sign(0, 512, a, messages[2], sign_a, 1'b0);
    crt_sign(0, 512, b, messages[3], sign_b, 1'b0);
    zero_a = queue_zeroize(0, a);
    zero_b = queue_zeroize(0, b);
    expect_prediction(0, zero_a, 8'h00, "zeroization of A after its import");
    expect_prediction(0, zero_b, 8'h00, "zeroization of B after its import");
    doorbell(0);
    kr_wait(4_000_000, "signatures and zeroizations after the imports");
    rsa_libcrypto(0, sign_a, new_key, messages[2], "signature with the key imported into A");
    rsa_libcrypto(0, sign_b, old_key, messages[3], "signature with the key imported into B");
    check_order(0, sign_a, 0, zero_a, "signature on A before its zeroization");
    check_order(0, sign_b, 0, zero_b, "signature on B before its zeroization");
    expect_header(a, 1'b0, "zeroized record A");
    expect_header(b, 1'b0, "zeroized record B");
    crt_sign(0, 512, b, messages[3], tag);
    expect_prediction(0, tag, STATUS_KEY_SLOT, "signature on the zeroized record B");
    kr_wait(2_000_000, "signature on the zeroized record B");
    check_pause(0);
    resume(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // LIGHT LOAD BESIDE RSA-4096
  // The record of the 4,096-bit generation (61 slots) does not fit beside the busy partition's
  // two keys in its own 64 slots, so it is placed in slots of partition 2's range assigned to
  // partition 0.
  localparam int unsigned KG_4096_SLOT = 2 * SLOTS_PER_PART;

  // DISPATCH
  function automatic bit is_review_case(string name);
    return name == "halt_on_alarm" || name == "zeroize_queued_sign" ||
        name == "zeroize_waiting_import" || name == "kg_light_load_rsa4096_long";
  endfunction

  task automatic run_review_case(string name);
    case (name)
      "halt_on_alarm": test_halt_on_alarm();
      "zeroize_queued_sign": test_zeroize_queued_sign();
      "zeroize_waiting_import": test_zeroize_waiting_import();
      "kg_light_load_rsa4096_long": test_kg_light_load(4096, 1'b0, 2, KG_4096_SLOT);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
