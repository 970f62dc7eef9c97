  // RECORD REWRITES
  // A signature is queued on a record, then the same partition rewrites the record by a
  // generation, an import or a zeroization, and a second signature names it. Every core is
  // held by a long job of partition 1 while partition 0's descriptors are read, so the first
  // signature waits on chip and the rewrite is accepted before it runs. Expected:
  // - the first signature completes with OK and the old key's result (the model signs with the
  //   record as it was when the signature was accepted),
  // - the rewrite completes with OK,
  // - the second signature completes with KEY_STATE after a generation or an import (the record
  //   is being written), and with KEY_SLOT after a zeroization, which the zeroization gives from
  //   the moment its request is accepted (KEY_SLOT pauses the ring),
  // - no alarm is raised, and after the rewrite a signature with the new key is correct.
  localparam logic [7:0] STATUS_KEY_STATE = 8'h10;

  typedef enum int {
    REWRITE_GENERATION,
    REWRITE_IMPORT,
    REWRITE_ZEROIZE
  } rewrite_e;

  task automatic hold_cores(int p);
    key_fixture_t key = keys[key_index(1024, 0)];
    wide_t exponent = random_below(key.modulus, 1024);
    longint unsigned start = cycle;
    int tag;
    exponent[1023] = 1'b1;
    for (int c = 0; c < int'(CFG.num_cores); c++)
      modexp(p, 1024, random_below(key.modulus, 1024), exponent, 1024, key.modulus, tag, 1'b0);
    doorbell(p);
    while (cores_busy() != int'(CFG.num_cores) && cycle - start < 20_000) @(posedge clk);
    if (cores_busy() != int'(CFG.num_cores)) fail("the long jobs do not hold every core");
  endtask

  task automatic test_kg_rewrite(rewrite_e kind);
    int slot = 0;
    key_fixture_t old_key;
    key_fixture_t new_key;
    kg_request_t request;
    int tag;
    int first;
    int second;
    kg_setup(2);
    old_key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];

    import_key(0, old_key, slot, tag);
    kg_wait(2_000_000, "import of the old key");

    hold_cores(1);
    crt_sign(0, 512, slot, random_below(old_key.modulus, 512), first, 1'b0);
    case (kind)
      REWRITE_GENERATION: request = rsa_keygen(0, 512, 3, slot);
      REWRITE_IMPORT: begin
        desc_t desc = blank_desc(OP_RSA_IMPORT, 512);
        host_word_t words[];
        int half = 4;
        wide_t fields[6] = '{new_key.p, new_key.q, new_key.dp, new_key.dq, new_key.qinv,
                             new_key.e};
        words = new[5 * half + 1];
        for (int f = 0; f < 5; f++)
          for (int i = 0; i < half; i++) words[f*half+i] = fields[f][64*i+:64];
        words[5*half] = fields[5][63:0];
        desc.slot = slot;
        desc.src[0] = place_words(0, words, 5 * half + 1);
        void'(queue_desc(0, desc, 0));
      end
      default: begin
        desc_t desc = blank_desc(OP_KEY_ZEROIZE, 0);
        desc.slot = slot;
        void'(queue_desc(0, desc, 0));
      end
    endcase
    crt_sign(0, 512, slot, random_below(old_key.modulus, 512), second, 1'b0);
    if (kind != REWRITE_ZEROIZE) tlm_set_expected_status(0, second, STATUS_KEY_STATE);
    else if (tlm_expected_status(0, second) != 8'h05)
      fail("the model does not expect KEY_SLOT after the zeroization");
    doorbell(0);
    kg_wait(20_000_000, "signature, rewrite and signature on one record");
    check_pause(0);
    if (kind == REWRITE_ZEROIZE) resume(0);

    // the record after the rewrite
    case (kind)
      REWRITE_GENERATION: begin
        if (kg_returned(request)) begin
          use_record(request, 0);
          doorbell(0);
          kg_wait(2_000_000, "signature with the generated key");
        end
      end
      REWRITE_IMPORT: begin
        crt_sign(0, 512, slot, random_below(new_key.modulus, 512), tag);
        kg_wait(2_000_000, "signature with the imported key");
      end
      default: begin
        crt_sign(0, 512, slot, random_below(old_key.modulus, 512), tag);
        kg_wait(2_000_000, "signature on the zeroized record");
        check_pause(0);
        resume(0);
        import_key(0, new_key, slot, tag);
        kg_wait(2_000_000, "import after the zeroization");
        crt_sign(0, 512, slot, random_below(new_key.modulus, 512), tag);
        kg_wait(2_000_000, "signature with the key imported after the zeroization");
      end
    endcase
    check_pause(0);
    check_pause(1);
  endtask

  // LIGHT LOAD
  // Partition 0 runs an RSA generation and keeps every core busy with its own signatures, and
  // partition 1 asks for a P-256 key. The sub-job becomes ready inside the engine, at a cycle
  // the ports do not show, so the test takes the latest cycle the specification allows: the
  // request's handshake to the scheduler plus 40,000 cycles (the clear and the draws of a
  // P-256 record, and one step of the other context, whose longest step is the qinv inversion
  // of RSA-4096 at 38,100 cycles). The sub-job must be dispatched within 200 cycles of the first
  // core end after that cycle. The measured delay is printed.
  int      light_part = -1;
  longint  light_accept = -1;  // the request's handshake to the scheduler
  longint  light_doorbell = -1;
  longint  light_dispatch = -1;
  int      busy_part = -1;
  bit      busy_round_seen;
  bit      busy_refill;

  always @(posedge clk) begin
    if (rst_n && light_part >= 0 && light_accept < 0 && u_dut.job_valid && u_dut.job_ready &&
        int'(u_dut.job.part) == light_part)
      light_accept = longint'(cycle);
  end

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_light
    always @(posedge clk) begin
      if (rst_n && light_part >= 0 && light_dispatch < 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == light_part)
        light_dispatch = longint'(cycle);
      if (rst_n && busy_part >= 0 && u_dut.dispatch_valid[c] &&
          int'(u_dut.dispatch.job.part) == busy_part && u_dut.dispatch.job.opcode == OP_KG_MR_ROUND)
        busy_round_seen = 1'b1;
    end
  end

  // Keeps the busy partition's ring filled with signatures up to its quota. Two halves of one
  // key never run at once, so the signatures alternate between two keys to fill four cores.
  task automatic keep_busy(int p, int slots[2], key_fixture_t busy_keys[2], int key_count);
    int tag;
    int which = 0;
    while (busy_refill) begin
      if (tlm_pending(p) < quota_of[p]) begin
        while (tlm_pending(p) < quota_of[p]) begin
          crt_sign(p, 512, slots[which], random_below(busy_keys[which].modulus, 512), tag, 1'b0);
          which = (which + 1) % key_count;
        end
        doorbell(p);
      end
      repeat (500) @(posedge clk);
    end
  endtask

  // With one key the signatures hold at most two cores beside the generation's round, so the
  // cores are not all busy at the request. The run is kept because it once raised a design
  // assertion in the queue manager on the default build.
  task automatic test_kg_light_load(int bits, bit finish_generation, int key_count = 2,
                                    int heavy_slot = -1);
    key_fixture_t busy_keys[2];
    kg_request_t heavy;
    kg_request_t light;
    int tag;
    int slots[2] = '{SLOTS_PER_PART - 28, SLOTS_PER_PART - 14};
    longint bound;
    longint first;
    kg_setup(2);
    set_quota(0, 8);
    watchdog_limit = 400_000_000;
    stall_limit = 40_000_000;

    for (int k = 0; k < 2; k++) begin
      busy_keys[k] = keys[key_index(512, k)];
      import_key(0, busy_keys[k], slots[k], tag);
    end
    kg_wait(2_000_000, "imports of the busy partition's keys");

    busy_part = 0;
    if (heavy_slot >= 0) assign_slots(0, heavy_slot, rsa_slots(bits));
    heavy = rsa_keygen(0, bits, 3, heavy_slot);
    doorbell(0);
    busy_refill = 1'b1;
    fork
      keep_busy(0, slots, busy_keys, key_count);
    join_none
    while (!busy_round_seen) @(posedge clk);
    first = longint'(cycle);
    while (cores_busy() != int'(CFG.num_cores) && longint'(cycle) - first < 200_000)
      @(posedge clk);
    if (cores_busy() != int'(CFG.num_cores) && key_count > 1)
      fail("the busy partition does not hold every core");

    light_part = 1;
    light = ecc_keygen(1, CURVE_P256);
    light_doorbell = longint'(cycle);
    doorbell(1);
    while (light_dispatch < 0 && cycle < watchdog_limit - 1000) @(posedge clk);
    if (light_accept < 0) begin
      $display("top: the P-256 request shows no handshake to the scheduler, the doorbell is taken");
      light_accept = light_doorbell;
    end
    if (light_dispatch < 0) begin
      fail("the P-256 sub-job was never dispatched");
    end else begin
      first = first_free_after(light_accept);
      $display("top: light-load sub-job %0d cycles after the request, %0d after a core end",
               light_dispatch - light_accept, light_dispatch - first);
      // a dispatch before the latest ready cycle meets the bound whatever the cores do after it
      if (light_dispatch > light_accept + 40_000) begin
        bound = first_free_after(light_accept + 40_000) + 200;
        if (light_dispatch > bound)
          fail($sformatf("P-256 sub-job dispatched at %0d, request at %0d, bound %0d",
                         light_dispatch, light_accept, bound));
        else pass_check();
      end else begin
        pass_check();
      end
    end

    busy_refill = 1'b0;
    if (finish_generation) begin
      kg_wait(20_000_000, "generations under load");
      if (kg_returned(heavy)) check_public(heavy);
      if (kg_returned(light)) check_public(light);
    end else begin
      wait_done_part(1, 100_000_000);
      reset_partition(0);
    end
    check_pause(1);
  endtask

  task automatic wait_done_part(int p, longint unsigned limit);
    longint unsigned start = cycle;
    while (tlm_pending(p) != 0 && cycle - start < limit) begin
      repeat (50) @(posedge clk);
      consume(p);
    end
    if (tlm_pending(p) != 0) fail($sformatf("partition %0d still waits", p));
  endtask
