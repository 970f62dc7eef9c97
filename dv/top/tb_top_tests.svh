  // FIXTURES
  // Keys and Miller-Rabin candidates made by the fixture script at test time.
  typedef logic [2047:0] wide_t;

  typedef struct {
    int    bits;
    wide_t p, q, dp, dq, qinv, d, modulus, e, p_multiple;
  } key_fixture_t;

  typedef struct {
    int    bits;
    int    prime;
    wide_t w, a;
  } mr_fixture_t;

  key_fixture_t keys[$];
  key_fixture_t composite_keys[$];  // p composite, otherwise consistent
  mr_fixture_t  mr_cases[$];
  mr_fixture_t  deep_cases[$];  // w - 1 divisible by 2^65

  task automatic load_fixtures();
    string path;
    int fd;
    int kind;
    int bits;
    if (!$value$plusargs("fixtures=%s", path)) begin
      fail("no +fixtures= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open fixtures %s", path));
      return;
    end
    while ($fscanf(fd, "%d %d", kind, bits) == 2) begin
      if (kind == 1 || kind == 3) begin
        key_fixture_t key;
        key.bits = bits;
        void'($fscanf(fd, "%h %h %h %h %h %h %h %h %h", key.p, key.q, key.dp, key.dq, key.qinv,
                      key.d, key.modulus, key.e, key.p_multiple));
        if (kind == 1) keys.push_back(key);
        else composite_keys.push_back(key);
      end else begin
        mr_fixture_t mr;
        mr.bits = bits;
        void'($fscanf(fd, "%d %h %h", mr.prime, mr.w, mr.a));
        if (kind == 4) deep_cases.push_back(mr);
        else mr_cases.push_back(mr);
      end
    end
    $fclose(fd);
    if (keys.size() < 4 || mr_cases.size() < 8)
      fail($sformatf("fixtures %s: %0d keys and %0d Miller-Rabin cases", path, keys.size(),
                     mr_cases.size()));
  endtask

  function automatic int key_index(int bits, int which);
    foreach (keys[i]) begin
      if (keys[i].bits == bits) begin
        if (which == 0) return i;
        which--;
      end
    end
    return 0;
  endfunction

  // the which-th Miller-Rabin case of a size, wrapping
  function automatic mr_fixture_t mr_case(int bits, int which);
    mr_fixture_t found[$];
    foreach (mr_cases[i]) if (mr_cases[i].bits == bits) found.push_back(mr_cases[i]);
    return found[which % found.size()];
  endfunction

  function automatic logic [39:0] place_wide(int p, wide_t value, int count);
    host_word_t words[];
    words = new[count];
    for (int i = 0; i < count; i++) words[i] = value[64*i+:64];
    return place_words(p, words, count);
  endfunction

  function automatic wide_t random_below(wide_t limit, int bits);
    wide_t value = '0;
    for (int i = 0; i < bits / 32; i++) value[32*i+:32] = $urandom;
    value[bits-1] = 1'b0;
    return value % limit;
  endfunction

  // STALL LIMIT
  // A job holds its core for up to its charge with no record arriving, which at two PEs is longer
  // than the base limit for a 1,024-bit exponent. Every builder below raises the stall limit of
  // wait_done to the model's charge of its job on top of the base, which covers the bus and host.
  localparam longint unsigned BASE_STALL_LIMIT = 400_000;

  longint unsigned queued_charge = 0;

  function automatic void cover_stall(int p, int tag);
    longint unsigned needed = BASE_STALL_LIMIT + tlm_expected_charge(p, tag);
    if (needed > stall_limit) stall_limit = needed;
    queued_charge += tlm_expected_charge(p, tag);
  endfunction

  // The charges queued since the last call, run one after another, bound a whole wait on any
  // build. The test's own figure stays the lower bound.
  function automatic longint unsigned work_limit(longint unsigned floor);
    longint unsigned needed = BASE_STALL_LIMIT + queued_charge;
    queued_charge = 0;
    return needed > floor ? needed : floor;
  endfunction

  // JOB BUILDERS
  task automatic modexp(int p, int bits, wide_t base, wide_t exponent, int exp_bits,
                        wide_t modulus, output int tag, input bit ring = 1'b1);
    desc_t desc = blank_desc(OP_RSA_MODEXP, bits);
    desc.flags = 8'h01;
    desc.exp_bits = exp_bits;
    desc.src[0] = place_wide(p, base, bits / 64);
    desc.src[1] = place_wide(p, exponent, (exp_bits + 63) / 64);
    desc.src[2] = place_wide(p, modulus, bits / 64);
    desc.dst[0] = result_buffer(p, bits / 64);
    tag = queue_desc(p, desc, bits / 64);
    cover_stall(p, tag);
    if (ring) doorbell(p);
  endtask

  task automatic mr_round(int p, mr_fixture_t mr, bit is_public, output int tag,
                          input bit ring = 1'b1);
    desc_t desc = blank_desc(OP_RSA_MR_ROUND, mr.bits);
    desc.flags = 8'(is_public);
    desc.src[0] = place_wide(p, mr.w, mr.bits / 64);
    desc.src[1] = place_wide(p, mr.a, mr.bits / 64);
    tag = queue_desc(p, desc, 0);
    cover_stall(p, tag);
    if (ring) doorbell(p);
  endtask

  // The blob is p, q, dp, dq, qinv, d, N and e, back to back, or without d and N when the import
  // computes N. A corrupt blob has an even e.
  task automatic import_key(int p, key_fixture_t key, int slot, output int tag,
                            input bit corrupt = 1'b0);
    desc_t desc = blank_desc(OP_RSA_IMPORT, key.bits);
    int half = import_computes_n ? (key.bits + 127) / 128 : key.bits / 128;
    int full = key.bits / 64;
    int count = import_computes_n ? 6 : 8;
    int total = import_computes_n ? 5 * half + 1 : 5 * half + 2 * full + 1;
    host_word_t words[];
    int at = 0;
    wide_t fields[8];
    int sizes[8];
    if (import_computes_n) begin
      fields = '{key.p, key.q, key.dp, key.dq, key.qinv, key.e, '0, '0};
      sizes = '{half, half, half, half, half, 1, 0, 0};
    end else begin
      fields = '{key.p, key.q, key.dp, key.dq, key.qinv, key.d, key.modulus, key.e};
      sizes = '{half, half, half, half, half, full, full, 1};
    end
    if (corrupt) fields[count-1][0] = 1'b0;
    words = new[total];
    for (int f = 0; f < count; f++) begin
      for (int i = 0; i < sizes[f]; i++) words[at+i] = fields[f][64*i+:64];
      at += sizes[f];
    end
    desc.slot = slot;
    desc.src[0] = place_words(p, words, total);
    tag = queue_desc(p, desc, 0);
    cover_stall(p, tag);
    doorbell(p);
  endtask

  task automatic crt_sign(int p, int bits, int slot, wide_t message, output int tag,
                          input bit ring = 1'b1);
    desc_t desc = blank_desc(OP_RSA_CRT_SIGN, bits);
    desc.slot = slot;
    desc.src[0] = place_wide(p, message, bits / 64);
    desc.dst[0] = result_buffer(p, bits / 64);
    tag = queue_desc(p, desc, bits / 64);
    cover_stall(p, tag);
    if (ring) doorbell(p);
  endtask

  task automatic zeroize(int p, int slot, output int tag);
    desc_t desc = blank_desc(OP_KEY_ZEROIZE, 0);
    desc.slot = slot;
    submit(p, desc, 0, tag);
  endtask

  task automatic assign_slots(int p, int first, int count);
    for (int s = first; s < first + count; s++) set_owner(s, p, 1'b1);
  endtask

  // A 512-bit modexp with a two-bit exponent, the shortest job a core runs.
  task automatic short_modexp(int p, output int tag, input bit ring = 1'b1);
    key_fixture_t key = keys[key_index(512, 0)];
    modexp(p, 512, random_below(key.modulus, 512), 3, 2, key.modulus, tag, ring);
  endtask

  // An owner change zeroizes the slot first, and BUSY stays set until it has.
  task automatic wait_owner_idle(int slot);
    logic [31:0] data;
    int polls = 0;
    do begin
      apb_read(REG_KEY_OWNER_BASE + 12'(4 * slot), data);
      polls++;
    end while (data[31] && polls < 2000);
    if (data[31]) fail($sformatf("KEY_OWNER[%0d] stays busy", slot));
  endtask

  // SMOKE
  task automatic test_smoke();
    logic [31:0] data;
    logic [1:0] resp;
    bit slverr;
    logic [31:0] build_value;
    int owner_slots[4] = '{0, 1, 255, 511};
    logic [11:0] unmapped[6] = '{12'h034, 12'h03C, 12'h080, 12'h0FC, 12'h400, 12'h7FC};
    logic [11:0] page_holes[6] = '{12'h014, 12'h038, 12'h04C, 12'h064, 12'h100, 12'hFFC};
    logic [11:0] page_regs[12] = '{PG_SQ_BASE_LO, PG_SQ_TAIL, PG_SQ_HEAD, PG_CQ_BASE_LO,
                                   PG_CQ_HEAD, PG_CQ_TAIL, PG_CTRL, PG_STATUS, PG_IRQ_ENABLE,
                                   PG_IRQ_STATUS, PG_OVF_COUNT, PG_OVF_DATA0};
    build_value = 32'(CFG.num_cores) | (32'(CFG.num_pe) << 4) | (32'(NP) << 8) |
        (32'(CFG.max_operand_bits / 1024) << 12);

    // reset values
    apb_expect(REG_ID, '1, SRG_ID_VALUE, "ID");
    apb_expect(REG_BUILD, 32'hFFFF, build_value, "BUILD");
    apb_expect(REG_CTRL, '1, 0, "CTRL");
    apb_expect(REG_STATUS, '1, 0, "STATUS");
    apb_expect(REG_ALARM_CAUSE, '1, 0, "ALARM_CAUSE");
    apb_expect(REG_ENTROPY_STATUS, '1, 0, "ENTROPY_STATUS");
    apb_expect(REG_PART_RESET, '1, 0, "PART_RESET");
    apb_expect(REG_PART_RESET_DONE, '1, 0, "PART_RESET_DONE");
    apb_expect(REG_BASE_QUANTUM, '1, 4096, "BASE_QUANTUM");
    apb_expect(REG_ALARM_PART, '1, 0, "ALARM_PART");
    for (int p = 0; p < int'(NP); p++) begin
      apb_expect(REG_WEIGHT_BASE + 12'(4 * p), '1, 1, "WEIGHT");
      apb_expect(REG_QUOTA_BASE + 12'(4 * p), '1, 8, "QUOTA");
    end
    foreach (owner_slots[i])
      apb_expect(REG_KEY_OWNER_BASE + 12'(4 * owner_slots[i]), '1, 0, "KEY_OWNER");

    // APB and page accesses in the same cycles
    fork
      apb_expect(REG_BASE_QUANTUM, '1, 4096, "BASE_QUANTUM beside a page access");
      page_expect(0, PG_CQ_TAIL, '1, 0, "CQ_TAIL beside an APB access");
    join

    // unmapped management addresses
    foreach (unmapped[i]) begin
      apb_access(1'b0, unmapped[i], '0, data, slverr);
      if (!slverr) fail($sformatf("APB read %03h: no PSLVERR", unmapped[i]));
      else pass_check();
      apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, data, slverr);
      if (!slverr) fail($sformatf("APB write %03h: no PSLVERR", unmapped[i]));
      else pass_check();
    end
    apb_expect(REG_CTRL, '1, 0, "CTRL after unmapped writes");

    // read-write fields
    apb_write(REG_CTRL, 32'hFFFF_FFFF);
    apb_expect(REG_CTRL, '1, 1, "CTRL");
    apb_write(REG_CTRL, 0);
    apb_write(REG_BASE_QUANTUM, 32'hFF12_3456);
    apb_expect(REG_BASE_QUANTUM, '1, 32'h0012_3456, "BASE_QUANTUM");
    apb_write(REG_BASE_QUANTUM, 4096);
    apb_write(REG_WEIGHT_BASE + 4, 32'h0000_01F5);
    apb_expect(REG_WEIGHT_BASE + 4, '1, 32'hF5, "WEIGHT[1]");
    apb_write(REG_QUOTA_BASE + 4, 3);
    apb_expect(REG_QUOTA_BASE + 4, '1, 3, "QUOTA[1]");
    apb_write(REG_WINDOW_BASE + 12'h010, 32'h1234_5678);
    apb_expect(REG_WINDOW_BASE + 12'h010, '1, 32'h1234_5678, "WIN_BASE_LO[0][1]");
    apb_write(REG_WINDOW_BASE + 12'h01C, 32'hFFFF_FFFF);
    apb_expect(REG_WINDOW_BASE + 12'h01C, '1, 32'h0003_00FF, "WIN_LIMIT_HI[0][1]");
    apb_write(REG_KEY_OWNER_BASE + 12'd40, 32'h7FFF_FE80 | 32'(NP - 1));
    apb_expect(REG_KEY_OWNER_BASE + 12'd40, 32'h8000_01FF, 32'h0000_0080 | 32'(NP - 1),
               "KEY_OWNER[10]");
    if (NP < 8) begin
      apb_access(1'b1, REG_KEY_OWNER_BASE + 12'd44, 32'h80 | 32'(NP), data, slverr);
      if (!slverr) fail("KEY_OWNER write of an owner beyond the build: no PSLVERR");
      else pass_check();
    end
    apb_write(REG_KEY_OWNER_BASE + 12'd40, 0);
    wait_owner_idle(10);
    apb_expect(REG_KEY_OWNER_BASE + 12'd40, 32'h8000_0087, 0, "KEY_OWNER[10] cleared");

    // partition pages
    for (int p = 0; p < int'(NP); p++) begin
      foreach (page_regs[i])
        page_expect(p, page_regs[i], '1, 0, $sformatf("offset %03h after reset", page_regs[i]));
    end
    foreach (page_holes[i]) begin
      page_access_read(15'(page_holes[i]), data, resp);
      if (resp != 2'b10)
        fail($sformatf("page 0 read %03h: response %0d, not SLVERR", page_holes[i], resp));
      else pass_check();
      page_access_write(15'(4096 + int'(page_holes[i])), 32'hFFFF_FFFF, resp);
      if (resp != 2'b10)
        fail($sformatf("page 1 write %03h: response %0d, not SLVERR", page_holes[i], resp));
      else pass_check();
    end
    if (NP < 8) begin
      page_access_read(15'(4096 * 7 + int'(PG_CTRL)), data, resp);
      if (resp != 2'b10) fail($sformatf("page 7 of %0d partitions: response %0d", NP, resp));
      else pass_check();
      page_access_write(15'(4096 * NP + int'(PG_CTRL)), 1, resp);
      if (resp != 2'b10) fail($sformatf("page %0d of %0d partitions: response %0d", NP, NP, resp));
      else pass_check();
    end

    // ring registers hold while enabled
    page_write(0, PG_SQ_SIZE, 6);
    page_write(0, PG_SQ_BASE_LO, 32'h0000_1021);
    page_expect(0, PG_SQ_BASE_LO, 32'hFFFF_FFC0, 32'h0000_1000, "SQ_BASE_LO");
    page_write(0, PG_CTRL, 1);
    page_access_write(15'(PG_SQ_SIZE), 3, resp);
    if (resp != 2'b10) fail($sformatf("SQ_SIZE write while enabled: response %0d", resp));
    page_access_write(15'(PG_SQ_BASE_LO), 32'h0000_2000, resp);
    if (resp != 2'b10) fail($sformatf("SQ_BASE_LO write while enabled: response %0d", resp));
    page_expect(0, PG_SQ_SIZE, '1, 6, "SQ_SIZE written while enabled");
    page_expect(0, PG_SQ_BASE_LO, 32'hFFFF_FFC0, 32'h0000_1000,
                "SQ_BASE_LO written while enabled");
    page_write(0, PG_RESUME, 1);
    page_expect(0, PG_STATUS, 32'hFFFF, 0, "STATUS after RESUME while not paused");
    page_write(0, PG_CTRL, 0);
    page_write(0, PG_SQ_BASE_LO, 0);
    page_expect(0, PG_CTRL, '1, 0, "CTRL");
    if (irq !== '0 || alarm !== 1'b0) fail("interrupt or alarm raised by register accesses");
  endtask

  // ONE MODEXP END TO END
  task automatic test_modexp_one();
    int tag;
    key_fixture_t key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    setup_partition(0, 1);
    modexp(0, 512, random_below(key.modulus, 512), key.e, 17, key.modulus, tag);
    wait_done(400_000, "modexp");
    check_heads(0);
    check_pause(0);
    page_expect(0, PG_IRQ_STATUS, 32'h7, 32'h1, "IRQ_STATUS completion");
    if (irq[0] !== 1'b1) fail("irq_o[0] low with the completion bit enabled and set");
    page_write(0, PG_IRQ_CLEAR, 32'h1);
    page_expect(0, PG_IRQ_STATUS, 32'h7, 32'h0, "IRQ_STATUS cleared");
  endtask

  // PUBLIC OPERATIONS ON EVERY PARTITION
  task automatic test_public();
    int tag;
    int parts = NP > 4 ? 4 : NP;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);
    for (int p = 0; p < parts; p++) begin
      key_fixture_t short_key = keys[key_index(512, p % 2)];
      key_fixture_t long_key = keys[key_index(1024, p % 2)];
      wide_t all_ones = '0;
      wide_t short_modulus = short_key.modulus >> 64;
      all_ones[511:0] = '1;
      short_modulus[0] = 1'b1;

      // full-length private exponent run as public data
      modexp(p, 512, random_below(short_key.modulus, 512), short_key.d, 512, short_key.modulus,
             tag, 0);
      modexp(p, 1024, random_below(long_key.modulus, 1024), long_key.e, 17, long_key.modulus,
             tag, 0);

      // base above the modulus, and a modulus shorter than its declared length
      modexp(p, 512, all_ones, short_key.e, 17, short_key.modulus, tag, 0);
      modexp(p, 512, random_below(short_key.modulus, 512), 32'hFFFF_FFFF, 32, short_modulus,
             tag, 0);
      doorbell(p);
    end
    // Miller-Rabin: 512-bit rounds everywhere, 1,024-bit ones on the first partitions
    for (int p = 0; p < parts; p++) begin
      mr_round(p, mr_case(512, p), 1'b1, tag, 0);
      mr_round(p, mr_case(512, p + 1), p % 2 == 1, tag, 0);
      if (p < 2) mr_round(p, mr_case(1024, p == 0 ? 3 : 2), 1'b1, tag, 0);
      doorbell(p);
    end
    foreach (deep_cases[i]) begin
      mr_round(0, deep_cases[i], 1'b1, tag, 0);
      mr_round(0, deep_cases[i], 1'b0, tag, 0);
      doorbell(0);
    end
    if (parts > 1) begin
      key_fixture_t long_key = keys[key_index(1024, 0)];
      modexp(1, 1024, random_below(long_key.modulus, 1024), long_key.d, 1024, long_key.modulus,
             tag);
    end
    wait_done(work_limit(3_000_000), "public operations");
    for (int p = 0; p < parts; p++) begin
      check_heads(p);
      check_pause(p);
    end
  endtask

  // RSA-CRT
  task automatic test_crt();
    int tag;
    int parts = NP > 2 ? 2 : NP;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) begin
      setup_partition(p, 4);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
    end

    // import one key of each size per partition
    for (int p = 0; p < parts; p++) begin
      import_key(p, keys[key_index(512, p % 2)], SLOTS_PER_PART * p, tag);
      import_key(p, keys[key_index(1024, p % 2)], SLOTS_PER_PART * p + 16, tag);
    end
    wait_done(work_limit(2_000_000), "imports");
    for (int p = 0; p < parts; p++) begin
      logic [31:0] owner;
      apb_read(REG_KEY_OWNER_BASE + 12'(4 * SLOTS_PER_PART * p), owner);
      if ((owner & 32'h187) != (32'h180 | p)) begin
        string valid_slots = "";
        for (int s = 0; s < int'(CFG.num_key_slots); s++) begin
          apb_read(REG_KEY_OWNER_BASE + 12'(4 * s), owner);
          if (owner[8]) valid_slots = {valid_slots, $sformatf(" %0d", s)};
        end
        fail($sformatf("partition %0d: header slot %0d not valid after the import, valid slots:%s",
                       p, SLOTS_PER_PART * p, valid_slots));
      end else pass_check();
      if (!tlm_record_valid(SLOTS_PER_PART * p)) fail("model holds no record after the import");
    end

    // signatures, with the corner messages
    for (int p = 0; p < parts; p++) begin
      key_fixture_t short_key = keys[key_index(512, p % 2)];
      key_fixture_t long_key = keys[key_index(1024, p % 2)];
      for (int i = 0; i < 3; i++)
        crt_sign(p, 512, SLOTS_PER_PART * p, random_below(short_key.modulus, 512), tag, 0);
      crt_sign(p, 512, SLOTS_PER_PART * p, short_key.p_multiple, tag, 0);
      crt_sign(p, 512, SLOTS_PER_PART * p, short_key.modulus - 1, tag, 0);
      crt_sign(p, 512, SLOTS_PER_PART * p, 0, tag, 0);
      crt_sign(p, 512, SLOTS_PER_PART * p, short_key.modulus, tag, 0);
      crt_sign(p, 1024, SLOTS_PER_PART * p + 16, random_below(long_key.modulus, 1024), tag, 0);
      crt_sign(p, 1024, SLOTS_PER_PART * p + 16, long_key.p_multiple, tag, 0);
      doorbell(p);
    end
    wait_done(work_limit(4_000_000), "signatures");

    // a key that fails validation leaves no record
    import_key(0, keys[key_index(512, 1)], 40, tag, 1'b1);
    wait_done(1_000_000, "bad import");
    apb_expect(REG_KEY_OWNER_BASE + 12'(4 * 40), 32'h0000_0100, 0, "KEY_OWNER after a bad import");

    // zeroization, then a signature on the cleared record
    zeroize(0, 0, tag);
    wait_done(200_000, "zeroize");
    crt_sign(0, 512, 0, random_below(keys[key_index(512, 0)].modulus, 512), tag);
    wait_done(200_000, "sign after zeroize");
    check_pause(0);
    resume(0);

    // an owner change makes the other partition's record unusable
    if (parts > 1) begin
      set_owner(SLOTS_PER_PART + 3, 0, 1'b1);
      crt_sign(1, 512, SLOTS_PER_PART, random_below(keys[key_index(512, 1)].modulus, 512), tag);
      wait_done(200_000, "sign after an owner change");
      check_pause(1);
      resume(1);
    end
    for (int p = 0; p < parts; p++) check_pause(p);
    if (alarm !== 1'b0) fail("alarm raised by valid keys and messages");
  endtask

  // MALFORMED DESCRIPTORS
  // Each case pauses partition 0 while partition 1 keeps running.
  task automatic malformed_case(desc_t desc, int dst_words, string name,
                                bit ring_while_paused = 1'b0);
    int tag;
    int busy_tag;
    if (NP > 1) short_modexp(1, busy_tag);
    for (int i = 0; i < dst_words; i++) host_write(desc.dst[0] + 40'(8 * i), dst_fill | 64'(i));
    submit(0, desc, dst_words, tag);
    wait_done(400_000, name);
    if (tlm_expected_status(0, tag) == 0) fail($sformatf("%s: the model accepts the case", name));
    check_pause(0);
    page_expect(0, PG_SQ_HEAD, 32'hFFF, 32'(sq_tail[0]), $sformatf("SQ_HEAD after %s", name));

    // a doorbell while paused is kept, and nothing is fetched until the resume
    if (ring_while_paused) begin
      short_modexp(0, tag);
      repeat (3000) @(posedge clk);
      page_expect(0, PG_SQ_HEAD, 32'hFFF, 32'(sq_tail[0] - 1),
                  "SQ_HEAD with a doorbell while paused");
    end
    resume(0);
    if (ring_while_paused) wait_done(200_000, "job rung in while paused");
    check_pause(0);
  endtask

  task automatic test_malformed();
    key_fixture_t key;
    desc_t good;
    desc_t desc;
    int tag;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    setup_partition(0, 2);
    if (NP > 1) setup_partition(1, 2);

    // a window of partition 0 that cannot be written
    set_window(0, 1, region(0) + OUTSIDE, region(0) + OUTSIDE + 40'hFFFF, 1'b1, 1'b0);
    good = blank_desc(OP_RSA_MODEXP, 512);
    good.flags = 8'h01;
    good.exp_bits = 17;
    good.src[0] = place_wide(0, random_below(key.modulus, 512), 8);
    good.src[1] = place_wide(0, key.e, 1);
    good.src[2] = place_wide(0, key.modulus, 8);
    good.dst[0] = result_buffer(0, 8);

    desc = good;
    desc.opcode = 8'h7E;
    desc.poison[7] = 64'h1;
    malformed_case(desc, 8, "unknown opcode", 1'b1);
    desc = good;
    desc.poison[7] = 64'h8000_0000_0000_0000;
    malformed_case(desc, 8, "reserved word 7");
    desc = good;
    desc.poison[0] = 64'h0000_0000_0100_0000;
    malformed_case(desc, 8, "reserved bits 31:24");
    desc = good;
    desc.flags = 8'h03;
    malformed_case(desc, 8, "reserved flag");
    desc = good;
    desc.poison[3] = 64'h0000_0100_0000_0000;
    malformed_case(desc, 8, "address bits 63:40");
    desc = good;
    desc.src[0] = good.src[0] + 4;
    malformed_case(desc, 8, "unaligned operand");
    desc = good;
    desc.flags = 8'h00;
    malformed_case(desc, 8, "modexp without PUBLIC");
    desc = good;
    desc.bits = 520;
    malformed_case(desc, 8, "size not a multiple of 64");
    desc = good;
    desc.bits = 448;
    malformed_case(desc, 7, "size below 512");
    desc = good;
    desc.bits = CFG.max_operand_bits + 64;
    malformed_case(desc, 8, "size above the build");
    desc = good;
    desc.exp_bits = 1;
    malformed_case(desc, 8, "exponent of one bit");
    desc = good;
    desc.exp_bits = 513;
    malformed_case(desc, 8, "exponent longer than the modulus");
    desc = blank_desc(OP_RSA_CRT_SIGN, 512);
    desc.slot = 5;
    desc.src[0] = good.src[0];
    desc.dst[0] = good.dst[0];
    malformed_case(desc, 8, "signature on a slot not owned");
    desc = good;
    desc.dst[0] = region(0) + OUTSIDE + 40'h10_0000;
    malformed_case(desc, 0, "result outside the windows");
    desc = good;
    desc.dst[0] = region(0) + OUTSIDE + 40'h100;
    malformed_case(desc, 0, "result in a read-only window");
    desc = good;
    desc.src[1] = region(1 % NP) + HEAP_OFFSET;
    malformed_case(desc, 8, "operand in another partition");
    desc = good;
    desc.src[2] = region(0) + READ_SLVERR_PAGE;
    malformed_case(desc, 8, "operand read SLVERR");
    desc = good;
    desc.src[0] = region(0) + READ_DECERR_PAGE + 40'h40;
    malformed_case(desc, 8, "operand read DECERR");
    desc = good;
    desc.src[2] = region(0) + READ_DECERR_PAGE + 40'hFF8;
    for (int i = 1; i < 8; i++)
      host_write(desc.src[2] + 40'(8 * i), mem_read(good.src[2] + 40'(8 * i)));
    malformed_case(desc, 8, "one failing beat of an operand");
    desc = good;
    desc.dst[0] = region(0) + WRITE_SLVERR_PAGE;
    malformed_case(desc, 8, "result write SLVERR");
    desc = good;
    desc.dst[0] = region(0) + WRITE_DECERR_PAGE + 40'h80;
    malformed_case(desc, 8, "result write DECERR");

    // a good job afterwards
    submit(0, good, 8, tag);
    wait_done(200_000, "good job after the malformed ones");
    check_pause(0);
  endtask

  // FORMERLY UNSUPPORTED OPCODES
  // The two key generations were the last unsupported opcodes. Into slots that the partition does
  // not own they complete with KEY_SLOT, which pauses the queue, so each is resumed before the next.
  task automatic test_unsupported();
    int tag;
    logic [7:0] opcodes[2] = '{8'h05, 8'h14};
    setup_partition(0, 4);
    foreach (opcodes[i]) begin
      desc_t desc = blank_desc(opcodes[i], i == 0 ? 512 : 256);
      desc.curve = i == 0 ? 8'h00 : 8'h01;
      tag = queue_desc(0, desc, 0);
      doorbell(0);
      wait_done(100_000, "key generation into unowned slots");
      check_pause(0);
      resume(0);
    end
    check_heads(0);
  endtask

  // FAILED COMPLETION WRITES
  task automatic test_cq_fail();
    int tag;
    int jobs = 4;
    longint unsigned start;
    load_fixtures();
    if (keys.size() == 0) return;
    setup_partition(0, 4);
    if (NP > 1) setup_partition(1, 2);

    // the completion ring answers with SLVERR while the jobs run
    for (int i = 0; i < jobs; i++) short_modexp(0, tag, 0);
    add_error_range(cq_base[0], cq_base[0] + 40'(16 << cq_log2[0]) - 1, 1'b1, 2'b10, 1'b0);
    doorbell(0);
    if (NP > 1) for (int i = 0; i < 3; i++) short_modexp(1, tag);
    start = cycle;
    while (failed_records[0] < 1 && cycle - start < 400_000) @(posedge clk);
    if (failed_records[0] < 1) fail("no completion write to the failing ring");
    repeat (20_000) @(posedge clk);
    void'(error_ranges.pop_back());
    check_pause(0);
    page_expect(0, PG_OVF_COUNT, 32'hF, 32'(jobs), "OVF_COUNT");
    page_expect(0, PG_IRQ_STATUS, 32'h6, 32'h6, "IRQ_STATUS pause and overflow");
    drain_overflow(0);
    page_expect(0, PG_OVF_COUNT, 32'hF, 0, "OVF_COUNT after draining");
    resume(0);
    check_pause(0);
    for (int i = 0; i < 2; i++) short_modexp(0, tag);
    wait_done(400_000, "jobs after the resume");
    check_pause(0);
    check_heads(0);
  endtask

  // GLOBAL RESET IN MID-TRAFFIC
  task automatic test_global_reset();
    int tag;
    bit ar_first;
    bit aw_first;
    bit entropy_first;
    bit apb_first;
    logic [31:0] data;
    key_fixture_t key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    setup_partition(0, 4);
    if (NP > 1) setup_partition(1, 4);
    for (int i = 0; i < 3; i++) modexp(0, 512, random_below(key.modulus, 512), key.d, 512,
                                       key.modulus, tag);
    if (NP > 1) for (int i = 0; i < 3; i++) short_modexp(1, tag);
    repeat (6000) @(posedge clk);

    // reset, then an access on the APB, page, entropy and memory ports in the first cycle
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n        <= 1'b1;
    apb_psel     <= 1'b1;
    apb_penable  <= 1'b0;
    apb_pwrite   <= 1'b0;
    apb_paddr    <= REG_ID;
    axil_arvalid <= 1'b1;
    axil_araddr  <= 15'(PG_CQ_TAIL);
    axil_rready  <= 1'b1;
    axil_awvalid <= 1'b1;
    axil_awaddr  <= 15'(PG_IRQ_ENABLE);
    axil_wvalid  <= 1'b1;
    axil_wdata   <= 32'h5;
    axil_wstrb   <= 4'hF;
    axil_bready  <= 1'b1;
    @(posedge clk);
    ar_first = axil_arready;
    aw_first = axil_awready && axil_wready;
    entropy_first = entropy_ready;
    if (ar_first) axil_arvalid <= 1'b0;
    if (axil_awready) axil_awvalid <= 1'b0;
    if (axil_wready) axil_wvalid <= 1'b0;
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_first = apb_pready;
    if (apb_pready && apb_prdata !== SRG_ID_VALUE)
      fail($sformatf("ID read in the first cycles after reset: %08h", apb_prdata));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    if (axil_arvalid && axil_arready) axil_arvalid <= 1'b0;
    if (axil_awvalid && axil_awready) axil_awvalid <= 1'b0;
    if (axil_wvalid && axil_wready) axil_wvalid <= 1'b0;
    if (!ar_first) fail("page read not accepted in the first cycle after reset");
    if (!aw_first) fail("page write not accepted in the first cycle after reset");
    if (!entropy_first) fail("entropy_ready low in the first cycle after reset");
    if (!apb_first) fail("APB transfer not completed in two cycles after reset");
    begin
      int waited = 0;
      bit read_done = 1'b0;
      bit write_done = 1'b0;
      while (!(read_done && write_done) && waited < 100) begin
        if (axil_rvalid && axil_rready) begin
          read_done = 1'b1;
          axil_rready <= 1'b0;
          if (axil_rresp != 0 || axil_rdata != 0)
            fail($sformatf("page read after reset: response %0d data %08h", axil_rresp,
                           axil_rdata));
          else pass_check();
        end
        if (axil_bvalid && axil_bready) begin
          write_done = 1'b1;
          axil_bready <= 1'b0;
          if (axil_bresp != 0) fail($sformatf("page write after reset: response %0d", axil_bresp));
          else pass_check();
        end
        @(posedge clk);
        if (axil_arvalid && axil_arready) axil_arvalid <= 1'b0;
        if (axil_awvalid && axil_awready) axil_awvalid <= 1'b0;
        if (axil_wvalid && axil_wready) axil_wvalid <= 1'b0;
        waited++;
      end
      if (!(read_done && write_done)) fail("page accesses after reset got no response");
      axil_rready <= 1'b0;
      axil_bready <= 1'b0;
      axil_arvalid <= 1'b0;
      axil_awvalid <= 1'b0;
      axil_wvalid <= 1'b0;
    end
    page_expect(0, PG_IRQ_ENABLE, '1, 32'h5, "IRQ_ENABLE written in the first cycle");

    // start over, with the model cleared
    tlm_init(NP, CFG.num_cores, CFG.num_pe, CFG.max_operand_bits);
    tlm_set_import_computes_n(int'(import_computes_n));
    observe_clear();
    error_ranges.delete();
    for (int p = 0; p < int'(NP); p++) begin
      part_active[p] = 1'b0;
      cq_enabled[p] = 1'b0;
      next_tag[p] = next_tag[p] + 256;
    end
    apb_expect(REG_STATUS, '1, 0, "STATUS after reset");
    apb_expect(REG_QUOTA_BASE, '1, 8, "QUOTA[0] after reset");
    page_expect(0, PG_CTRL, '1, 0, "CTRL after reset");
    page_expect(0, PG_SQ_HEAD, '1, 0, "SQ_HEAD after reset");
    setup_partition(0, 1);
    short_modexp(0, tag);
    wait_done(200_000, "modexp after reset");
    check_heads(0);
  endtask

  // PARTITION RESET IN MID-TRAFFIC
  int hold_partition = -1;  // WREADY falls after the first beat of this partition's burst

  always @(posedge clk) begin
    if (rst_n && hold_partition >= 0 && m_wvalid && m_wready && !m_wlast &&
        write_queue.size() > 0 && owner_of(write_queue[0].addr) == hold_partition)
      hold_wready <= 1'b1;
  end

  task automatic test_part_reset(bit with_crt);
    int tag;
    int target = NP > 2 ? 1 : 0;
    int parts = NP > 3 ? 3 : NP;
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) setup_partition(p, 4);

    // with_crt puts two signatures of the partition on the cores before its short jobs
    if (with_crt) begin
      assign_slots(target, 0, SLOTS_PER_PART);
      import_key(target, keys[key_index(512, 0)], 0, tag);
      wait_done(1_000_000, "import before the partition reset");
      for (int i = 0; i < 2; i++)
        crt_sign(target, 512, 0, random_below(keys[key_index(512, 0)].modulus, 512), tag, 0);
    end
    for (int p = 0; p < parts; p++) begin
      for (int i = 0; i < 6; i++) short_modexp(p, tag, 0);
      doorbell(p);
    end

    // wait for a result burst of the target, then stop WREADY after its first beat
    hold_partition = target;
    start = cycle;
    while (!hold_wready && cycle - start < 400_000) @(posedge clk);
    if (!hold_wready) fail("no multi-beat write of the partition to hold");
    hold_partition = -1;
    apb_write(REG_PART_RESET, 32'(1 << target));
    if (verbose) $display("top: cycle %0d partition %0d reset written", cycle, target);
    #1 presented_at_reset[target] = m_wvalid;  // on the bus in the first cycle of the reset
    in_part_reset[target] = 1'b1;
    tlm_part_reset(target);
    part_active[target] = 1'b0;
    apb_expect(REG_PART_RESET, 32'hFF, 32'(1 << target), "PART_RESET while draining");
    page_access_read(15'(4096 * target + int'(PG_STATUS)), data, resp);
    if (resp != 2'b10) fail($sformatf("page of a partition in reset: response %0d", resp));
    else pass_check();
    repeat (30) @(posedge clk);
    hold_wready = 1'b0;

    start = cycle;
    do begin
      apb_read(REG_PART_RESET_DONE, data);
      repeat (20) @(posedge clk);
    end while (!data[target] && cycle - start < 400_000);
    if (!data[target]) fail("PART_RESET_DONE never set");
    else pass_check();
    in_part_reset[target] = 1'b0;
    cq_enabled[target] = 1'b0;
    observe_part_reset_done(target);
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    apb_expect(REG_PART_RESET_DONE, 32'hFF, 0, "PART_RESET_DONE cleared");
    apb_expect(REG_QUOTA_BASE + 12'(4 * target), '1, 4, "QUOTA kept over a partition reset");
    page_expect(target, PG_CTRL, '1, 0, "CTRL after the partition reset");
    page_expect(target, PG_SQ_HEAD, '1, 0, "SQ_HEAD after the partition reset");
    page_expect(target, PG_STATUS, '1, 0, "STATUS after the partition reset");
    if (zero_strobe_beats[target] == 0)
      $display("top: note: no beat of the held burst went out with WSTRB zero");

    // the others finish, then the partition starts again
    wait_done(1_000_000, "other partitions during the reset");
    next_tag[target] += 256;
    setup_partition(target, 2);
    short_modexp(target, tag);
    wait_done(200_000, "partition after its reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // ENTROPY HEALTH
  task automatic test_entropy();
    int tag;
    key_fixture_t key;
    load_fixtures();
    if (keys.size() == 0) return;
    key = keys[key_index(512, 0)];
    setup_partition(0, 2);
    assign_slots(0, 0, SLOTS_PER_PART);
    health_failure();
    apb_expect(REG_ENTROPY_STATUS, 32'h1, 32'h1, "ENTROPY_STATUS after a health failure");
    apb_expect(REG_STATUS, 32'h2, 32'h2, "STATUS entropy latch");
    import_key(0, key, 0, tag);
    short_modexp(0, tag);
    wait_done(400_000, "jobs under a health failure");
    check_pause(0);
    apb_write(REG_ENTROPY_CLEAR, 1);
    tlm_set_entropy_fail(0);
    apb_expect(REG_ENTROPY_STATUS, 32'h1, 0, "ENTROPY_STATUS cleared");
    import_key(0, key, 0, tag);
    wait_done(1_000_000, "import after the clear");
    crt_sign(0, 512, 0, random_below(key.modulus, 512), tag);
    wait_done(400_000, "signature after the clear");
    check_pause(0);
  endtask

  // RANDOM TRAFFIC
  // Batches of mixed jobs on every partition, with random quotas and weights. A batch may end
  // with one malformed or failing job, so the pause it raises is known before the next batch.
  task automatic random_failing(int p, ref desc_t good);
    desc_t desc = good;
    case ($urandom_range(0, 5))
      0: desc.opcode = 8'h3F;
      1: desc.poison[$urandom_range(0, 7) == 7 ? 7 : 1] = 64'h1 << $urandom_range(48, 63);
      2: desc.bits = 576 + 8 * $urandom_range(1, 7);
      3: desc.dst[0] = region(p) + OUTSIDE + 40'(64 * $urandom_range(0, 100));
      4:
      desc.src[$urandom_range(0, 2)] = region(p) + READ_SLVERR_PAGE +
          40'(8 * $urandom_range(0, 300));
      default: desc.dst[0] = region(p) + WRITE_DECERR_PAGE + 40'(8 * $urandom_range(0, 300));
    endcase
    for (int i = 0; i < 8; i++) host_write(desc.dst[0] + 40'(8 * i), dst_fill | 64'(i));
    void'(queue_desc(p, desc, 8));
  endtask

  task automatic test_random();
    int tag;
    int parts = NP > 4 ? 4 : NP;
    int batches = 6;
    load_fixtures();
    if (keys.size() == 0) return;
    for (int p = 0; p < parts; p++) begin
      setup_partition(p, $urandom_range(1, 8));
      apb_write(REG_WEIGHT_BASE + 12'(4 * p), $urandom_range(1, 4));
    end
    apb_write(REG_BASE_QUANTUM, $urandom_range(500, 8000));
    for (int batch = 0; batch < batches; batch++) begin
      for (int p = 0; p < parts; p++) begin
        key_fixture_t key = keys[key_index(512, $urandom_range(0, 1))];
        desc_t good = blank_desc(OP_RSA_MODEXP, 512);
        int jobs = $urandom_range(1, 5);
        good.flags = 8'h01;
        good.exp_bits = 17;
        good.src[0] = place_wide(p, random_below(key.modulus, 512), 8);
        good.src[1] = place_wide(p, key.e, 1);
        good.src[2] = place_wide(p, key.modulus, 8);
        good.dst[0] = result_buffer(p, 8);
        for (int j = 0; j < jobs; j++) begin
          case ($urandom_range(0, 9))
            // No opcode completes as unsupported any more, so a short job takes that share.
            0, 1, 2, 6: short_modexp(p, tag, 0);
            3, 4: modexp(p, 512, random_below(key.modulus, 512), key.e, 17, key.modulus, tag, 0);
            5: mr_round(p, mr_case(512, $urandom_range(0, 3)), $urandom_range(0, 1), tag, 0);
            default: begin
              wide_t exponent = random_below(key.modulus, 512);
              int bits = $urandom_range(2, 64);
              exponent = exponent & ((wide_t'(1) << bits) - 1);
              exponent[bits-1] = 1'b1;
              modexp(p, 512, random_below(key.modulus, 512), exponent, bits, key.modulus, tag, 0);
            end
          endcase
        end
        if ($urandom_range(0, 2) == 0) random_failing(p, good);
        doorbell(p);
      end
      wait_done(1_500_000, $sformatf("random batch %0d", batch));
      for (int p = 0; p < parts; p++) begin
        check_pause(p);
        check_heads(p);
        if (tlm_paused(p)) begin
          resume(p);
          check_pause(p);
        end
      end
    end
  endtask

  // FULL COMPLETION RING
  // With CQ_HEAD held, a four-entry ring takes three records and fetching stops there.
  task automatic test_cq_full();
    int tag;
    load_fixtures();
    if (keys.size() == 0) return;
    setup_partition(0, 4, 2);
    consume_hold[0] = 1'b1;
    for (int i = 0; i < 6; i++) short_modexp(0, tag, 0);
    doorbell(0);
    repeat (40_000) @(posedge clk);
    if (records_seen[0] != 3)
      fail($sformatf("%0d records in a ring of four entries", records_seen[0]));
    else pass_check();
    page_expect(0, PG_SQ_HEAD, 32'hFFF, 3, "SQ_HEAD with a full completion ring");
    consume_hold[0] = 1'b0;
    wait_done(400_000, "jobs after the ring was consumed");
    check_heads(0);
    check_pause(0);
  endtask
