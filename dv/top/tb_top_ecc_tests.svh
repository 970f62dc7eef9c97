  // ECC MODEL
  import "DPI-C" function void tlm_ecc_enable(int on);
  import "DPI-C" function void tlm_ecc_next_entropy(int index, longint unsigned word);
  import "DPI-C" function int tlm_ecc_buffer_words(int part, int tag, int buffer);
  import "DPI-C" function longint unsigned tlm_ecc_buffer_addr(int part, int tag, int buffer);
  import "DPI-C" function void tlm_ecc_observe(int part, int tag, int buffer, int index,
                                               longint unsigned word);
  import "DPI-C" function int tlm_ecc_check_result(int part, int tag, longint unsigned fill);
  import "DPI-C" function string tlm_ecc_message();
  import "DPI-C" function void tlm_ecc_taken(longint unsigned word);
  import "DPI-C" function int tlm_ecc_taken_count();
  import "DPI-C" function int tlm_ecc_locate_nonce(int part, int tag, int stride);

  localparam logic [7:0] CURVE_P256 = 8'h01;
  localparam logic [7:0] CURVE_P384 = 8'h02;
  localparam logic [7:0] CURVE_P521 = 8'h03;
  localparam logic [7:0] CURVE_X25519 = 8'h04;

  // words the entropy source presents before any random word
  host_word_t entropy_script[$];

  always @(posedge clk) if (rst_n && entropy_valid && entropy_ready) tlm_ecc_taken(entropy_data);

  function automatic int curve_words(logic [7:0] curve);
    case (curve)
      CURVE_P384: return 6;
      CURVE_P521: return 9;
      default: return 4;
    endcase
  endfunction

  function automatic int curve_bits(logic [7:0] curve);
    case (curve)
      CURVE_P384: return 384;
      CURVE_P521: return 521;
      CURVE_X25519: return 255;
      default: return 256;
    endcase
  endfunction

  function automatic int curve_slots(logic [7:0] curve);
    case (curve)
      CURVE_P384: return 4;
      CURVE_P521: return 6;
      default: return 3;
    endcase
  endfunction

  function automatic wide_t curve_p(logic [7:0] curve);
    case (curve)
      CURVE_P384:
      return wide_t'(
          384'hfffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffeffffffff0000000000000000ffffffff
      );
      CURVE_P521: return (wide_t'(1) << 521) - 1;
      CURVE_X25519: return (wide_t'(1) << 255) - 19;
      default: return wide_t'(256'hffffffff00000001000000000000000000000000ffffffffffffffffffffffff);
    endcase
  endfunction

  function automatic wide_t curve_n(logic [7:0] curve);
    case (curve)
      CURVE_P384:
      return wide_t'(
          384'hffffffffffffffffffffffffffffffffffffffffffffffffc7634d81f4372ddf581a0db248b0a77aecec196accc52973
      );
      CURVE_P521:
      return wide_t'(
          521'h1fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffa51868783bf2f966b7fcc0148f709a5d03bb5c9b8899c47aebb6fb71e91386409
      );
      default: return wide_t'(256'hffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc632551);
    endcase
  endfunction

  // FIXTURES
  typedef struct {
    logic [7:0] curve;
    wide_t      d, x, y;
  } ecc_key_t;

  typedef struct {
    logic [7:0] curve;
    int         key;  // index among the curve's keys
    wide_t      e, r, s;
  } ecc_sig_t;

  typedef struct {
    logic [7:0] curve;
    wide_t      x, y;
  } ecc_point_t;

  ecc_key_t   ecc_keys[$];
  ecc_sig_t   ecc_sigs[$];
  ecc_point_t ecc_peers[$];
  ecc_point_t ecc_hashes[$];  // the hash in x
  wide_t      x25519_scalars[$];
  wide_t      x25519_publics[$];
  wide_t      twist_points[$];

  task automatic load_ecc_fixtures();
    string path;
    string kind;
    int fd;
    int curve;
    if (!$value$plusargs("ecc_fixtures=%s", path)) begin
      fail("no +ecc_fixtures= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open ECC fixtures %s", path));
      return;
    end
    while ($fscanf(fd, "%s", kind) == 1) begin
      case (kind)
        "key": begin
          ecc_key_t key;
          void'($fscanf(fd, "%d %h %h %h", curve, key.d, key.x, key.y));
          key.curve = 8'(curve);
          ecc_keys.push_back(key);
        end
        "sig": begin
          ecc_sig_t sig;
          void'($fscanf(fd, "%d %d %h %h %h", curve, sig.key, sig.e, sig.r, sig.s));
          sig.curve = 8'(curve);
          ecc_sigs.push_back(sig);
        end
        "peer", "hash": begin
          ecc_point_t point;
          point.y = '0;
          if (kind == "peer") void'($fscanf(fd, "%d %h %h", curve, point.x, point.y));
          else void'($fscanf(fd, "%d %h", curve, point.x));
          point.curve = 8'(curve);
          if (kind == "peer") ecc_peers.push_back(point);
          else ecc_hashes.push_back(point);
        end
        "xkey": begin
          wide_t scalar;
          wide_t public_u;
          void'($fscanf(fd, "%h %h", scalar, public_u));
          x25519_scalars.push_back(scalar);
          x25519_publics.push_back(public_u);
        end
        "twist": begin
          wide_t u;
          void'($fscanf(fd, "%h", u));
          twist_points.push_back(u);
        end
        default: begin
          fail($sformatf("ECC fixtures %s: unknown line kind %s", path, kind));
          break;
        end
      endcase
    end
    $fclose(fd);
    if (ecc_keys.size() < 18 || ecc_sigs.size() < 18 || x25519_scalars.size() < 4 ||
        twist_points.size() < 8)
      fail($sformatf("ECC fixtures %s: %0d keys, %0d signatures, %0d X25519 keys", path,
                     ecc_keys.size(), ecc_sigs.size(), x25519_scalars.size()));
  endtask

  function automatic ecc_key_t ecc_key(logic [7:0] curve, int which);
    ecc_key_t found[$];
    foreach (ecc_keys[i]) if (ecc_keys[i].curve == curve) found.push_back(ecc_keys[i]);
    return found[which % found.size()];
  endfunction

  // the key of d = n - 1 is the last of its curve
  function automatic ecc_key_t ecc_last_key(logic [7:0] curve);
    ecc_key_t found[$];
    foreach (ecc_keys[i]) if (ecc_keys[i].curve == curve) found.push_back(ecc_keys[i]);
    return found[found.size()-1];
  endfunction

  function automatic wide_t ecc_hash(logic [7:0] curve, int which);
    wide_t found[$];
    foreach (ecc_hashes[i]) if (ecc_hashes[i].curve == curve) found.push_back(ecc_hashes[i].x);
    return found[which % found.size()];
  endfunction

  function automatic ecc_point_t ecc_peer(logic [7:0] curve, int which);
    ecc_point_t found[$];
    foreach (ecc_peers[i]) if (ecc_peers[i].curve == curve) found.push_back(ecc_peers[i]);
    return found[which % found.size()];
  endfunction

  function automatic ecc_sig_t ecc_sig(logic [7:0] curve, int which);
    ecc_sig_t found[$];
    foreach (ecc_sigs[i]) if (ecc_sigs[i].curve == curve) found.push_back(ecc_sigs[i]);
    return found[which % found.size()];
  endfunction

  // RFC 7748 byte strings, first byte least significant
  function automatic wide_t rfc_bytes(string hex);
    wide_t value = '0;
    for (int i = 0; i < 32; i++) value[8*i+:8] = hex.substr(2 * i, 2 * i + 1).atohex();
    return value;
  endfunction

  // JOBS
  typedef struct {
    int          part;
    int          tag;
    logic [39:0] addr;      // a result checked against a published value, or 0
    wide_t       expected;
    int          words;
  } ecc_job_t;

  ecc_job_t ecc_jobs[$];
  int       ecc_part_slot[NP];  // next free key slot of each partition

  function automatic int ecc_queue(int p, desc_t desc);
    int tag = queue_desc(p, desc, 0);
    ecc_jobs.push_back('{p, tag, '0, '0, 0});
    return tag;
  endfunction

  function automatic logic [39:0] place_point(int p, wide_t x, wide_t y, int words);
    host_word_t values[];
    values = new[2 * words];
    for (int i = 0; i < words; i++) begin
      values[i] = x[64*i+:64];
      values[words+i] = y[64*i+:64];
    end
    return place_words(p, values, 2 * words);
  endfunction

  // the same residue as value but at or above p where it fits the operand, else p itself
  function automatic wide_t above_p(logic [7:0] curve, wide_t value);
    wide_t raised = value + curve_p(curve);
    return raised < (wide_t'(1) << (64 * curve_words(curve))) ? raised : curve_p(curve);
  endfunction

  // one job that pauses the ring, then the resume
  task automatic ecc_expect_pause(int p, desc_t desc, string what);
    void'(ecc_queue(p, desc));
    doorbell(p);
    ecc_wait(2_000_000, what);
    check_pause(p);
    resume(p);
  endtask

  function automatic desc_t ecc_desc(logic [7:0] opcode, logic [7:0] curve, int slot);
    desc_t desc = blank_desc(opcode, curve_bits(curve));
    desc.curve = curve;
    desc.slot = slot;
    return desc;
  endfunction

  function automatic int ecc_import(int p, logic [7:0] curve, int slot, wide_t d);
    desc_t desc = ecc_desc(OP_ECC_IMPORT, curve, slot);
    desc.src[0] = place_wide(p, d, curve_words(curve));
    return ecc_queue(p, desc);
  endfunction

  function automatic int ecc_sign(int p, logic [7:0] curve, int slot, wide_t e);
    desc_t desc = ecc_desc(OP_ECDSA_SIGN, curve, slot);
    desc.src[0] = place_wide(p, e, curve_words(curve));
    desc.dst[0] = result_buffer(p, curve_words(curve));
    desc.dst[1] = result_buffer(p, curve_words(curve));
    return ecc_queue(p, desc);
  endfunction

  function automatic int ecc_verify(int p, logic [7:0] curve, wide_t e, wide_t qx, wide_t qy,
                                    wide_t r, wide_t s);
    desc_t desc = ecc_desc(OP_ECDSA_VERIFY, curve, 0);
    desc.src[0] = place_wide(p, e, curve_words(curve));
    desc.src[1] = place_point(p, qx, qy, curve_words(curve));
    desc.src[2] = place_point(p, r, s, curve_words(curve));
    return ecc_queue(p, desc);
  endfunction

  function automatic int ecc_ecdh(int p, logic [7:0] curve, int slot, wide_t x, wide_t y);
    desc_t desc = ecc_desc(OP_ECDH, curve, slot);
    desc.src[0] = place_point(p, x, y, curve_words(curve));
    desc.dst[0] = result_buffer(p, curve_words(curve));
    return ecc_queue(p, desc);
  endfunction

  function automatic int ecc_x25519(int p, int slot, wide_t u, bit known = 1'b0,
                                    wide_t expected = '0);
    desc_t desc = ecc_desc(OP_X25519, CURVE_X25519, slot);
    int tag;
    desc.src[0] = place_wide(p, u, 4);
    desc.dst[0] = result_buffer(p, 4);
    tag = ecc_queue(p, desc);
    if (known) begin
      ecc_jobs[$].addr = desc.dst[0];
      ecc_jobs[$].expected = expected;
      ecc_jobs[$].words = 4;
    end
    return tag;
  endfunction

  // a record for the key at the partition's next free slots
  function automatic int ecc_new_record(int p, logic [7:0] curve, wide_t d);
    int slot = SLOTS_PER_PART * p + ecc_part_slot[p];
    ecc_part_slot[p] += curve_slots(curve);
    void'(ecc_import(p, curve, slot, d));
    return slot;
  endfunction

  // Every ECC job that completed has its result buffers checked against the model, and a
  // job with a published result against that value too.
  function automatic void ecc_check_results();
    ecc_job_t waiting[$];
    foreach (ecc_jobs[j]) begin
      int p = ecc_jobs[j].part;
      int tag = ecc_jobs[j].tag;
      if (!part_active[p]) continue;
      if (tlm_expected_status(p, tag) < 0) continue;
      for (int b = 0; b < 2; b++) begin
        logic [39:0] addr = 40'(tlm_ecc_buffer_addr(p, tag, b));
        for (int i = 0; i < tlm_ecc_buffer_words(p, tag, b); i++)
          tlm_ecc_observe(p, tag, b, i, mem_read(addr + 40'(8 * i)));
      end
      if (tlm_ecc_check_result(p, tag, dst_fill) != 0) fail(tlm_ecc_message());
      else pass_check();
      for (int i = 0; i < ecc_jobs[j].words; i++) begin
        host_word_t seen = mem_read(ecc_jobs[j].addr + 40'(8 * i));
        if (seen !== ecc_jobs[j].expected[64*i+:64]) begin
          fail($sformatf("partition %0d tag %08h: word %0d is %016h, the published value %016h",
                         p, tag, i, seen, ecc_jobs[j].expected[64*i+:64]));
          break;
        end
      end
    end
    ecc_jobs.delete();
  endfunction

  task automatic ecc_wait(longint unsigned limit, string what);
    wait_done(limit, what);
    ecc_check_results();
  endtask

  task automatic ecc_setup(int parts, int quota);
    load_fixtures();
    load_ecc_fixtures();
    tlm_ecc_enable(1);
    watchdog_limit = 60_000_000;
    stall_limit = 6_000_000;
    for (int p = 0; p < parts; p++) begin
      setup_partition(p, quota);
      assign_slots(p, SLOTS_PER_PART * p, SLOTS_PER_PART);
      ecc_part_slot[p] = 0;
    end
  endtask

  // SIGNATURES
  // The design draws its own nonces, so each signature is checked by verifying it under the
  // record's public key. Keys include d = n - 1.
  task automatic test_ecc_sign(logic [7:0] curve);
    int slots[3];
    ecc_setup(2, 4);
    slots[0] = ecc_new_record(0, curve, ecc_key(curve, 0).d);
    slots[1] = ecc_new_record(0, curve, ecc_last_key(curve).d);
    slots[2] = ecc_new_record(1, curve, ecc_key(curve, 1).d);
    doorbell(0);
    doorbell(1);
    ecc_wait(20_000_000, "imports");

    for (int i = 0; i < 4; i++) begin
      void'(ecc_sign(0, curve, slots[i%2], ecc_hash(curve, i)));
      void'(ecc_sign(1, curve, slots[2], ecc_hash(curve, i + 4)));
    end
    doorbell(0);
    doorbell(1);
    ecc_wait(40_000_000, "signatures");
    check_pause(0);
    check_pause(1);
  endtask

  // VERIFY
  task automatic test_ecc_verify(logic [7:0] curve);
    wide_t n = curve_n(curve);
    ecc_sig_t sig;
    ecc_key_t key;
    ecc_key_t base;
    ecc_setup(1, 8);
    for (int i = 0; i < 4; i++) begin
      sig = ecc_sig(curve, i);
      key = ecc_key(curve, sig.key);
      void'(ecc_verify(0, curve, sig.e, key.x, key.y, sig.r, sig.s));
      void'(ecc_verify(0, curve, sig.e ^ 1, key.x, key.y, sig.r, sig.s));
      void'(ecc_verify(0, curve, sig.e, key.x, key.y, sig.r, sig.s ^ (wide_t'(1) << (3 * i))));
      void'(ecc_verify(0, curve, sig.e, key.x, key.y, (sig.r + 1) % n, sig.s));
      doorbell(0);
    end
    ecc_wait(40_000_000, "verify of good and corrupted signatures");

    // r or s of 0 and of n
    sig = ecc_sig(curve, 0);
    key = ecc_key(curve, sig.key);
    void'(ecc_verify(0, curve, sig.e, key.x, key.y, '0, sig.s));
    void'(ecc_verify(0, curve, sig.e, key.x, key.y, sig.r, '0));
    void'(ecc_verify(0, curve, sig.e, key.x, key.y, n, sig.s));
    void'(ecc_verify(0, curve, sig.e, key.x, key.y, sig.r, n));
    doorbell(0);
    ecc_wait(10_000_000, "r and s out of range");

    // Q = G and e = n - r put u1 G + u2 Q at infinity. G is taken from the key of d = n - 1,
    // which is (Gx, p - Gy).
    base = ecc_last_key(curve);
    base.y = curve_p(curve) - base.y;
    void'(ecc_verify(0, curve, n - sig.r, base.x, base.y, sig.r, sig.s));

    // public keys off the curve, at or above p, and (0, 0)
    void'(ecc_verify(0, curve, sig.e, key.x, key.y ^ 1, sig.r, sig.s));
    void'(ecc_verify(0, curve, sig.e, key.x, above_p(curve, key.y), sig.r, sig.s));
    void'(ecc_verify(0, curve, sig.e, above_p(curve, key.x), key.y, sig.r, sig.s));
    void'(ecc_verify(0, curve, sig.e, '0, '0, sig.r, sig.s));
    doorbell(0);
    ecc_wait(20_000_000, "verify at infinity and invalid public keys");
    check_pause(0);
    check_heads(0);
  endtask

  // ECDH
  task automatic test_ecc_ecdh(logic [7:0] curve);
    int slots[2];
    ecc_point_t peer;
    ecc_setup(2, 4);
    slots[0] = ecc_new_record(0, curve, ecc_key(curve, 2).d);
    slots[1] = ecc_new_record(1, curve, ecc_last_key(curve).d);
    doorbell(0);
    doorbell(1);
    ecc_wait(20_000_000, "imports");

    for (int i = 0; i < 4; i++) begin
      peer = ecc_peer(curve, i);
      void'(ecc_ecdh(i % 2, curve, slots[i%2], peer.x, peer.y));
    end
    doorbell(0);
    doorbell(1);
    ecc_wait(40_000_000, "ECDH");

    // peers off the curve, at or above p, and (0, 0)
    peer = ecc_peer(curve, 0);
    void'(ecc_ecdh(0, curve, slots[0], peer.x, peer.y ^ 2));
    void'(ecc_ecdh(0, curve, slots[0], above_p(curve, peer.x), peer.y));
    void'(ecc_ecdh(0, curve, slots[0], peer.x, above_p(curve, peer.y)));
    void'(ecc_ecdh(0, curve, slots[0], '0, '0));
    doorbell(0);
    ecc_wait(40_000_000, "ECDH with invalid peers");
    check_pause(0);
    check_pause(1);
  endtask

  // X25519
  // The RFC 7748 vectors, low-order and twist points, and u at or above p, each job with the
  // fresh entropy the random source gives.
  task automatic test_ecc_x25519(int rounds);
    int slots[4];
    wide_t p_value = curve_p(CURVE_X25519);
    wide_t low_order[5];
    ecc_setup(2, 8);
    low_order[0] = '0;
    low_order[1] = 1;
    low_order[2] = rfc_bytes("e0eb7a7c3b41b8ae1656e3faf19fc46ada098deb9c32b1fd866205165f49b800");
    low_order[3] = rfc_bytes("5f9c95bca3508c24b1d0b1559c83ef5b04445cc4581c8e86d8224eddd09f1157");
    low_order[4] = p_value - 1;

    // RFC 7748 section 5.2 scalars, section 6.1 keys of Alice and Bob, and a generated key
    slots[0] = ecc_new_record(0, CURVE_X25519, rfc_bytes(
                              "a546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4"));
    slots[1] = ecc_new_record(0, CURVE_X25519, rfc_bytes(
                              "4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d"));
    slots[2] = ecc_new_record(1, CURVE_X25519, rfc_bytes(
                              "77076d0a7318a57d3c16c17251b26645df4c2f87ebc0992ab177fba51db92c2a"));
    slots[3] = ecc_new_record(1, CURVE_X25519, x25519_scalars[0]);
    doorbell(0);
    doorbell(1);
    ecc_wait(20_000_000, "X25519 imports");

    for (int round = 0; round < rounds; round++) begin
      void'(ecc_x25519(0, slots[0], rfc_bytes(
                       "e6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c"), 1'b1,
                       rfc_bytes(
                       "c3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552")));
      void'(ecc_x25519(0, slots[1], rfc_bytes(
                       "e5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493"), 1'b1,
                       rfc_bytes(
                       "95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957")));
      void'(ecc_x25519(1, slots[2], rfc_bytes(
                       "de9edb7d7b7dc1b4d35b61c2ece435373f8343c85b78674dadfc7e146f882b4f"), 1'b1,
                       rfc_bytes(
                       "4a5d9d5ba4ce2de1728e3bf480350f25e07e21c947d19e3376f09b3c1e161742")));
      void'(ecc_x25519(1, slots[3], x25519_publics[1 + round % 3]));
      void'(ecc_x25519(0, slots[round%2], twist_points[round%twist_points.size()]));
      void'(ecc_x25519(1, slots[3], twist_points[(round+1)%twist_points.size()] |
                       (wide_t'(1) << 255)));
      void'(ecc_x25519(0, slots[0], p_value + wide_t'(round % 19)));
      void'(ecc_x25519(1, slots[2], low_order[round%5]));
      doorbell(0);
      doorbell(1);
      ecc_wait(40_000_000, $sformatf("X25519 round %0d", round));
    end
    check_pause(0);
    check_pause(1);
  endtask

  // IMPORT, KEY SLOTS AND DESCRIPTOR CHECKS
  task automatic test_ecc_import();
    desc_t desc;
    wide_t n = curve_n(CURVE_P256);
    ecc_point_t peer;
    ecc_setup(2, 8);

    // Scalars outside [1, n - 1], then good keys of every curve. An import holds its record until
    // it completes, so the imports into slot 0 go one at a time.
    void'(ecc_import(0, CURVE_P256, 0, '0));
    doorbell(0);
    ecc_wait(20_000_000, "zero scalar");
    void'(ecc_import(0, CURVE_P256, 0, n));
    doorbell(0);
    ecc_wait(20_000_000, "scalar n");
    void'(ecc_import(0, CURVE_P256, 0, n + 5));
    doorbell(0);
    ecc_wait(20_000_000, "scalar above n");
    void'(ecc_import(0, CURVE_P256, 0, (wide_t'(1) << 255) | (wide_t'(1) << 200)));
    void'(ecc_import(0, CURVE_P384, 3, ecc_key(CURVE_P384, 0).d));
    void'(ecc_import(0, CURVE_P521, 7, ecc_key(CURVE_P521, 0).d));
    void'(ecc_import(0, CURVE_X25519, 13, x25519_scalars[2]));
    doorbell(0);
    ecc_wait(40_000_000, "imports");
    void'(ecc_import(0, CURVE_P256, 0, ecc_key(CURVE_P256, 3).d));
    doorbell(0);
    ecc_wait(20_000_000, "good import");

    // jobs on the new records: the X25519 public key against the fixture's
    void'(ecc_sign(0, CURVE_P256, 0, ecc_hash(CURVE_P256, 0)));
    void'(ecc_sign(0, CURVE_P384, 3, ecc_hash(CURVE_P384, 0)));
    void'(ecc_sign(0, CURVE_P521, 7, ecc_hash(CURVE_P521, 0)));
    void'(ecc_x25519(0, 13, 9, 1'b1, x25519_publics[2]));
    doorbell(0);
    ecc_wait(40_000_000, "jobs on imported records");

    // records of another curve, of another partition, and an import into unowned slots
    desc = ecc_desc(OP_ECDSA_SIGN, CURVE_P384, 0);
    desc.src[0] = place_wide(0, ecc_hash(CURVE_P384, 1), 6);
    desc.dst[0] = result_buffer(0, 6);
    desc.dst[1] = result_buffer(0, 6);
    ecc_expect_pause(0, desc, "signature on a record of another curve");
    peer = ecc_peer(CURVE_P256, 0);
    desc = ecc_desc(OP_ECDH, CURVE_P256, 13);
    desc.src[0] = place_point(0, peer.x, peer.y, 4);
    desc.dst[0] = result_buffer(0, 4);
    ecc_expect_pause(0, desc, "ECDH on an X25519 record");
    desc = ecc_desc(OP_ECDSA_SIGN, CURVE_P256, 0);
    desc.src[0] = place_wide(1, ecc_hash(CURVE_P256, 1), 4);
    desc.dst[0] = result_buffer(1, 4);
    desc.dst[1] = result_buffer(1, 4);
    ecc_expect_pause(1, desc, "signature on another partition's record");
    desc = ecc_desc(OP_ECC_IMPORT, CURVE_P256, 0);
    desc.src[0] = place_wide(1, ecc_key(CURVE_P256, 1).d, 4);
    ecc_expect_pause(1, desc, "import into another partition's slots");

    // the curve must suit the opcode
    desc = ecc_desc(OP_X25519, CURVE_P256, 13);
    desc.src[0] = place_wide(0, 9, 4);
    desc.dst[0] = result_buffer(0, 4);
    ecc_expect_pause(0, desc, "X25519 on a P curve");
    desc = ecc_desc(OP_ECDSA_VERIFY, CURVE_X25519, 0);
    ecc_expect_pause(0, desc, "verify on X25519");
    desc = ecc_desc(OP_ECDH, CURVE_P256, 0);
    desc.curve = 8'h05;
    ecc_expect_pause(0, desc, "unknown curve");

    // zeroization of an ECC record, then a signature on it
    desc = ecc_desc(OP_KEY_ZEROIZE, CURVE_P256, 3);
    desc.bits = 0;
    desc.curve = '0;
    void'(ecc_queue(0, desc));
    doorbell(0);
    ecc_wait(1_000_000, "zeroization");
    desc = ecc_desc(OP_ECDSA_SIGN, CURVE_P384, 3);
    desc.src[0] = place_wide(0, ecc_hash(CURVE_P384, 2), 6);
    desc.dst[0] = result_buffer(0, 6);
    desc.dst[1] = result_buffer(0, 6);
    ecc_expect_pause(0, desc, "signature on a zeroized record");
    check_pause(0);
    check_pause(1);
  endtask

  // ENTROPY HEALTH
  // Every secret-key ECC operation needs entropy, so only the verify runs under the latch.
  task automatic test_ecc_entropy();
    int slots[2];
    ecc_sig_t sig;
    ecc_setup(1, 8);
    sig = ecc_sig(CURVE_P256, 0);
    slots[0] = ecc_new_record(0, CURVE_P256, ecc_key(CURVE_P256, 0).d);
    slots[1] = ecc_new_record(0, CURVE_X25519, x25519_scalars[0]);
    doorbell(0);
    ecc_wait(20_000_000, "imports");
    health_failure();
    void'(ecc_sign(0, CURVE_P256, slots[0], ecc_hash(CURVE_P256, 0)));
    void'(ecc_ecdh(0, CURVE_P256, slots[0], ecc_peer(CURVE_P256, 0).x,
                   ecc_peer(CURVE_P256, 0).y));
    void'(ecc_x25519(0, slots[1], 9));
    void'(ecc_import(0, CURVE_P256, 20, ecc_key(CURVE_P256, 1).d));
    void'(ecc_verify(0, CURVE_P256, sig.e, ecc_key(CURVE_P256, sig.key).x,
                     ecc_key(CURVE_P256, sig.key).y, sig.r, sig.s));
    doorbell(0);
    ecc_wait(20_000_000, "ECC jobs under a health failure");
    apb_write(REG_ENTROPY_CLEAR, 1);
    tlm_set_entropy_fail(0);
    void'(ecc_sign(0, CURVE_P256, slots[0], ecc_hash(CURVE_P256, 1)));
    doorbell(0);
    ecc_wait(20_000_000, "signature after the clear");
    check_pause(0);
  endtask

  // KNOWN NONCE
  // The unit deals words round robin over one buffer per core and one for key generation, from
  // core 0 after a health failure. The buffers are emptied by two health failures (the second
  // discards the word that was on the port at the first), and then the job's words are
  // presented with the random source off, each followed by a filler for every other buffer.
  // Only core 0 runs the job on the one-core build, so the test is meant for that build.
  task automatic ecc_flush_entropy();
    entropy_source_on = 1'b0;
    for (int i = 0; i < 2; i++) begin
      health_failure();
      repeat (20) @(posedge clk);
      apb_write(REG_ENTROPY_CLEAR, 1);
      tlm_set_entropy_fail(0);
      repeat (50) @(posedge clk);
    end
    if (entropy_valid) fail("the entropy port still holds a word after the flush");
  endtask

  function automatic void ecc_present_entropy(int words, wide_t big_e);
    int buffers = CFG.num_cores + 1;
    for (int i = 0; i <= words; i++) begin
      host_word_t word = i < words ? big_e[64*i+:64] : 64'h5352_4701_0000_0001;
      entropy_script.push_back(word);
      tlm_ecc_next_entropy(i, word);
      for (int b = 1; b < buffers; b++)
        entropy_script.push_back(64'h5352_4702_0000_0000 | 64'(buffers * i + b));
    end
  endfunction

  // The job must start once the unit holds its words. When it has not ended after its own
  // run time, that is reported and more words follow, so the rest of the test still runs.
  task automatic ecc_sign_with_nonce(int p, logic [7:0] curve, int slot, wide_t e, wide_t big_e);
    int words = (curve_bits(curve) + 64 + 63) / 64;
    longint unsigned run_time = curve == CURVE_P521 ? 3_400_000 :
        curve == CURVE_P384 ? 1_800_000 : 950_000;
    longint unsigned start;
    int first_word;
    int used;
    int tag;
    ecc_flush_entropy();
    first_word = tlm_ecc_taken_count();
    ecc_present_entropy(words, big_e);
    tag = ecc_sign(p, curve, slot, e);
    doorbell(p);

    start = cycle;
    while (tlm_pending(p) != 0 && cycle - start < run_time) begin
      repeat (1000) @(posedge clk);
      consume(p);
    end
    if (tlm_pending(p) != 0) begin
      fail($sformatf("signature not ended %0d cycles after its %0d entropy words were presented",
                     run_time, words + 1));
      for (int i = 0; i < 32; i++) entropy_script.push_back(64'h5352_4701_0000_0100 + 64'(i));
    end
    ecc_wait(20_000_000, "signature with a known nonce");

    // where the nonce came from
    if (tlm_expected_status(p, tag) != 0) return;
    used = tlm_ecc_locate_nonce(p, tag, CFG.num_cores + 1);
    if (used < 0)
      $display("top: no run of the taken entropy words gives the r of tag %08h", tag);
    else if (used != first_word)
      $display("top: the nonce of tag %08h came from entropy word %0d, the first presented is %0d",
               tag, used, first_word);
  endtask

  task automatic test_ecc_nonce(logic [7:0] curve);
    int slot;
    wide_t n = curve_n(curve);
    ecc_setup(1, 1);
    slot = ecc_new_record(0, curve, ecc_last_key(curve).d);
    doorbell(0);
    ecc_wait(20_000_000, "import");

    // k = n - 1, then E = n, which gives k = 0 and a retry
    ecc_sign_with_nonce(0, curve, slot, ecc_hash(curve, 0), n - 1);
    ecc_sign_with_nonce(0, curve, slot, ecc_hash(curve, 1), n);
    ecc_sign_with_nonce(0, curve, slot, ecc_hash(curve, 2), n + 1);
    entropy_source_on = 1'b1;
    void'(ecc_sign(0, curve, slot, ecc_hash(curve, 3)));
    doorbell(0);
    ecc_wait(20_000_000, "signature with random entropy");
    check_pause(0);
  endtask

  // ECC AND RSA TOGETHER
  task automatic test_ecc_mixed();
    int tag;
    int parts = NP > 4 ? 4 : NP;
    int slots[4];
    key_fixture_t key;
    ecc_setup(parts, 4);
    key = keys[key_index(512, 0)];
    slots[0] = ecc_new_record(0, CURVE_P256, ecc_key(CURVE_P256, 0).d);
    slots[1] = ecc_new_record(1, CURVE_X25519, x25519_scalars[1]);
    import_key(2, key, SLOTS_PER_PART * 2 + 16, tag);
    if (parts > 3) slots[3] = ecc_new_record(3, CURVE_P384, ecc_key(CURVE_P384, 1).d);
    for (int p = 0; p < parts; p++) doorbell(p);
    ecc_wait(40_000_000, "imports");

    for (int round = 0; round < 2; round++) begin
      ecc_sig_t sig = ecc_sig(CURVE_P256, round);
      ecc_point_t peer = ecc_peer(CURVE_P256, round);
      void'(ecc_sign(0, CURVE_P256, slots[0], ecc_hash(CURVE_P256, round)));
      void'(ecc_ecdh(0, CURVE_P256, slots[0], peer.x, peer.y));
      short_modexp(0, tag, 0);
      void'(ecc_x25519(1, slots[1], x25519_publics[round]));
      void'(ecc_verify(1, CURVE_P256, sig.e, ecc_key(CURVE_P256, sig.key).x,
                       ecc_key(CURVE_P256, sig.key).y, sig.r, sig.s));
      mr_round(1, mr_case(512, round), 1'b0, tag, 0);
      crt_sign(2, 512, SLOTS_PER_PART * 2 + 16, random_below(key.modulus, 512), tag, 0);
      short_modexp(2, tag, 0);
      if (parts > 3) begin
        void'(ecc_sign(3, CURVE_P384, slots[3], ecc_hash(CURVE_P384, round)));
        void'(ecc_ecdh(3, CURVE_P384, slots[3], ecc_peer(CURVE_P384, round).x,
                       ecc_peer(CURVE_P384, round).y));
      end
      for (int p = 0; p < parts; p++) doorbell(p);
    end
    ecc_wait(60_000_000, "ECC and RSA on every partition");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // PARTITION RESET DURING AN ECC JOB
  // The target's signatures run far longer than the wait before the reset, so the first one is
  // on a core when the reset is written.
  task automatic test_ecc_part_reset();
    int tag;
    int target = 1;
    int parts = NP > 3 ? 3 : NP;
    int slots[3];
    logic [31:0] data;
    longint unsigned start;
    ecc_setup(parts, 4);
    for (int p = 0; p < parts; p++) begin
      slots[p] = ecc_new_record(p, CURVE_P256, ecc_key(CURVE_P256, p).d);
      doorbell(p);
    end
    ecc_wait(40_000_000, "imports");

    for (int i = 0; i < 2; i++)
      void'(ecc_sign(target, CURVE_P256, slots[target], ecc_hash(CURVE_P256, i)));
    doorbell(target);
    repeat (2_000) @(posedge clk);
    for (int p = 0; p < parts; p++) begin
      if (p == target) continue;
      void'(ecc_sign(p, CURVE_P256, slots[p], ecc_hash(CURVE_P256, p)));
      void'(ecc_ecdh(p, CURVE_P256, slots[p], ecc_peer(CURVE_P256, p).x,
                     ecc_peer(CURVE_P256, p).y));
      short_modexp(p, tag, 0);
      doorbell(p);
    end

    repeat (30_000) @(posedge clk);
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
    apb_write(REG_PART_RESET_DONE, 32'(1 << target));
    ecc_wait(60_000_000, "other partitions during the reset");

    // the record survives the reset, and the partition signs again
    next_tag[target] += 256;
    setup_partition(target, 2);
    void'(ecc_sign(target, CURVE_P256, slots[target], ecc_hash(CURVE_P256, 5)));
    doorbell(target);
    ecc_wait(20_000_000, "partition after its reset");
    for (int p = 0; p < parts; p++) check_pause(p);
  endtask

  // TEST NAMES
  // One fork per test, so that Verilator compiles each test as a function of its own.
  task automatic run_ecc_test(string name);
    case (name)
      "ecc_sign_p256":
      fork
        test_ecc_sign(CURVE_P256);
      join
      "ecc_sign_p384":
      fork
        test_ecc_sign(CURVE_P384);
      join
      "ecc_sign_p521":
      fork
        test_ecc_sign(CURVE_P521);
      join
      "ecc_verify_p256":
      fork
        test_ecc_verify(CURVE_P256);
      join
      "ecc_verify_p384":
      fork
        test_ecc_verify(CURVE_P384);
      join
      "ecc_verify_p521":
      fork
        test_ecc_verify(CURVE_P521);
      join
      "ecc_ecdh_p256":
      fork
        test_ecc_ecdh(CURVE_P256);
      join
      "ecc_ecdh_p384":
      fork
        test_ecc_ecdh(CURVE_P384);
      join
      "ecc_ecdh_p521":
      fork
        test_ecc_ecdh(CURVE_P521);
      join
      "ecc_x25519":
      fork
        test_ecc_x25519(3);
      join
      "ecc_x25519_many":
      fork
        test_ecc_x25519(16);
      join
      "ecc_import":
      fork
        test_ecc_import();
      join
      "ecc_entropy":
      fork
        test_ecc_entropy();
      join
      "ecc_nonce_p256":
      fork
        test_ecc_nonce(CURVE_P256);
      join
      "ecc_nonce_p384":
      fork
        test_ecc_nonce(CURVE_P384);
      join
      "ecc_nonce_p521":
      fork
        test_ecc_nonce(CURVE_P521);
      join
      "ecc_mixed":
      fork
        test_ecc_mixed();
      join
      "ecc_part_reset":
      fork
        test_ecc_part_reset();
      join
      "ecc_fault":
      fork
        test_ecc_fault();
      join
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
