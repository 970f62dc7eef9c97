  // KEY RECORD CLAIMS
  // Writers whose range meets another record, zeroizations of a slot inside a record, and
  // zeroizations that wait beside each other. The model predicts every record, and each result
  // that leaves the block is also checked by libcrypto.
  localparam logic [7:0] STATUS_KEY_SLOT = 8'h05;

  // The model must predict the case the test is built for, or the test proves nothing.
  function automatic void expect_prediction(int p, int tag, logic [7:0] status, string what);
    if (tlm_expected_status(p, tag) != int'(status))
      fail($sformatf("%s: the model predicts status %02h where the case needs %02h", what,
                     tlm_expected_status(p, tag), status));
    else pass_check();
  endfunction

  task automatic wait_pending(int p, int left, longint unsigned limit, string what);
    longint unsigned start = cycle;
    while (tlm_pending(p) > left && cycle - start < limit) begin
      repeat (50) @(posedge clk);
      consume(p);
    end
    if (tlm_pending(p) > left)
      fail($sformatf("%s: partition %0d still waits for %0d records", what, p,
                     tlm_pending(p) - left));
    else pass_check();
  endtask

  // A refused claim pauses the ring, which is resumed once its record is in.
  task automatic refused(int p, int tag, int left, string what);
    expect_prediction(p, tag, STATUS_KEY_SLOT, what);
    doorbell(p);
    wait_pending(p, left, 2_000_000, what);
    check_pause(p);
    resume(p);
  endtask

  function automatic bit record_done(int p, int tag);
    return record_cycle_of.exists({p[7:0], tag});
  endfunction

  function automatic void check_order(int p_first, int first, int p_second, int second,
                                      string what);
    bit [39:0] key_first = {p_first[7:0], first};
    bit [39:0] key_second = {p_second[7:0], second};
    if (!record_cycle_of.exists(key_first) || !record_cycle_of.exists(key_second))
      fail($sformatf("%s: a record is missing", what));
    else if (record_cycle_of[key_first] >= record_cycle_of[key_second])
      fail($sformatf("%s: records at cycles %0d and %0d", what, record_cycle_of[key_first],
                     record_cycle_of[key_second]));
    else pass_check();
  endfunction

  function automatic void check_running(int p, int tag, string what);
    if (record_done(p, tag)) fail($sformatf("%s: tag %08h has already completed", what, tag));
    else pass_check();
  endfunction

  task automatic expect_header(int slot, bit valid, string what);
    apb_expect(REG_KEY_OWNER_BASE + 12'(4 * slot), 32'h100, 32'(valid) << 8, what);
  endtask

  task automatic expect_no_alarm();
    apb_expect(REG_ALARM_CAUSE, 32'hF, 32'h0, "ALARM_CAUSE");
    apb_expect(REG_ALARM_PART, 32'hFFFF_FFFF, 32'h0, "ALARM_PART");
    if (alarm !== 1'b0) fail("alarm_o is high");
    else pass_check();
  endtask

  function automatic int queue_zeroize(int p, int slot);
    desc_t desc = blank_desc(OP_KEY_ZEROIZE, 0);
    desc.slot = slot;
    return queue_desc(p, desc, 0);
  endfunction

  function automatic int queue_rsa_import(int p, key_fixture_t key, int slot);
    desc_t desc = blank_desc(OP_RSA_IMPORT, key.bits);
    int half = (key.bits + 127) / 128;
    wide_t fields[5] = '{key.p, key.q, key.dp, key.dq, key.qinv};
    host_word_t words[];
    words = new[5 * half + 1];
    for (int f = 0; f < 5; f++)
      for (int i = 0; i < half; i++) words[f*half+i] = fields[f][64*i+:64];
    words[5*half] = key.e[63:0];
    desc.slot = slot;
    desc.src[0] = place_words(p, words, 5 * half + 1);
    return queue_desc(p, desc, 0);
  endfunction

  task automatic kr_wait(longint unsigned limit, string what);
    wait_done(limit, what);
    ecc_check_results();
    foreach (kg_uses[i]) check_use(kg_uses[i]);
    kg_uses.delete();
  endtask

  // LIBCRYPTO CHECKS
  // A result buffer is read only once the job's completion has arrived with OK, so a signature
  // that never completed is reported as lost and not as a wrong signature.
  function automatic bit completed_ok(int p, int tag, string what);
    bit [39:0] key = {p[7:0], tag};
    if (!record_cycle_of.exists(key)) begin
      fail($sformatf("%s, tag %08h: no completion arrived, so the result is not checked", what,
                     tag));
      return 1'b0;
    end
    if (record_status_of[key] != 0) begin
      fail($sformatf("%s, tag %08h: completed with status %02h, so the result is not checked",
                     what, tag, record_status_of[key]));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void ecdsa_libcrypto(int p, int tag, ecc_key_t key, wide_t hash,
                                          string what);
    int w = curve_words(key.curve);
    if (tlm_expected_status(p, tag) != 0) return;
    if (!completed_ok(p, tag, what)) return;
    tlm_kg_clear();
    stage_wide(0, key.x, w);
    stage_wide(1, key.y, w);
    stage_wide(2, hash, w);
    stage_wide(3, read_wide(40'(tlm_ecc_buffer_addr(p, tag, 0)), w), w);
    stage_wide(4, read_wide(40'(tlm_ecc_buffer_addr(p, tag, 1)), w), w);
    if (tlm_kg_ecdsa_check(int'(key.curve)) != 0)
      fail($sformatf("%s, tag %08h: %s", what, tag, tlm_kg_message()));
    else pass_check();
  endfunction

  function automatic void rsa_libcrypto(int p, int tag, key_fixture_t key, wide_t message,
                                        string what);
    int words = key.bits / 64;
    if (tlm_expected_status(p, tag) != 0) return;
    if (!completed_ok(p, tag, what)) return;
    tlm_kg_clear();
    stage_wide(0, key.modulus, words);
    stage_wide(1, message, words);
    stage_wide(2, read_wide(job_dst[{p[7:0], tag}], words), words);
    if (tlm_kg_rsa_check(key.bits, longint'(key.e[63:0])) != 0)
      fail($sformatf("%s, tag %08h: %s", what, tag, tlm_kg_message()));
    else pass_check();
  endfunction

  // ECC, USER FIRST
  // A P-256 record at h (slots h to h + 2) has a signature counted on it when an import with
  // header h + 2 and then a generation with header h + 1 are validated. Both are refused with
  // KEY_SLOT while the signature runs, and the record keeps its key.
  task automatic test_kr_overlap_ecc_user_first();
    int h = 8;
    ecc_key_t old_key;
    wide_t hashes[2];
    int signs[2];
    int tag;
    kg_request_t generation;
    kg_setup(1);
    old_key = ecc_key(CURVE_P256, 0);
    hashes[0] = ecc_hash(CURVE_P256, 0);
    hashes[1] = ecc_hash(CURVE_P256, 1);
    void'(ecc_import(0, CURVE_P256, h, old_key.d));
    doorbell(0);
    kr_wait(20_000_000, "import of the record");
    expect_header(h, 1'b1, "header of the record");

    signs[0] = ecc_sign(0, CURVE_P256, h, hashes[0]);
    tag = ecc_import(0, CURVE_P256, h + 2, ecc_key(CURVE_P256, 1).d);
    refused(0, tag, 1, "import with its header on the record's last slot");
    generation = ecc_keygen(0, CURVE_P256, h + 1);
    refused(0, generation.tag, 1, "generation with its header on the record's second slot");
    check_running(0, signs[0], "signature beside the refused writers");

    kr_wait(4_000_000, "signature beside the refused writers");
    ecdsa_libcrypto(0, signs[0], old_key, hashes[0], "signature beside the refused writers");
    void'(kg_returned(generation));
    expect_header(h, 1'b1, "header of the record after the refusals");
    expect_header(h + 1, 1'b0, "slot of the refused generation");
    expect_header(h + 2, 1'b0, "slot of the refused import");

    signs[1] = ecc_sign(0, CURVE_P256, h, hashes[1]);
    doorbell(0);
    kr_wait(4_000_000, "signature after the refusals");
    ecdsa_libcrypto(0, signs[1], old_key, hashes[1], "signature after the refusals");
    check_pause(0);
    expect_no_alarm();
  endtask

  // ECC, WRITER FIRST
  // An import at h + 2 waits for a signature queued ahead of it on its own record, and an import
  // at h, whose range reaches h + 2, is refused meanwhile. A generation at g is then validated
  // and an import whose range reaches g is refused. The first writers complete and their records
  // work.
  task automatic test_kr_overlap_ecc_writer_first();
    int h = 8;
    int g = 24;
    ecc_key_t old_key;
    ecc_key_t new_key;
    ecc_key_t other_key;
    wide_t hashes[2];
    int sign_old;
    int sign_new;
    int first;
    int tag;
    kg_request_t generation;
    kg_setup(1);
    set_quota(0, 8);
    old_key = ecc_key(CURVE_P256, 0);
    new_key = ecc_key(CURVE_P256, 1);
    other_key = ecc_key(CURVE_P256, 2);
    hashes[0] = ecc_hash(CURVE_P256, 2);
    hashes[1] = ecc_hash(CURVE_P256, 3);
    void'(ecc_import(0, CURVE_P256, h + 2, old_key.d));
    doorbell(0);
    kr_wait(20_000_000, "import of the first record");

    sign_old = ecc_sign(0, CURVE_P256, h + 2, hashes[0]);
    first = ecc_import(0, CURVE_P256, h + 2, new_key.d);
    tag = ecc_import(0, CURVE_P256, h, other_key.d);
    refused(0, tag, 2, "import whose range meets a record being written");
    check_running(0, first, "import held by a signature");

    generation = ecc_keygen(0, CURVE_P256, g);
    tag = ecc_import(0, CURVE_P256, g - 2, other_key.d);
    refused(0, tag, 3, "import whose range meets a generation's record");

    kr_wait(8_000_000, "the first writers");
    ecdsa_libcrypto(0, sign_old, old_key, hashes[0], "signature queued ahead of the import");
    check_order(0, sign_old, 0, first, "signature before the import that waits for it");
    expect_header(h, 1'b0, "slot of the refused import");
    expect_header(h + 2, 1'b1, "header of the imported record");
    expect_header(g - 2, 1'b0, "slot of the import refused beside the generation");
    expect_header(g, 1'b1, "header of the generated record");

    sign_new = ecc_sign(0, CURVE_P256, h + 2, hashes[1]);
    if (kg_returned(generation)) begin
      check_public(generation);
      use_record(generation, 0);
    end
    doorbell(0);
    kr_wait(4_000_000, "signatures on the new records");
    ecdsa_libcrypto(0, sign_new, new_key, hashes[1], "signature with the imported key");
    check_pause(0);
    expect_no_alarm();
  endtask

  // RSA, USER FIRST
  // Signatures on an RSA-512 record at h (slots h to h + 13) wait on chip, because partition
  // 1 holds both cores, while an import with its header inside the record, a generation whose
  // range covers it and an import whose range ends on its header are refused.
  task automatic test_kr_overlap_rsa_user_first();
    int h = 20;
    key_fixture_t old_key;
    key_fixture_t new_key;
    wide_t messages[4];
    int signs[4];
    int tag;
    kg_request_t generation;
    kg_setup(2);
    set_quota(0, 8);
    old_key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];
    for (int i = 0; i < 4; i++) messages[i] = random_below(old_key.modulus, 512);
    import_key(0, old_key, h, tag);
    kr_wait(2_000_000, "import of the record");
    expect_header(h, 1'b1, "header of the record");

    hold_cores(1);
    for (int i = 0; i < 3; i++) crt_sign(0, 512, h, messages[i], signs[i], 1'b0);
    tag = queue_rsa_import(0, new_key, h + 5);
    refused(0, tag, 3, "import with its header inside the record");
    generation = rsa_keygen(0, 512, 65537, h - 7);
    refused(0, generation.tag, 3, "generation whose range covers the record's header");
    tag = queue_rsa_import(0, new_key, h - 13);
    refused(0, tag, 3, "import whose range ends on the record's header");
    for (int i = 0; i < 3; i++) check_running(0, signs[i], "signature queued beside the writers");

    kr_wait(4_000_000, "signatures beside the refused writers");
    for (int i = 0; i < 3; i++)
      rsa_libcrypto(0, signs[i], old_key, messages[i], "signature beside the refused writers");
    void'(kg_returned(generation));
    expect_header(h, 1'b1, "header of the record after the refusals");
    expect_header(h + 5, 1'b0, "slot of the refused import");
    expect_header(h - 7, 1'b0, "slot of the refused generation");
    expect_header(h - 13, 1'b0, "slot of the import that ends on the header");

    crt_sign(0, 512, h, messages[3], signs[3]);
    kr_wait(2_000_000, "signature after the refusals");
    rsa_libcrypto(0, signs[3], old_key, messages[3], "signature after the refusals");
    check_pause(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // RSA, WRITER FIRST
  // An import at h waits for a signature queued ahead of it, and writers whose ranges meet the
  // record it writes are refused meanwhile. A generation at g is then validated, and an import
  // whose range covers g is refused while the generation runs.
  task automatic test_kr_overlap_rsa_writer_first();
    int h = 20;
    int g = 40;
    key_fixture_t old_key;
    key_fixture_t new_key;
    wide_t messages[2];
    int sign_old;
    int sign_new;
    int first;
    int tag;
    kg_request_t refused_generation;
    kg_request_t generation;
    kg_setup(2);
    set_quota(0, 8);
    old_key = keys[key_index(512, 0)];
    new_key = keys[key_index(512, 1)];
    messages[0] = random_below(old_key.modulus, 512);
    messages[1] = random_below(new_key.modulus, 512);
    import_key(0, old_key, h, tag);
    kr_wait(2_000_000, "import of the record");

    hold_cores(1);
    crt_sign(0, 512, h, messages[0], sign_old, 1'b0);
    first = queue_rsa_import(0, new_key, h);
    tag = queue_rsa_import(0, old_key, h + 7);
    refused(0, tag, 2, "import with its header inside a record being written");
    tag = queue_rsa_import(0, old_key, h + 13);
    refused(0, tag, 2, "import with its header on the last slot of a record being written");
    refused_generation = rsa_keygen(0, 512, 3, h - 13);
    refused(0, refused_generation.tag, 2, "generation whose range ends on the written header");
    check_running(0, first, "import held by a signature");

    kr_wait(4_000_000, "signature and the import that waits for it");
    rsa_libcrypto(0, sign_old, old_key, messages[0], "signature queued ahead of the import");
    check_order(0, sign_old, 0, first, "signature before the import that waits for it");
    void'(kg_returned(refused_generation));
    expect_header(h, 1'b1, "header of the imported record");
    expect_header(h + 7, 1'b0, "slot of the import refused inside the record");
    expect_header(h + 13, 1'b0, "slot of the import refused on the last slot");
    expect_header(h - 13, 1'b0, "slot of the refused generation");

    generation = rsa_keygen(0, 512, 65537, g);
    doorbell(0);
    repeat (2_000) @(posedge clk);
    tag = queue_rsa_import(0, old_key, g - 5);
    refused(0, tag, 1, "import whose range covers a generation's header");
    check_running(0, generation.tag, "generation beside the refused import");

    crt_sign(0, 512, h, messages[1], sign_new, 1'b0);
    doorbell(0);
    kr_wait(20_000_000, "generation and a signature with the imported key");
    rsa_libcrypto(0, sign_new, new_key, messages[1], "signature with the imported key");
    expect_header(g - 5, 1'b0, "slot of the import refused beside the generation");
    if (kg_returned(generation)) begin
      expect_header(g, 1'b1, "header of the generated record");
      check_public(generation);
      use_record(generation, 0);
      doorbell(0);
      kr_wait(2_000_000, "signature with the generated key");
    end
    check_pause(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // ZEROIZATION OF ONE RECORD
  // An RSA-512 record at h, a P-256 record right after it at e and a second RSA-512 record
  // right after that at r. A zeroization naming a slot inside a record is refused and leaves it
  // valid. A zeroization of a whole record completes while its neighbour is in use, and the
  // neighbour stays usable.
  task automatic test_kr_overlap_zeroize();
    int h = 8;
    int e = 22;
    int r = 25;
    key_fixture_t rsa_key;
    key_fixture_t neighbour_key;
    ecc_key_t ecc_record_key;
    wide_t messages[4];
    wide_t hashes[2];
    int signs[4];
    int ecc_signs[2];
    int zeroizations[2];
    int tag;
    kg_setup(2);
    set_quota(0, 8);
    rsa_key = keys[key_index(512, 0)];
    neighbour_key = keys[key_index(512, 1)];
    ecc_record_key = ecc_key(CURVE_P256, 0);
    for (int i = 0; i < 4; i++) messages[i] = random_below(neighbour_key.modulus, 512);
    hashes[0] = ecc_hash(CURVE_P256, 0);
    hashes[1] = ecc_hash(CURVE_P256, 1);
    import_key(0, rsa_key, h, tag);
    void'(ecc_import(0, CURVE_P256, e, ecc_record_key.d));
    import_key(0, neighbour_key, r, tag);
    kr_wait(20_000_000, "imports of three adjacent records");

    // slots inside the records
    tag = queue_zeroize(0, h + 5);
    refused(0, tag, 0, "zeroization of a slot inside an RSA record");
    tag = queue_zeroize(0, h + 13);
    refused(0, tag, 0, "zeroization of the last slot of an RSA record");
    tag = queue_zeroize(0, e + 1);
    refused(0, tag, 0, "zeroization of a slot inside an ECC record");
    expect_header(h, 1'b1, "RSA record after the refused zeroizations");
    expect_header(e, 1'b1, "ECC record after the refused zeroization");
    crt_sign(0, 512, h, random_below(rsa_key.modulus, 512), tag);
    kr_wait(2_000_000, "signature on the RSA record after the refused zeroizations");

    // the RSA record while its ECC neighbour signs
    ecc_signs[0] = ecc_sign(0, CURVE_P256, e, hashes[0]);
    zeroizations[0] = queue_zeroize(0, h);
    doorbell(0);
    wait_pending(0, 1, 400_000, "zeroization beside a running signature");
    kr_wait(4_000_000, "signature on the neighbour of the zeroized record");
    check_order(0, zeroizations[0], 0, ecc_signs[0], "zeroization before the neighbour's signature");
    ecdsa_libcrypto(0, ecc_signs[0], ecc_record_key, hashes[0],
                    "signature on the neighbour of the zeroized record");
    expect_header(h, 1'b0, "zeroized RSA record");
    expect_header(e, 1'b1, "ECC neighbour of the zeroized record");

    // the ECC record while signatures on its RSA neighbour wait on chip
    hold_cores(1);
    for (int i = 0; i < 3; i++) crt_sign(0, 512, r, messages[i], signs[i], 1'b0);
    zeroizations[1] = queue_zeroize(0, e);
    doorbell(0);
    wait_pending(0, 3, 400_000, "zeroization beside queued signatures");
    kr_wait(4_000_000, "signatures on the neighbour of the zeroized record");
    for (int i = 0; i < 3; i++)
      check_order(0, zeroizations[1], 0, signs[i], "zeroization before the neighbour's signature");
    for (int i = 0; i < 3; i++)
      rsa_libcrypto(0, signs[i], neighbour_key, messages[i],
                    "signature on the neighbour of the zeroized record");
    expect_header(e, 1'b0, "zeroized ECC record");
    expect_header(r, 1'b1, "RSA neighbour of the zeroized record");

    // the zeroized records refuse their users, the neighbour signs
    ecc_signs[1] = ecc_sign(0, CURVE_P256, e, hashes[1]);
    refused(0, ecc_signs[1], 0, "signature on the zeroized ECC record");
    crt_sign(0, 512, h, random_below(rsa_key.modulus, 512), tag, 1'b0);
    refused(0, tag, 0, "signature on the zeroized RSA record");
    crt_sign(0, 512, r, messages[3], signs[3]);
    kr_wait(2_000_000, "signature on the remaining record");
    rsa_libcrypto(0, signs[3], neighbour_key, messages[3], "signature on the remaining record");
    check_pause(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // ZEROIZATIONS THAT WAIT BESIDE EACH OTHER
  // Partition 0 zeroizes records that its own long signatures still use, and partition 1 then
  // zeroizes an idle record of its own. The idle zeroization must complete while the signatures
  // run, and each waiting zeroization after the users of its record. In the second round two
  // P-256 signatures hold both cores, an RSA signature waits for a core, and three zeroizations
  // of partition 0 wait for them. Partition 1's zeroization and a signature refused at validation
  // must complete meanwhile, and partition 0's SQ_HEAD must pass the descriptor queued behind the
  // waiting zeroizations.
  task automatic test_kr_zeroize_beside();
    int ecc_slots[3] = '{0, 3, 6};
    int rsa_slot = 16;
    int idle_slots[2] = '{SLOTS_PER_PART, SLOTS_PER_PART + 16};
    int empty_slot = SLOTS_PER_PART + 40;
    key_fixture_t key;
    ecc_key_t ecc_keys_used[3];
    wide_t hashes[3];
    int signs[3];
    int crt;
    int waiting[4];
    int idle[2];
    int modexps[2];
    int tag;
    kg_setup(2);
    set_quota(0, 8);
    set_quota(1, 8);
    key = keys[key_index(512, 0)];
    for (int i = 0; i < 3; i++) begin
      ecc_keys_used[i] = ecc_key(CURVE_P256, i);
      hashes[i] = ecc_hash(CURVE_P256, i);
      void'(ecc_import(0, CURVE_P256, ecc_slots[i], ecc_keys_used[i].d));
    end
    import_key(0, key, rsa_slot, tag);
    for (int i = 0; i < 2; i++) import_key(1, key, idle_slots[i], tag);
    kr_wait(20_000_000, "imports");

    // one zeroization waits for a signature
    signs[0] = ecc_sign(0, CURVE_P256, ecc_slots[0], hashes[0]);
    waiting[0] = queue_zeroize(0, ecc_slots[0]);
    doorbell(0);
    repeat (5_000) @(posedge clk);
    idle[0] = queue_zeroize(1, idle_slots[0]);
    doorbell(1);
    wait_pending(1, 0, 400_000, "zeroization of an idle record beside a waiting one");
    check_running(0, signs[0], "signature whose record waits for zeroization");
    check_running(0, waiting[0], "zeroization that waits for a signature");
    kr_wait(4_000_000, "signature and the zeroization that waits for it");
    ecdsa_libcrypto(0, signs[0], ecc_keys_used[0], hashes[0], "signature ahead of the zeroization");
    check_order(0, signs[0], 0, waiting[0], "signature before the zeroization of its record");

    // three zeroizations wait, and both partitions go on
    for (int i = 1; i < 3; i++) signs[i] = ecc_sign(0, CURVE_P256, ecc_slots[i], hashes[i]);
    crt_sign(0, 512, rsa_slot, random_below(key.modulus, 512), crt, 1'b0);
    for (int i = 1; i < 3; i++) waiting[i] = queue_zeroize(0, ecc_slots[i]);
    waiting[3] = queue_zeroize(0, rsa_slot);
    short_modexp(0, modexps[0], 1'b0);
    doorbell(0);
    repeat (5_000) @(posedge clk);
    idle[1] = queue_zeroize(1, idle_slots[1]);
    short_modexp(1, modexps[1], 1'b0);
    crt_sign(1, 512, empty_slot, random_below(key.modulus, 512), tag, 1'b0);
    expect_prediction(1, tag, STATUS_KEY_SLOT, "signature on an empty slot");
    doorbell(1);
    wait_pending(1, 1, 400_000, "partition 1 beside three waiting zeroizations");
    for (int i = 1; i < 4; i++) check_running(0, waiting[i], "zeroization that waits");
    page_expect(0, PG_SQ_HEAD, 32'hFFF, 32'(sq_tail[0]), "SQ_HEAD behind waiting zeroizations");
    check_pause(1);
    resume(1);
    kr_wait(8_000_000, "signatures and the zeroizations that wait for them");
    for (int i = 1; i < 3; i++) begin
      ecdsa_libcrypto(0, signs[i], ecc_keys_used[i], hashes[i], "signature ahead of a zeroization");
      check_order(0, signs[i], 0, waiting[i], "signature before the zeroization of its record");
    end
    check_order(0, crt, 0, waiting[3], "RSA signature before the zeroization of its record");
    check_order(1, idle[1], 0, signs[1], "idle zeroization before the signatures end");
    for (int i = 0; i < 3; i++) expect_header(ecc_slots[i], 1'b0, "zeroized ECC record");
    expect_header(rsa_slot, 1'b0, "zeroized RSA record");
    for (int i = 0; i < 2; i++) expect_header(idle_slots[i], 1'b0, "zeroized idle record");
    check_pause(0);
    check_pause(1);
    expect_no_alarm();
  endtask

  // STAGING DURING A GENERATION
  // A generation holds no staging while it runs, so public RSA-2048 exponentiations queued
  // behind it, 65 staged words each and far more than the staging region in all, complete before
  // it does.
  task automatic test_kg_staging_full();
    kg_request_t generation;
    wide_t modulus;
    int tags[7];
    kg_setup(1);
    set_quota(0, 8);
    generation = rsa_keygen(0, 512, 65537);
    doorbell(0);
    repeat (20_000) @(posedge clk);
    foreach (tags[j]) begin
      for (int i = 0; i < 64; i++) modulus[32*i+:32] = $urandom;
      modulus[2047] = 1'b1;
      modulus[0] = 1'b1;
      modexp(0, 2048, random_below(modulus, 2048), 65537, 17, modulus, tags[j], 1'b0);
    end
    doorbell(0);
    wait_pending(0, 1, 4_000_000, "exponentiations during the generation");
    check_running(0, generation.tag, "generation beside the exponentiations");
    kr_wait(20_000_000, "generation");
    foreach (tags[j])
      check_order(0, tags[j], 0, generation.tag, "exponentiation before the generation");
    if (kg_returned(generation)) begin
      check_public(generation);
      use_record(generation, 0);
      doorbell(0);
      kr_wait(2_000_000, "signature with the generated key");
    end
    check_pause(0);
    expect_no_alarm();
  endtask
