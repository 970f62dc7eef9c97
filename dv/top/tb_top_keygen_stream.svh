  // CHOSEN KEY-GENERATION ENTROPY
  import "DPI-C" function void tlm_kg_stream_clear();
  import "DPI-C" function void tlm_kg_stream_push(longint unsigned word);
  import "DPI-C" function int tlm_kg_rsa_predict(int bits, longint unsigned e);
  import "DPI-C" function int tlm_kg_ecc_predict(int curve);
  import "DPI-C" function int tlm_kg_candidates();
  import "DPI-C" function int tlm_kg_candidate_kind(int index);
  import "DPI-C" function int tlm_kg_candidate_end(int index);
  import "DPI-C" function int tlm_kg_candidate_rounds(int index);
  import "DPI-C" function int tlm_kg_rsa_key_check(int bits, longint unsigned e);
  import "DPI-C" function int tlm_kg_ecc_key_check(int curve);
  import "DPI-C" function int tlm_kg_ecdh_check(int curve);
  import "DPI-C" function int tlm_kg_x25519_key_check();
  import "DPI-C" function longint unsigned tlm_kg_round_cost(int bits);

  typedef struct {
    string  name;
    int     bits;
    longint param;  // e, or the curve code
    string  kinds[$];
    int     twos[$];  // factors of two in the candidate less one
    wide_t  values[$];
    wide_t  host_d;
    wide_t  host_x;
    wide_t  host_y;
  } kg_stream_t;

  kg_stream_t kg_streams[$];

  task automatic load_kg_streams();
    string path;
    string kind;
    int fd;
    if (!$value$plusargs("kg_streams=%s", path)) begin
      fail("no +kg_streams= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "stream") begin
        kg_stream_t stream;
        int count;
        void'($fscanf(fd, "%s %d %d %d", stream.name, stream.bits, stream.param, count));
        kg_streams.push_back(stream);
      end else if (kind == "cand") begin
        string label;
        int twos;
        wide_t value;
        void'($fscanf(fd, "%s %d %h", label, twos, value));
        kg_streams[$].kinds.push_back(label);
        kg_streams[$].twos.push_back(twos);
        kg_streams[$].values.push_back(value);
      end else if (kind == "host") begin
        int curve;
        void'($fscanf(fd, "%d %h %h %h", curve, kg_streams[$].host_d, kg_streams[$].host_x,
                      kg_streams[$].host_y));
      end else begin
        fail($sformatf("%s: unknown line kind %s", path, kind));
        break;
      end
    end
    $fclose(fd);
  endtask

  function automatic kg_stream_t find_stream(string name);
    foreach (kg_streams[i]) if (kg_streams[i].name == name) return kg_streams[i];
    fail($sformatf("no key-generation stream %s", name));
    return kg_streams[0];
  endfunction

  // Labels of the fixture script against the kinds the model finds by itself.
  function automatic int label_kind(string label);
    case (label)
      "division": return 0;
      "gcd": return 1;
      "composite": return 2;
      "deep": return 3;
      "prime": return 4;
      "near": return 5;
      "zero", "high": return 6;
      "valid": return 7;
      default: return -1;
    endcase
  endfunction

  // FEEDER
  // The unit deals words round robin to one buffer per core and then the key-generation FIFO,
  // skipping full buffers. The feeder keeps a copy of the fill of every buffer and presents a
  // word only while no core can take words, so that it knows where each one lands: between the
  // dispatch of a Miller-Rabin sub-job and its end (the context waits for the round), and while
  // the context draws with every core buffer full. In the second case it presents no word past
  // the next candidate that reaches a round, so no word waits on the port at a dispatch.
  localparam int BUFFER_WORDS = 16;
  localparam int KG_BUFFER = CFG.num_cores;

  typedef struct {
    bit dispatch;
    int core;
    int round;
  } feed_event_t;

  bit          feed_on;
  int          feed_part;
  int          feed_bits;
  bit          feed_rsa;
  host_word_t  feed_words[$];
  int          feed_next;  // stream words presented
  int          feed_fill[CFG.num_cores + 1];
  int          feed_pointer;
  int          feed_round_candidate[$];  // candidate of each predicted round
  bit          feed_round_last[$];
  int          feed_rounds;  // Miller-Rabin dispatches seen
  int          feed_round_of_core[CFG.num_cores];
  feed_event_t feed_events[$];
  longint      feed_round_cost;
  int          feed_rounds_checked;
  int          feed_subjobs;
  bit          feed_prep_of_core[CFG.num_cores];

  // KG_RSA_PREP from the cost table of the specification (eight PEs, scrub of the default
  // build), moved to the scrub of this build
  function automatic longint prep_cost(int bits);
    longint table_cost;
    case (bits)
      512: table_cost = 74_008;
      1024: table_cost = 236_612;
      2048: table_cost = 945_976;
      4096: table_cost = 5_998_224;
      default: table_cost = -1;
    endcase
    return table_cost - 1_025 + longint'(tlm_scrub_cycles());
  endfunction

  function automatic int witness_words(int bits);
    int words = (bits + 127) / 128;
    return words < 16 ? words : 16;
  endfunction

  function automatic void feed_push(int target);
    host_word_t word;
    if (target == KG_BUFFER) begin
      word = feed_next < feed_words.size() ? feed_words[feed_next] : {$urandom, $urandom};
      feed_next++;
    end else begin
      word = {$urandom, $urandom};
    end
    entropy_script.push_back(word);
    feed_fill[target]++;
    feed_pointer = (target + 1) % (KG_BUFFER + 1);
  endfunction

  function automatic int feed_target();
    for (int i = 0; i <= KG_BUFFER; i++) begin
      int buffer = (feed_pointer + i) % (KG_BUFFER + 1);
      if (feed_fill[buffer] < BUFFER_WORDS) return buffer;
    end
    return -1;
  endfunction

  function automatic bit cores_short();
    for (int c = 0; c < KG_BUFFER; c++) if (feed_fill[c] < BUFFER_WORDS) return 1'b1;
    return 1'b0;
  endfunction

  // every word of the stream up to the end of a candidate, taken by draws alone
  function automatic void feed_draws_to(int stream_end);
    while (feed_next < stream_end) begin
      entropy_script.push_back(feed_words[feed_next]);
      feed_next++;
      feed_pointer = 0;
    end
  endfunction

  function automatic int next_round_candidate(int after);
    for (int j = after + 1; j < tlm_kg_candidates(); j++)
      if (tlm_kg_candidate_rounds(j) > 0 || tlm_kg_candidate_kind(j) == 7) return j;
    return -1;
  endfunction

  task automatic entropy_settle();
    while (entropy_script.size() != 0 || entropy_valid) @(posedge clk);
  endtask

  // Empty buffers from the flush, then 16 rounds of one word for each core and one for the
  // context, which leaves every buffer full before the request is read.
  task automatic feed_start(int p, int bits, bit rsa);
    ecc_flush_entropy();
    feed_part = p;
    feed_bits = bits;
    feed_rsa = rsa;
    feed_next = 0;
    feed_pointer = 0;
    feed_rounds = 0;
    feed_rounds_checked = 0;
    feed_subjobs = 0;
    feed_events.delete();
    feed_round_cost = rsa ? longint'(tlm_kg_round_cost(bits)) : 0;
    for (int b = 0; b <= KG_BUFFER; b++) feed_fill[b] = 0;
    for (int i = 0; i < BUFFER_WORDS; i++) for (int b = 0; b <= KG_BUFFER; b++) feed_push(b);
    entropy_settle();
    feed_on = 1'b1;
    fork
      feeder();
    join_none
  endtask

  task automatic feeder();
    int first = next_round_candidate(-1);
    if (first >= 0) feed_draws_to(tlm_kg_candidate_end(first));
    while (feed_on) begin
      feed_event_t event_now;
      wait (feed_events.size() != 0 || !feed_on);
      if (!feed_on) break;
      event_now = feed_events.pop_front();
      if (event_now.round >= feed_round_candidate.size()) continue;
      if (event_now.dispatch) begin
        int candidate = feed_round_candidate[event_now.round];
        // the witness words leave the buffer early in the round, well inside this wait
        repeat (3000) @(posedge clk);
        feed_fill[KG_BUFFER] = feed_next - tlm_kg_candidate_end(candidate);
        while (cores_short()) feed_push(feed_target());
      end else if (feed_round_last[event_now.round]) begin
        int next = next_round_candidate(feed_round_candidate[event_now.round]);
        if (next >= 0) feed_draws_to(tlm_kg_candidate_end(next));
      end
    end
  endtask

  task automatic feed_stop();
    feed_on = 1'b0;
    entropy_source_on = 1'b1;
  endtask

  // OBSERVATION OF THE SUB-JOBS
  // A round's core-busy cycles must equal the cost function whatever s of its candidate, and
  // the preparation's its figure in the cost table. The request's charged field must be their
  // sum (match_keygen_record). A round's outcome on core_done (1 for a pass) must follow the
  // model's kind of the candidate.
  function automatic void feed_dispatch(int c, dispatch_t info);
    int round;
    feed_subjobs++;
    feed_prep_of_core[c] = info.job.opcode == OP_KG_RSA_PREP;
    if (info.job.opcode != OP_KG_MR_ROUND) begin
      feed_fill[c] -= info.job.opcode == OP_KG_RSA_PREP ? 3 : 1;
      feed_round_of_core[c] = -1;
      return;
    end
    round = feed_rounds++;
    feed_round_of_core[c] = round;
    feed_fill[c] -= witness_words(feed_bits);
    if (round >= feed_round_candidate.size())
      fail($sformatf("Miller-Rabin sub-job %0d, the model predicts %0d", round + 1,
                     feed_round_candidate.size()));
    feed_events.push_back('{1'b1, c, round});
  endfunction

  function automatic void feed_done(int c, core_done_t info);
    int round = feed_round_of_core[c];
    int candidate;
    bit passes;
    if (feed_prep_of_core[c] && feed_rsa) begin
      if (longint'(info.used) != prep_cost(feed_bits))
        fail($sformatf("KG_RSA_PREP held core %0d for %0d cycles, cost %0d", c, info.used,
                       prep_cost(feed_bits)));
      else pass_check();
      feed_prep_of_core[c] = 1'b0;
    end
    if (round < 0 || round >= feed_round_candidate.size()) return;
    candidate = feed_round_candidate[round];
    passes = tlm_kg_candidate_kind(candidate) == 4;
    feed_rounds_checked++;
    if (longint'(info.used) != feed_round_cost)
      fail($sformatf("round %0d (candidate %0d) held core %0d for %0d cycles, cost %0d", round,
                     candidate, c, info.used, feed_round_cost));
    else pass_check();
    if (info.result != 8'(passes))
      fail($sformatf("round %0d on candidate %0d gave %0d, the model predicts %0d", round,
                     candidate, info.result, passes));
    feed_events.push_back('{1'b0, c, round});
  endfunction

  for (genvar c = 0; c < int'(CFG.num_cores); c++) begin : g_feed
    always @(posedge clk) begin
      if (rst_n && feed_on) begin
        if (u_dut.core_done_valid[c] && int'(u_dut.core_done[c].part) == feed_part)
          feed_done(c, u_dut.core_done[c]);
        if (u_dut.dispatch_valid[c] && int'(u_dut.dispatch.job.part) == feed_part)
          feed_dispatch(c, u_dut.dispatch);
      end
    end
  end

  // PREDICTION
  // The model walks the stream with the rules of the specification and names, for each
  // candidate, the rule that rejects it or the rounds it takes. The fixture script made each
  // candidate for one rule, and both must agree.
  function automatic bit predict_stream(kg_stream_t stream, bit rsa);
    int words = rsa ? (stream.bits + 127) / 128 : curve_words(8'(stream.param));
    int failed;
    tlm_kg_stream_clear();
    feed_words.delete();
    feed_round_candidate.delete();
    feed_round_last.delete();
    foreach (stream.values[i]) begin
      for (int k = words - 1; k >= 0; k--) begin
        feed_words.push_back(stream.values[i][64*k+:64]);
        tlm_kg_stream_push(stream.values[i][64*k+:64]);
      end
    end
    failed = rsa ? tlm_kg_rsa_predict(stream.bits, stream.param) :
        tlm_kg_ecc_predict(int'(stream.param));
    if (failed != 0) begin
      fail($sformatf("%s: %s", stream.name, tlm_kg_message()));
      return 1'b0;
    end
    if (tlm_kg_candidates() != stream.kinds.size())
      fail($sformatf("%s: the model draws %0d candidates, the script made %0d", stream.name,
                     tlm_kg_candidates(), stream.kinds.size()));
    for (int j = 0; j < tlm_kg_candidates() && j < stream.kinds.size(); j++) begin
      if (tlm_kg_candidate_kind(j) != label_kind(stream.kinds[j]))
        fail($sformatf("%s: candidate %0d is %s to the script, kind %0d to the model",
                       stream.name, j, stream.kinds[j], tlm_kg_candidate_kind(j)));
      for (int r = 0; r < tlm_kg_candidate_rounds(j); r++) begin
        feed_round_candidate.push_back(j);
        feed_round_last.push_back(r == tlm_kg_candidate_rounds(j) - 1);
      end
      if (verbose)
        $display("top: %s candidate %0d %s, s = %0d, %0d rounds", stream.name, j,
                 stream.kinds[j], stream.twos[j], tlm_kg_candidate_rounds(j));
    end
    pass_check();
    return 1'b1;
  endfunction

  // KEY CHECKS
  function automatic void stage_memory(int buffer, logic [39:0] addr, int words);
    for (int i = 0; i < words; i++) tlm_kg_stage(buffer, i, mem_read(addr + 40'(8 * i)));
  endfunction

  // A message below N: random words under a top word one below that of N.
  function automatic logic [39:0] place_message(int p, kg_request_t request,
                                                ref host_word_t words[]);
    host_word_t top = mem_read(request.dst + 40'(8 * (request.words - 1)));
    words = new[request.words];
    for (int i = 0; i < request.words; i++) words[i] = {$urandom, $urandom};
    words[request.words-1] = words[request.words-1] % top;
    return place_words(p, words, request.words);
  endfunction

  task automatic sign_and_check(kg_request_t request);
    host_word_t message[];
    desc_t desc = blank_desc(OP_RSA_CRT_SIGN, request.bits);
    int tag;
    desc.slot = request.slot;
    desc.src[0] = place_message(request.part, request, message);
    desc.dst[0] = result_buffer(request.part, request.words);
    tag = queue_desc(request.part, desc, 0);
    doorbell(request.part);
    kg_wait(20_000_000, "signature with the new key");
    if (tlm_expected_status(request.part, tag) != 0) return;
    tlm_kg_clear();
    stage_memory(0, request.dst, request.words);
    for (int i = 0; i < request.words; i++) tlm_kg_stage(1, i, message[i]);
    stage_memory(2, desc.dst[0], request.words);
    if (tlm_kg_rsa_key_check(request.bits, request.e) != 0)
      fail($sformatf("%0d-bit key: %s", request.bits, tlm_kg_message()));
    else pass_check();
    if (tlm_kg_rsa_check(request.bits, request.e) != 0)
      fail($sformatf("%0d-bit key: %s", request.bits, tlm_kg_message()));
    else pass_check();
  endtask

  task automatic ecdh_and_check(kg_request_t request, kg_stream_t stream);
    int w = curve_words(request.curve);
    desc_t desc = ecc_desc(OP_ECDH, request.curve, request.slot);
    int tag;
    desc.src[0] = place_point(request.part, stream.host_x, stream.host_y, w);
    desc.dst[0] = result_buffer(request.part, w);
    tag = queue_desc(request.part, desc, 0);
    doorbell(request.part);
    kg_wait(40_000_000, "ECDH with the new key");
    if (tlm_expected_status(request.part, tag) != 0) return;
    tlm_kg_clear();
    stage_memory(0, request.dst, w);
    stage_memory(1, request.dst + 40'(8 * w), w);
    stage_wide(2, stream.host_d, w);
    stage_memory(3, desc.dst[0], w);
    if (tlm_kg_ecdh_check(int'(request.curve)) != 0)
      fail($sformatf("curve %0d: %s", request.curve, tlm_kg_message()));
    else pass_check();
  endtask

  // TESTS
  // RSA: the model predicts p and q as the first candidates of the stream that pass the rules,
  // the rounds each candidate takes and their outcome. N = p q, the primality of p and q,
  // every round's cost and the signature x^d mod N (d = e^-1 mod lcm(p - 1, q - 1)) are checked
  // against it. d, dp, dq and qinv never leave the engine, so they are checked by property:
  // the signature equals x^d mod N and verifies under e with libcrypto.
  task automatic test_kg_stream_rsa(string name, int part = 0);
    kg_stream_t stream;
    kg_request_t request;
    longint unsigned start;
    kg_setup(part + 1);
    if (kg_streams.size() == 0) load_kg_streams();
    stream = find_stream(name);
    if (!predict_stream(stream, 1'b1)) return;
    watchdog_limit = 400_000_000;
    stall_limit = 100_000_000;
    feed_start(part, stream.bits, 1'b1);
    request = rsa_keygen(part, stream.bits, stream.param);
    doorbell(part);
    start = cycle;
    kg_wait(300_000_000, $sformatf("RSA-%0d generation from a chosen stream", stream.bits));
    $display("top: %s generation took %0d cycles, %0d Miller-Rabin sub-jobs of %0d cycles", name,
             cycle - start, feed_rounds, feed_round_cost);
    feed_stop();
    if (feed_rounds != feed_round_candidate.size() || feed_rounds_checked != feed_rounds)
      fail($sformatf("%s: %0d Miller-Rabin sub-jobs, %0d ended, the model predicts %0d", name,
                     feed_rounds, feed_rounds_checked, feed_round_candidate.size()));
    else pass_check();
    if (!kg_returned(request)) return;
    sign_and_check(request);
    sign_and_check(request);
    check_pause(part);
  endtask

  // ECC: the model predicts d as the first draw in [1, n - 1]. Q = d G is checked on the
  // returned public key, then an ECDSA signature is verified by libcrypto and an ECDH with a
  // host key is compared with the host's own view. An X25519 scalar is the single draw, and
  // u is checked against libcrypto's function of it and 9, then used in an exchange.
  task automatic test_kg_stream_ecc(string name);
    kg_stream_t stream;
    kg_request_t request;
    kg_setup(1);
    if (kg_streams.size() == 0) load_kg_streams();
    stream = find_stream(name);
    if (!predict_stream(stream, 1'b0)) return;
    watchdog_limit = 200_000_000;
    stall_limit = 40_000_000;
    feed_start(0, stream.bits, 1'b0);
    request = ecc_keygen(0, 8'(stream.param));
    doorbell(0);
    kg_wait(100_000_000, $sformatf("%s generation from a chosen stream", name));
    feed_stop();
    if (feed_subjobs != 1) fail($sformatf("%s: %0d sub-jobs, expected one", name, feed_subjobs));
    if (!kg_returned(request)) return;
    tlm_kg_clear();
    stage_memory(0, request.dst, curve_words(request.curve));
    if (request.curve == CURVE_X25519) begin
      if (tlm_kg_x25519_key_check() != 0) fail($sformatf("%s: %s", name, tlm_kg_message()));
      else pass_check();
    end else begin
      stage_memory(1, request.dst + 40'(8 * curve_words(request.curve)),
                   curve_words(request.curve));
      if (tlm_kg_ecc_key_check(int'(request.curve)) != 0)
        fail($sformatf("%s: %s", name, tlm_kg_message()));
      else pass_check();
    end
    use_record(request, 0);
    doorbell(0);
    kg_wait(100_000_000, "a job with the new key");
    if (request.curve != CURVE_X25519) ecdh_and_check(request, stream);
    check_pause(0);
  endtask
