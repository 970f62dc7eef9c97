  // KEY GENERATION MODEL
  import "DPI-C" function void tlm_kg_enable(int on);
  import "DPI-C" function void tlm_set_expected_status(int part, int tag, int status);
  import "DPI-C" function void tlm_kg_clear();
  import "DPI-C" function void tlm_kg_stage(int buffer, int index, longint unsigned word);
  import "DPI-C" function int tlm_kg_rsa_check(int bits, longint unsigned e);
  import "DPI-C" function int tlm_kg_point_check(int curve);
  import "DPI-C" function int tlm_kg_ecdsa_check(int curve);
  import "DPI-C" function int tlm_kg_x25519_check();
  import "DPI-C" function string tlm_kg_message();

  typedef struct {
    int          part;
    int          tag;
    logic [7:0]  opcode;
    logic [7:0]  curve;
    int          bits;
    int          slot;
    longint      e;
    logic [39:0] dst;
    int          words;
  } kg_request_t;

  int kg_next_slot[NP];  // next free key slot of each partition

  // A partition runs one generation at a time, so every sub-job it finished since its last
  // record belongs to the request, and the record carries exactly their cycles.
  function automatic int match_keygen_record(int p, host_word_t word0, longint charged);
    longint held = 0;
    int runs = 0;
    for (int i = finished[p].size() - 1; i >= 0; i--) begin
      if (finished[p][i].opcode inside {OP_KG_MR_ROUND, OP_KG_RSA_PREP, OP_KG_ECC_PUBLIC}) begin
        held += finished[p][i].held;
        runs += finished[p][i].runs;
        finished[p].delete(i);
      end
    end
    if (held != charged) begin
      fail($sformatf("partition %0d tag %08h: generation charged %0d, its sub-jobs held %0d", p,
                     word0[31:0], charged, held));
      return -1;
    end
    pass_check();
    return runs;
  endfunction

  function automatic int rsa_slots(int bits);
    return 1 + 11 * ((bits + 1023) / 1024) + 2 * ((bits + 511) / 512);
  endfunction

  function automatic int public_words(logic [7:0] curve);
    return curve == CURVE_X25519 ? 4 : 2 * curve_words(curve);
  endfunction

  // REQUESTS
  function automatic kg_request_t rsa_keygen(int p, int bits, longint e, int slot = -1);
    desc_t desc = blank_desc(OP_RSA_KEYGEN, bits);
    kg_request_t request;
    host_word_t exponent[] = new[1];
    if (slot < 0) begin
      slot = SLOTS_PER_PART * p + kg_next_slot[p];
      kg_next_slot[p] += rsa_slots(bits);
    end
    exponent[0] = 64'(e);
    desc.slot = slot;
    desc.src[0] = place_words(p, exponent, 1);
    desc.dst[0] = result_buffer(p, bits / 64);
    request = '{p, 0, OP_RSA_KEYGEN, 8'h00, bits, slot, e, desc.dst[0], bits / 64};
    request.tag = queue_desc(p, desc, 0);
    return request;
  endfunction

  function automatic kg_request_t ecc_keygen(int p, logic [7:0] curve, int slot = -1);
    desc_t desc = ecc_desc(OP_ECC_KEYGEN, curve, 0);
    kg_request_t request;
    if (slot < 0) begin
      slot = SLOTS_PER_PART * p + kg_next_slot[p];
      kg_next_slot[p] += curve_slots(curve);
    end
    desc.slot = slot;
    desc.dst[0] = result_buffer(p, public_words(curve));
    request = '{p, 0, OP_ECC_KEYGEN, curve, curve_bits(curve), slot, 0, desc.dst[0],
                public_words(curve)};
    request.tag = queue_desc(p, desc, 0);
    return request;
  endfunction

  function automatic wide_t read_wide(logic [39:0] addr, int words);
    wide_t value = '0;
    for (int i = 0; i < words; i++) value[64*i+:64] = mem_read(addr + 40'(8 * i));
    return value;
  endfunction

  function automatic void stage_wide(int buffer, wide_t value, int words);
    for (int i = 0; i < words; i++) tlm_kg_stage(buffer, i, value[64*i+:64]);
  endfunction

  // A request that did not end with OK leaves its buffer as it was filled.
  function automatic bit kg_returned(kg_request_t request);
    if (tlm_expected_status(request.part, request.tag) != 0) begin
      for (int i = 0; i < request.words; i++) begin
        host_word_t seen = mem_read(request.dst + 40'(8 * i));
        if (seen !== (dst_fill | 64'(i))) begin
          fail($sformatf("partition %0d tag %08h: a failed generation wrote word %0d (%016h)",
                         request.part, request.tag, i, seen));
          return 1'b0;
        end
      end
      pass_check();
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // USE OF THE NEW RECORD
  // The private key never leaves the engine, so each key is checked by a job that uses it and
  // by libcrypto on the public part.
  typedef struct {
    kg_request_t request;
    int          tag;
    wide_t       operand;
    logic [39:0] dst[2];
  } kg_use_t;

  kg_use_t kg_uses[$];

  function automatic void use_record(kg_request_t request, int which);
    kg_use_t use_job;
    desc_t desc;
    int p = request.part;
    use_job.request = request;
    if (request.opcode == OP_RSA_KEYGEN) begin
      wide_t modulus = read_wide(request.dst, request.words);
      desc = blank_desc(OP_RSA_CRT_SIGN, request.bits);
      use_job.operand = random_below(modulus, request.bits);
      desc.src[0] = place_wide(p, use_job.operand, request.words);
      desc.dst[0] = result_buffer(p, request.words);
    end else if (request.curve == CURVE_X25519) begin
      desc = ecc_desc(OP_X25519, CURVE_X25519, 0);
      use_job.operand = x25519_publics[which%x25519_publics.size()];
      desc.src[0] = place_wide(p, use_job.operand, 4);
      desc.dst[0] = result_buffer(p, 4);
    end else begin
      desc = ecc_desc(OP_ECDSA_SIGN, request.curve, 0);
      use_job.operand = ecc_hash(request.curve, which);
      desc.src[0] = place_wide(p, use_job.operand, curve_words(request.curve));
      desc.dst[0] = result_buffer(p, curve_words(request.curve));
      desc.dst[1] = result_buffer(p, curve_words(request.curve));
    end
    desc.slot = request.slot;
    use_job.dst[0] = desc.dst[0];
    use_job.dst[1] = desc.dst[1];
    use_job.tag = queue_desc(p, desc, 0);
    kg_uses.push_back(use_job);
  endfunction

  function automatic void check_public(kg_request_t request);
    wide_t value = read_wide(request.dst, request.words);
    int w = curve_words(request.curve);
    tlm_kg_clear();
    if (request.opcode == OP_RSA_KEYGEN) begin
      if (value[request.bits-1] !== 1'b1 || (value >> request.bits) != 0)
        fail($sformatf("partition %0d tag %08h: N = %0h has not exactly %0d bits", request.part,
                       request.tag, value, request.bits));
      else pass_check();
    end else if (request.curve != CURVE_X25519) begin
      stage_wide(0, value, w);
      stage_wide(1, value >> (64 * w), w);
      if (tlm_kg_point_check(int'(request.curve)) != 0)
        fail($sformatf("partition %0d tag %08h: %s", request.part, request.tag,
                       tlm_kg_message()));
      else pass_check();
    end else if (value >= curve_p(CURVE_X25519)) begin
      fail($sformatf("partition %0d tag %08h: public u %0h is not below p", request.part,
                     request.tag, value));
    end else begin
      pass_check();
    end
  endfunction

  function automatic void check_use(kg_use_t use_job);
    kg_request_t request = use_job.request;
    wide_t public_part = read_wide(request.dst, request.words);
    int w = curve_words(request.curve);
    int failed;
    if (tlm_expected_status(request.part, use_job.tag) != 0) return;
    tlm_kg_clear();
    if (request.opcode == OP_RSA_KEYGEN) begin
      stage_wide(0, public_part, request.words);
      stage_wide(1, use_job.operand, request.words);
      stage_wide(2, read_wide(use_job.dst[0], request.words), request.words);
      failed = tlm_kg_rsa_check(request.bits, request.e);
    end else if (request.curve == CURVE_X25519) begin
      int peer = 0;
      foreach (x25519_publics[i]) if (x25519_publics[i] == use_job.operand) peer = i;
      stage_wide(0, public_part, 4);
      stage_wide(1, x25519_scalars[peer], 4);
      stage_wide(2, read_wide(use_job.dst[0], 4), 4);
      failed = tlm_kg_x25519_check();
    end else begin
      stage_wide(0, public_part, w);
      stage_wide(1, public_part >> (64 * w), w);
      stage_wide(2, use_job.operand, w);
      stage_wide(3, read_wide(use_job.dst[0], w), w);
      stage_wide(4, read_wide(use_job.dst[1], w), w);
      failed = tlm_kg_ecdsa_check(int'(request.curve));
    end
    if (failed != 0)
      fail($sformatf("partition %0d tag %08h on the record at slot %0d: %s", request.part,
                     use_job.tag, request.slot, tlm_kg_message()));
    else pass_check();
  endfunction

  task automatic kg_wait(longint unsigned limit, string what);
    wait_done(limit, what);
    foreach (kg_uses[i]) check_use(kg_uses[i]);
    kg_uses.delete();
  endtask

  // Generation, then two uses of every key that was made. The uses are left out after a
  // generation that went wrong, because their failures would only repeat it.
  task automatic generate_and_use(kg_request_t requests[$], string what, int errors_before = -1);
    if (errors_before < 0) errors_before = errors;
    for (int p = 0; p < int'(NP); p++) if (part_active[p]) doorbell(p);
    kg_wait(20_000_000, what);
    if (errors != errors_before) return;
    foreach (requests[i]) begin
      if (!kg_returned(requests[i])) continue;
      check_public(requests[i]);
      for (int k = 0; k < 2; k++) use_record(requests[i], 2 * i + k);
    end
    for (int p = 0; p < int'(NP); p++) if (part_active[p]) doorbell(p);
    kg_wait(10_000_000, {what, ", uses of the new keys"});
  endtask

  task automatic kg_setup(int parts);
    ecc_setup(parts, 4);
    tlm_kg_enable(1);
    watchdog_limit = 40_000_000;
    stall_limit = 6_000_000;
    for (int p = 0; p < parts; p++) kg_next_slot[p] = 0;
  endtask

  task automatic reset_partition(int target);
    logic [31:0] data;
    longint unsigned start;
    apb_write(REG_PART_RESET, 32'(1 << target));
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    in_part_reset[target] = 1'b1;
    start = cycle;
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (20) @(posedge clk);
    end while (!data[target] && cycle - start < 4_000_000);
    if (!data[target]) fail("PART_RESET_DONE never set");
    else pass_check();
    in_part_reset[target] = 1'b0;
    cq_enabled[target] = 1'b0;
    observe_part_reset_done(target);
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
  endtask

  // TESTS
  task automatic test_kg_rsa(longint e);
    kg_request_t requests[$];
    kg_setup(1);
    requests.push_back(rsa_keygen(0, 512, e));
    generate_and_use(requests, $sformatf("RSA-512 generation with e = %0d", e));
    check_pause(0);
  endtask

  task automatic test_kg_ecc(logic [7:0] curve);
    kg_request_t requests[$];
    kg_setup(1);
    requests.push_back(ecc_keygen(0, curve));
    generate_and_use(requests, "ECC generation");
    check_pause(0);
  endtask

  // Each partition has its own context, so both generations run at the same time.
  task automatic test_kg_two_parts();
    kg_request_t requests[$];
    kg_setup(2);
    requests.push_back(rsa_keygen(0, 512, 65537));
    requests.push_back(rsa_keygen(1, 512, 3));
    requests.push_back(ecc_keygen(1, CURVE_P256));
    generate_and_use(requests, "generations of two partitions");
    check_pause(0);
    check_pause(1);
  endtask

  // The reset lands in the target's first prime search, well before its Miller-Rabin rounds
  // end. The target writes no completion, and a later job naming its record finds no key.
  task automatic test_kg_part_reset();
    kg_request_t requests[$];
    kg_request_t lost;
    int target = 1;
    int errors_before;
    kg_setup(2);
    errors_before = errors;
    requests.push_back(rsa_keygen(0, 512, 65537));
    lost = rsa_keygen(target, 512, 65537);
    doorbell(0);
    doorbell(target);
    repeat (40_000) @(posedge clk);
    if (records_seen[target] != 0) fail("the target completed before its reset");
    reset_partition(target);
    generate_and_use(requests, "generation beside a partition reset", errors_before);
    if (records_seen[target] != 0) fail("the reset partition wrote a completion");
    else pass_check();

    next_tag[target] += 256;
    setup_partition(target, 2);
    use_record(lost, 0);
    if (tlm_expected_status(target, kg_uses[$].tag) != 8'h05)
      fail("the model does not expect KEY_SLOT for the reset partition's record");
    doorbell(target);
    kg_wait(2_000_000, "a job naming the reset partition's record");
    check_pause(target);
    resume(target);
    check_pause(0);
  endtask

  // A health failure during the draws ends the generation with ENTROPY, and its record holds
  // no key afterwards.
  task automatic test_kg_entropy();
    kg_request_t request;
    kg_setup(1);
    request = rsa_keygen(0, 512, 65537);
    doorbell(0);
    repeat (30_000) @(posedge clk);
    health_failure();
    tlm_set_expected_status(0, request.tag, 8'h0A);
    kg_wait(10_000_000, "generation under a health failure");
    void'(kg_returned(request));
    apb_write(REG_ENTROPY_CLEAR, 1);
    tlm_set_entropy_fail(0);

    use_record(request, 0);
    doorbell(0);
    kg_wait(2_000_000, "a job naming the failed record");
    check_pause(0);
    resume(0);
    repeat (100) @(posedge clk);
    check_pause(0);
  endtask

  // Records that would reach into slots of another partition, or beyond the store.
  task automatic test_kg_key_slot();
    kg_request_t request;
    kg_setup(2);
    request = rsa_keygen(0, 512, 65537, SLOTS_PER_PART - 4);
    doorbell(0);
    kg_wait(2_000_000, "RSA generation across the partition's last slot");
    void'(kg_returned(request));
    check_pause(0);
    resume(0);

    request = ecc_keygen(0, CURVE_P256, SLOTS_PER_PART);
    doorbell(0);
    kg_wait(2_000_000, "ECC generation into another partition's slots");
    void'(kg_returned(request));
    check_pause(0);
    resume(0);

    request = ecc_keygen(1, CURVE_X25519, 510);
    doorbell(1);
    kg_wait(2_000_000, "ECC generation past the end of the store");
    void'(kg_returned(request));
    check_pause(1);
    resume(1);
  endtask

  `include "tb_top_keygen_stream.svh"
  `include "tb_top_keygen_k2.svh"

  // TEST NAMES
  task automatic run_keygen_test(string name);
    case (name)
      "kg_stream_e65537": test_kg_stream_rsa("rsa512_e65537");
      "kg_stream_e3": test_kg_stream_rsa("rsa512_e3");
      "kg_stream_p256": test_kg_stream_ecc("p256");
      "kg_stream_x25519": test_kg_stream_ecc("x25519");
      "kg_long_rsa2048": test_kg_stream_rsa("rsa2048");
      "kg_long_rsa4096": test_kg_stream_rsa("rsa4096");
      "kg_long_p384": test_kg_stream_ecc("p384");
      "kg_long_p521": test_kg_stream_ecc("p521");
      "kg_rewrite_generation": test_kg_rewrite(REWRITE_GENERATION);
      "kg_rewrite_import": test_kg_rewrite(REWRITE_IMPORT);
      "kg_rewrite_zeroize": test_kg_rewrite(REWRITE_ZEROIZE);
      "kg_light_load": test_kg_light_load(512, 1'b1);
      "kg_light_load_long": test_kg_light_load(2048, 1'b0);
      "kg_light_load_one_key_long": test_kg_light_load(2048, 1'b0, 1);
      "kg_rsa_e65537": test_kg_rsa(65537);
      "kg_rsa_e3": test_kg_rsa(3);
      "kg_p256": test_kg_ecc(CURVE_P256);
      "kg_p384": test_kg_ecc(CURVE_P384);
      "kg_p521": test_kg_ecc(CURVE_P521);
      "kg_x25519": test_kg_ecc(CURVE_X25519);
      "kg_two_parts": test_kg_two_parts();
      "kg_part_reset": test_kg_part_reset();
      "kg_entropy": test_kg_entropy();
      "kg_key_slot": test_kg_key_slot();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
