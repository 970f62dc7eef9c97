module tb_srg_core;

  import srg_pkg::*;
  import srg_core_pkg::*;

  // CONFIGURATION
  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
  localparam int CORES = 2;
  localparam int W = 128;  // model limbs
  localparam int EXP_W = 136;  // model exponent limbs
  localparam int SLOTS = 512;
  localparam int PIPE = 16;  // response delay lines
  localparam int HO_ENTRIES = 4;
  localparam int ERROR_LIMIT = 60;  // errors printed
  localparam longint unsigned CYCLE_LIMIT = 64'd400_000_000;
  localparam int JOB_MARGIN = 20_000;  // watchdog slack over the charge

  typedef logic [out_addr_w(CFG)-1:0] out_addr_t;
  typedef logic [ho_addr_w(CFG)-1:0] ho_addr_t;

  typedef int unsigned big_t[W];
  typedef int unsigned exp_t[EXP_W];
  typedef logic [MAX_BITS-1:0] num_t;
  typedef host_word_t words_q_t[$];

  // REFERENCE MODEL
  import "DPI-C" function int srg_modexp_public(output int unsigned r[W], input int unsigned base[W],
                                                input int unsigned exponent[EXP_W], input int ebits,
                                                input int unsigned p[W], input int m, input int k,
                                                output int count[2]);
  import "DPI-C" function int srg_mr_round(input int unsigned n[W], input int m,
                                           input int unsigned a[W], input int is_public,
                                           output int squarings);
  import "DPI-C" function int srg_rsa_crt_sign(output int unsigned s[W], input int unsigned msg[W],
                                               input int unsigned p[W], input int unsigned q[W],
                                               input int unsigned dp[W], input int unsigned dq[W],
                                               input int unsigned qinv[W], input int h,
                                               input longint unsigned blind_p,
                                               input longint unsigned blind_q);
  import "DPI-C" function int srg_mod_reduce(output int unsigned r[W], input int unsigned a[W],
                                             input int na, input int unsigned p[W], input int m);
  import "DPI-C" function int srg_mont_r2(output int unsigned r[W], input int unsigned p[W],
                                          input int m);
  import "DPI-C" function int srg_mont_one(output int unsigned r[W], input int unsigned p[W],
                                           input int m);
  import "DPI-C" function int srg_mod_mul(output int unsigned r[W], input int unsigned a[W],
                                          input int unsigned b[W], input int unsigned p[W],
                                          input int m);
  import "DPI-C" function int srg_mont_mul(output int unsigned c[W], input int unsigned a[W],
                                           input int unsigned b[W], input int unsigned p[W],
                                           input int m);

  // CLOCK, RESET AND FRAME
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  frame_phase_t frame;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign frame = frame_phase_t'(cycle % FRAME_LEN);

  // DUT PORTS
  logic dispatch_valid[CORES];
  dispatch_t dispatch[CORES];
  logic idle[CORES];
  logic entropy_valid[CORES];
  host_word_t entropy_word[CORES];
  logic abort[CORES];
  stage_req_t stage_req[CORES];
  stage_rsp_t stage_rsp[CORES];
  key_req_t key_req[CORES];
  key_rsp_t key_rsp[CORES];
  logic out_wr[CORES];
  out_addr_t out_addr[CORES];
  host_word_t out_data[CORES];
  logic ho_wr[CORES];
  logic ho_rd[CORES];
  ho_addr_t ho_addr[CORES];
  host_word_t ho_wdata[CORES];
  host_word_t ho_rdata[CORES];
  logic done_valid[CORES];
  core_done_t done[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_core
    srg_core #(
        .CFG(CFG),
        .CORE_ID(c)
    ) dut (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .frame_i         (frame),
        .dispatch_valid_i(dispatch_valid[c]),
        .dispatch_i      (dispatch[c]),
        .idle_o          (idle[c]),
        .entropy_valid_i (entropy_valid[c]),
        .entropy_word_i  (entropy_word[c]),
        .abort_i         (abort[c]),
        .stage_req_o     (stage_req[c]),
        .stage_rsp_i     (stage_rsp[c]),
        .key_req_o       (key_req[c]),
        .key_rsp_i       (key_rsp[c]),
        .out_wr_o        (out_wr[c]),
        .out_addr_o      (out_addr[c]),
        .out_data_o      (out_data[c]),
        .ho_wr_o         (ho_wr[c]),
        .ho_rd_o         (ho_rd[c]),
        .ho_addr_o       (ho_addr[c]),
        .ho_wdata_o      (ho_wdata[c]),
        .ho_rdata_i      (ho_rdata[c]),
        .done_valid_o    (done_valid[c]),
        .done_o          (done[c])
    );
  end

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;
  string context_name = "";

  int fixture_line = 0;
  logic verbose = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR %0d: case %0d, %s: %s", cycle, fixture_line, context_name, message);
    end
  endfunction

  function automatic void check(string what, logic [MAX_BITS-1:0] seen, logic [MAX_BITS-1:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen %0h, expected %0h", what, seen, expected));
  endfunction

  // MEMORY MODELS
  host_word_t stage_mem[MAX_PARTITIONS][STAGE_WORDS];
  host_word_t key_mem[SLOTS][SLOT_WORDS];
  key_owner_t key_owner[SLOTS];
  host_word_t ho_mem[HO_ENTRIES][64];
  host_word_t out_mem[CORES][128];

  stage_rsp_t stage_pipe[CORES][PIPE];
  key_rsp_t key_pipe[CORES][PIPE];

  // JOB STATE
  // What the monitors need to know of the job each core runs, set by the driver at dispatch.
  logic active[CORES];
  dispatch_t job_of[CORES];
  int unsigned stage_latency[CORES];
  int unsigned stage_span[CORES];  // staging words of the job's operands
  int unsigned record_length[CORES];  // key slots the job may touch from key_slot
  longint unsigned abort_cycle[CORES];  // 0 when no abort
  int unsigned out_writes[CORES];
  int unsigned out_late[CORES];  // result words written from the abort cycle on
  int unsigned out_bad[CORES];
  int unsigned key_writes[CORES];
  int unsigned key_reads[CORES];
  int unsigned key_refused[CORES];
  int unsigned key_writes_at_abort[CORES];
  int unsigned ho_writes[CORES];
  int unsigned ho_reads[CORES];
  logic done_seen[CORES];
  core_done_t done_record[CORES];
  longint unsigned done_cycle[CORES];
  longint unsigned dispatch_at[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_model
    always @(posedge clk) begin
      if (!rst_n) begin
        stage_rsp[c] <= '0;
        key_rsp[c] <= '0;
        ho_rdata[c] <= '0;
      end else begin
        automatic int unsigned slot_now = (cycle + 1) % PIPE;

        // staging reads
        if (stage_req[c].valid) begin
          automatic int unsigned distance;
          distance = (int'(stage_req[c].addr) + STAGE_WORDS - int'(job_of[c].job.stage_base)) %
              STAGE_WORDS;
          if (frame != frame_phase_t'(c)) fail($sformatf("core %0d staging read on phase %0d", c, frame));
          if (!active[c]) fail($sformatf("core %0d staging read while idle", c));
          if (stage_req[c].part != job_of[c].job.part) fail($sformatf("core %0d staging read of partition %0d", c, stage_req[c].part));
          if (stage_req[c].addr >= STAGE_WORDS || distance >= stage_span[c]) begin
            fail($sformatf("core %0d staging read at %0d outside the job's operands", c, stage_req[c].addr));
          end
          stage_pipe[c][(cycle+stage_latency[c])%PIPE] = '{
              valid: 1'b1,
              rdata: (stage_req[c].addr < STAGE_WORDS) ? stage_mem[stage_req[c].part][stage_req[c].addr] : '0
          };
        end
        stage_rsp[c] <= stage_pipe[c][slot_now];
        stage_pipe[c][slot_now] = '0;

        // key store, refusing slots of other partitions
        if (key_req[c].valid) begin
          automatic key_rsp_t response = '{valid: 1'b1, error: 1'b0, rdata: '0};
          automatic slot_id_t slot = key_req[c].slot;
          automatic int unsigned offset = (int'(slot) + SLOTS - int'(job_of[c].job.key_slot)) % SLOTS;
          if (frame != frame_phase_t'(c)) fail($sformatf("core %0d key access on phase %0d", c, frame));
          if (!active[c]) fail($sformatf("core %0d key access while idle", c));
          if (key_req[c].part != job_of[c].job.part) fail($sformatf("core %0d key access for partition %0d", c, key_req[c].part));
          if (offset >= record_length[c]) fail($sformatf("core %0d key access to slot %0d outside the record", c, slot));
          if (!key_owner[slot].assigned || key_owner[slot].owner != key_req[c].part) begin
            response.error = 1'b1;
            key_refused[c]++;
          end else if (key_req[c].write) begin
            key_mem[slot][key_req[c].word] = key_req[c].wdata;
          end else begin
            response.rdata = key_mem[slot][key_req[c].word];
          end
          if (key_req[c].write) key_writes[c]++;
          else key_reads[c]++;
          key_pipe[c][(cycle+KEY_RSP_LATENCY)%PIPE] = response;
        end
        key_rsp[c] <= key_pipe[c][slot_now];
        key_pipe[c][slot_now] = '0;

        // output slot
        if (out_wr[c]) begin
          if (!active[c]) fail($sformatf("core %0d result write while idle", c));
          if ($isunknown(out_data[c])) fail($sformatf("core %0d unknown result word", c));
          out_mem[c][out_addr[c]] = out_data[c];
          out_writes[c]++;
          if (abort_cycle[c] != 0 && cycle >= abort_cycle[c]) out_late[c]++;
          if (out_addr[c] >= job_of[c].job.size_bits / 64) out_bad[c]++;
        end

        // hand-over entry
        if (ho_wr[c]) begin
          ho_mem[job_of[c].handover][ho_addr[c]] = ho_wdata[c];
          ho_writes[c]++;
        end
        if (ho_rd[c]) begin
          ho_rdata[c] <= ho_mem[job_of[c].handover][ho_addr[c]];
          ho_reads[c]++;
        end
        if ((ho_wr[c] || ho_rd[c]) && (!active[c] || job_of[c].job.opcode != OP_RSA_CRT_SIGN)) begin
          fail($sformatf("core %0d hand-over access outside a CRT half", c));
        end

        if (done_valid[c]) begin
          if (!active[c] || done_seen[c]) fail($sformatf("core %0d unexpected done", c));
          done_seen[c] = 1'b1;
          done_record[c] = done[c];
          done_cycle[c] = cycle;
        end
      end
    end
  end

  // The halves of one CRT job never touch the hand-over entry at once.
  always @(posedge clk) begin
    if (rst_n && (ho_wr[0] || ho_rd[0]) && (ho_wr[1] || ho_rd[1]) &&
        job_of[0].handover == job_of[1].handover) begin
      fail("both cores on one hand-over entry in the same cycle");
    end
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_srg_core: cycle limit reached");
  end

  int unsigned hung_jobs = 0;
  logic last_hung = 1'b0;

  task automatic reset_cores();
    @(posedge clk);
    for (int c = 0; c < CORES; c++) begin
      dispatch_valid[c] <= 1'b0;
      entropy_valid[c] <= 1'b0;
      abort[c] <= 1'b0;
    end
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // NUMBER HELPERS
  function automatic void to_limbs(input num_t value, output big_t limbs);
    for (int i = 0; i < W; i++) limbs[i] = value[32*i+:32];
  endfunction

  // The model writes only its m limbs of an output array, and the rest is left undefined.
  function automatic num_t from_limbs(input big_t limbs, input int m);
    num_t value = '0;
    for (int i = 0; i < m; i++) value[32*i+:32] = limbs[i];
    return value;
  endfunction

  function automatic int trailing_zeros(num_t value);
    for (int i = 0; i < MAX_BITS; i++) if (value[i]) return i;
    return MAX_BITS;
  endfunction

  function automatic int bit_length(num_t value);
    for (int i = MAX_BITS - 1; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  function automatic num_t model_modexp(num_t base, num_t exponent, int ebits, num_t modulus, int m);
    big_t base_limbs, modulus_limbs, result;
    exp_t exponent_limbs;
    int count[2];
    to_limbs(base, base_limbs);
    to_limbs(modulus, modulus_limbs);
    for (int i = 0; i < EXP_W; i++) exponent_limbs[i] = (i < W) ? exponent[32*i+:32] : 0;
    if (srg_modexp_public(result, base_limbs, exponent_limbs, ebits, modulus_limbs, m, 0, count) != 0) begin
      fail("model refused a modular exponentiation");
    end
    return from_limbs(result, m);
  endfunction

  // value in the Montgomery form of a half: x 2^(32 h) mod p
  function automatic num_t model_to_mont(num_t value, num_t p, int h);
    big_t one, value_limbs, p_limbs, result;
    to_limbs(p, p_limbs);
    to_limbs(value, value_limbs);
    void'(srg_mont_one(one, p_limbs, h));
    void'(srg_mod_mul(result, value_limbs, one, p_limbs, h));
    return from_limbs(result, h);
  endfunction

  function automatic num_t model_mont_square(num_t value, num_t p, int h);
    big_t value_limbs, p_limbs, result;
    to_limbs(p, p_limbs);
    to_limbs(value, value_limbs);
    void'(srg_mont_mul(result, value_limbs, value_limbs, p_limbs, h));
    return from_limbs(result, h);
  endfunction

  // x^d mod p for a message of 2h limbs and a prime of h
  function automatic num_t model_half_power(num_t message, num_t exponent, num_t p, int h);
    big_t message_limbs, p_limbs, reduced;
    to_limbs(message, message_limbs);
    to_limbs(p, p_limbs);
    void'(srg_mod_reduce(reduced, message_limbs, 2 * h, p_limbs, h));
    return model_modexp(from_limbs(reduced, h), exponent, bit_length(exponent), p, h);
  endfunction

  function automatic num_t model_r2(num_t p, int h);
    big_t p_limbs, result;
    to_limbs(p, p_limbs);
    void'(srg_mont_r2(result, p_limbs, h));
    return from_limbs(result, h);
  endfunction

  // (r^e, r^-1) in Montgomery form, the inverse by Fermat
  task automatic model_pair(input num_t r, input num_t e, input num_t p, input int h,
                            output num_t r_e, output num_t r_inv);
    num_t p_minus_2 = p - 2;
    r_e = model_to_mont(model_modexp(r, e, bit_length(e) < 2 ? 2 : bit_length(e), p, h), p, h);
    r_inv = model_to_mont(model_modexp(r, p_minus_2, bit_length(p_minus_2), p, h), p, h);
  endtask

  // FIXTURE
  typedef struct {
    int   bits;
    num_t e;
    num_t p;
    num_t q;
    num_t d;
    num_t dp;
    num_t dq;
    num_t qinv;
    num_t n;
  } rsa_key_t;

  rsa_key_t key;
  int key_part = 0;
  int key_slot = 0;
  int job_count = 0;
  int denied_slot = -1;  // a slot of the record taken from the partition for the next signature
  int pinned_core = -1;
  int follow_core = -1;  // the job after an abort runs on the aborted core
  int imports = 0;
  words_q_t no_entropy;

  // abort of the next job: its kind and the cycle after dispatch, negative from the charge
  string abort_kind = "";
  int abort_at = 0;

  // cycles of private jobs with status OK, by operation, half and size
  int unsigned private_min[string];
  int unsigned private_max[string];
  int unsigned private_count[string];
  int unsigned private_charge[string];
  int unsigned public_max[string];
  int unsigned public_bound[string];

  function automatic int slots_half(int bits);
    return (bits + 1023) / 1024;
  endfunction

  function automatic int slots_full(int bits);
    return (bits + 511) / 512;
  endfunction

  // 64-bit words of a prime-sized field, n / 2 bits
  function automatic int half_words(int bits);
    return (bits / 2 + 63) / 64;
  endfunction

  function automatic int record_slots(int bits);
    return 1 + 11 * slots_half(bits) + 2 * slots_full(bits);
  endfunction

  function automatic void put_words(ref words_q_t words, input num_t value, input int count);
    for (int i = 0; i < count; i++) words.push_back(value[64*i+:64]);
  endfunction

  function automatic void stage_load(int part, int base, words_q_t words);
    for (int i = 0; i < words.size(); i++) stage_mem[part][(base+i)%STAGE_WORDS] = words[i];
  endfunction

  // RUNNING ONE JOB
  task automatic run_job(input int core, input dispatch_t request, input words_q_t entropy,
                         input int span, input int record, input int abort_after,
                         output core_done_t report);
    longint unsigned dispatch_cycle;
    longint unsigned measured;
    int unsigned limit;
    int entropy_index = 0;
    logic delivered;

    // wait for an idle core and the cycle before the dispatch phase
    do @(posedge clk); while (!(idle[core] === 1'b1 && (cycle + 1) % FRAME_LEN == FRAME_DISPATCH_PHASE));

    job_of[core] = request;
    stage_span[core] = span;
    record_length[core] = record;
    stage_latency[core] = 1 + job_count % FRAME_LEN;
    out_writes[core] = 0;
    out_late[core] = 0;
    out_bad[core] = 0;
    key_writes[core] = 0;
    key_reads[core] = 0;
    key_refused[core] = 0;
    key_writes_at_abort[core] = 0;
    ho_writes[core] = 0;
    ho_reads[core] = 0;
    done_seen[core] = 1'b0;
    for (int i = 0; i < 128; i++) out_mem[core][i] = 64'hDEAD_BEEF_0BAD_F00D;
    dispatch_cycle = cycle + 1;
    dispatch_at[core] = dispatch_cycle;
    abort_cycle[core] = (abort_after != 0) ? dispatch_cycle + longint'(abort_after) : 0;
    active[core] = 1'b1;
    dispatch_valid[core] <= 1'b1;
    dispatch[core] <= request;
    limit = int'(request.job.cost) + JOB_MARGIN;
    job_count++;

    forever begin
      @(posedge clk);
      dispatch_valid[core] <= 1'b0;
      if (cycle > dispatch_cycle && idle[core] !== 1'b0 && !done_seen[core]) begin
        fail($sformatf("core %0d idle while its job runs", core));
      end
      if (done_seen[core]) break;

      // entropy words in the cycles after dispatch
      if (entropy_index < entropy.size()) begin
        entropy_valid[core] <= 1'b1;
        entropy_word[core] <= entropy[entropy_index];
        entropy_index++;
      end else begin
        entropy_valid[core] <= 1'b0;
        entropy_word[core] <= '0;
      end
      abort[core] <= abort_cycle[core] != 0 && cycle + 1 == abort_cycle[core];
      if (abort_cycle[core] != 0 && cycle + 1 == abort_cycle[core]) begin
        key_writes_at_abort[core] = key_writes[core];
      end
      if (cycle - dispatch_cycle > limit) break;
    end

    // A hung core is reset, so the cases after it still run.
    last_hung = !done_seen[core];
    if (!done_seen[core]) begin
      fail($sformatf("core %0d watchdog: no done after %0d cycles", core, limit));
      hung_jobs++;
      reset_cores();
      report = '0;
      active[core] = 1'b0;
      return;
    end

    report = done_record[core];
    measured = done_cycle[core] - dispatch_cycle + 1;
    delivered = abort_after != 0 && abort_cycle[core] <= done_cycle[core];
    if (abort_after != 0 && !delivered) begin
      fail($sformatf("job ended after %0d cycles, before its abort, with status %0h", measured,
                     report.status));
    end
    if (delivered && abort_after < int'(request.job.cost) - int'(scrub_cycles(CFG))) begin
      check("status of an aborted job", MAX_BITS'(report.status), MAX_BITS'(ST_FAULT));
    end
    if (delivered) begin
      follow_core = core;
      $display("note: %s: abort %0d cycles after dispatch, used %0d, status %0h", context_name,
               abort_after, report.used, report.status);
    end
    abort[core] <= 1'b0;
    if ($isunknown(report)) fail($sformatf("unknown bits in the done report %p", report));
    check("used against the measured cycles", MAX_BITS'(report.used), MAX_BITS'(measured));
    check("partition", MAX_BITS'(report.part), MAX_BITS'(request.job.part));
    check("job id", MAX_BITS'(report.job_id), MAX_BITS'(request.job.job_id));
    check("half", MAX_BITS'(report.half), MAX_BITS'(request.half));
    check("aborted", MAX_BITS'(report.aborted), MAX_BITS'(delivered));
    if (report.used > request.job.cost) begin
      fail($sformatf("used %0d above the charge %0d", report.used, request.job.cost));
    end
    if (key_refused[core] != 0 && denied_slot < 0) fail($sformatf("%0d key accesses refused", key_refused[core]));
    if (out_late[core] != 0) fail($sformatf("%0d result words written after the abort", out_late[core]));
    if (out_bad[core] != 0) fail($sformatf("%0d result words written past the result", out_bad[core]));

    // idle in the cycle after done
    @(posedge clk);
    if (idle[core] !== 1'b1) fail($sformatf("core %0d not idle after done", core));
    active[core] = 1'b0;
  endtask

  function automatic int pick_core();
    int core = (follow_core >= 0) ? follow_core : (pinned_core >= 0) ? pinned_core : job_count % CORES;
    follow_core = -1;
    return core;
  endfunction

  function automatic dispatch_t new_dispatch(opcode_e opcode, int part, int bits, int exp_bits,
                                             logic is_public, int slot, int base, int entropy,
                                             crt_half_e half);
    dispatch_t request = '0;
    request.job.part = part_id_t'(part);
    request.job.job_id = 4'(job_count * 7);
    request.job.opcode = opcode;
    request.job.is_public = is_public;
    request.job.curve = CURVE_NONE;
    request.job.size_bits = size_bits_t'(bits);
    request.job.exp_bits = size_bits_t'(exp_bits);
    request.job.key_slot = slot_id_t'(slot);
    request.job.stage_base = stage_addr_t'(base);
    request.job.cost = op_cost(CFG, opcode, size_bits_t'(bits), size_bits_t'(exp_bits), half);
    request.job.entropy_words = ENTROPY_CNT_W'(entropy);
    request.half = half;
    request.handover = core_id_t'(job_count % HO_ENTRIES);
    return request;
  endfunction

  function automatic int take_abort(string kind, dispatch_t request);
    int at = 0;
    if (abort_kind == kind) begin
      at = (abort_at < 0) ? int'(request.job.cost) + abort_at : abort_at;
      abort_kind = "";
    end
    return at;
  endfunction

  // An abort of kind first_pair or second_pair arrives abort_at cycles into the first write-back
  // of the half's blinding pair.
  function automatic int take_pair_abort(string kind, int bits);
    int at = 0;
    if (abort_kind == kind) begin
      at = pair_write_start(bits) + abort_at;
      abort_kind = "";
    end
    return at;
  endfunction

  // EARLY ENDS
  // Cycles of a job that ends early. A step lasts its unit's cycles plus the cycle that starts it.
  function automatic int unsigned step_alu(alu_op_e op, int unsigned m);
    return alu_cycles(op, m) + 1;
  endfunction

  function automatic int unsigned step_xfer(xfer_op_e op, int unsigned m);
    return xfer_cycles(op, m) + 1;
  endfunction

  function automatic int unsigned early_cost(int unsigned steps);
    return steps + scrub_cycles(CFG) + 1;
  endfunction

  // cycles from the dispatch of a CRT half to the step that writes r^e back
  function automatic int unsigned pair_write_start(int bits);
    int unsigned m = bits / 32;
    int unsigned even = 2 * half_words(bits);
    return 3 + step_xfer(XFER_KEY_IN, m) + step_xfer(XFER_STAGE_IN, m) + step_alu(ALU_CMP, m) +
        3 * step_xfer(XFER_KEY_IN, even) + QINIT_CYCLES + 1 + 2 * rsa_product(m / 2, CFG.num_pe);
  endfunction

  function automatic int unsigned message_range_cost(int bits);
    int unsigned m = bits / 32;
    return early_cost(4 + step_xfer(XFER_KEY_IN, m) + step_xfer(XFER_STAGE_IN, m) +
                      step_alu(ALU_CMP, m));
  endfunction

  function automatic int unsigned candidate_range_cost(int bits);
    int unsigned m = bits / 32;
    return early_cost(6 + 3 * step_xfer(XFER_STAGE_IN, m) + QINIT_CYCLES + 1 +
                      step_alu(ALU_CONST, m) + 2 * step_alu(ALU_LSUB, m) + step_alu(ALU_ZERO, m) +
                      step_alu(ALU_CMP, m) + m);
  endfunction

  // COST BOOKKEEPING
  function automatic void account(string name, dispatch_t request, core_done_t report);
    string label = $sformatf("%s %0d", name, request.job.size_bits);
    if (report.aborted) return;
    if (request.job.opcode inside {OP_RSA_CRT_SIGN, OP_RSA_IMPORT, OP_KG_MR_ROUND, OP_KG_RSA_PREP} ||
        (request.job.opcode == OP_RSA_MR_ROUND && !request.job.is_public)) begin
      if (report.status != ST_OK) return;
      if (!private_count.exists(label)) begin
        private_min[label] = report.used;
        private_max[label] = report.used;
        private_count[label] = 0;
      end
      if (report.used < private_min[label]) private_min[label] = report.used;
      if (report.used > private_max[label]) private_max[label] = report.used;
      private_count[label]++;
      private_charge[label] = request.job.cost;
      check($sformatf("%s cycles against the cost function", label), MAX_BITS'(report.used),
            MAX_BITS'(request.job.cost));
    end else begin
      if (!public_max.exists(label) || report.used > public_max[label]) begin
        public_max[label] = report.used;
        public_bound[label] = request.job.cost;
      end
    end
  endfunction

  // PUBLIC OPERATIONS
  // A forced core runs the job beside one on the other core, in another partition and at
  // another staging base.
  task automatic do_modexp(int fd, int forced_core = -1);
    int bits, ebits;
    num_t base, exponent, modulus, expected, model;
    dispatch_t request;
    core_done_t report;
    words_q_t words;
    int core = (forced_core >= 0) ? forced_core : pick_core();
    int part = (job_count + core) % MAX_PARTITIONS;
    int stage_base = (job_count * 53 + core * 96) % STAGE_WORDS;
    int abort_after;
    int exp_words;

    void'($fscanf(fd, "%d %d %h %h %h %h", bits, ebits, base, exponent, modulus, expected));
    context_name = $sformatf("modexp %0d, exponent %0d bits, core %0d", bits, ebits, core);
    exp_words = (ebits + 63) / 64;
    put_words(words, base, bits / 64);
    put_words(words, exponent, exp_words);
    put_words(words, modulus, bits / 64);
    stage_load(part, stage_base, words);

    request = new_dispatch(OP_RSA_MODEXP, part, bits, ebits, 1'b1, 0, stage_base, 0, HALF_NONE);
    abort_after = take_abort("modexp", request);
    run_job(core, request, no_entropy, words.size(), 0, abort_after, report);
    if (last_hung) return;
    account("modexp", request, report);
    if (abort_after != 0) return;

    model = model_modexp(base, exponent, ebits, modulus, bits / 32);
    check("model against the fixture", model, expected);
    check("status", MAX_BITS'(report.status), MAX_BITS'(ST_OK));
    check("result code", MAX_BITS'(report.result), 0);
    check("result words written", MAX_BITS'(out_writes[core]), MAX_BITS'(bits / 64));
    for (int i = 0; i < bits / 64; i++) begin
      check($sformatf("result word %0d", i), MAX_BITS'(out_mem[core][i]), MAX_BITS'(expected[64*i+:64]));
    end
    if (key_writes[core] + key_reads[core] + ho_writes[core] + ho_reads[core] != 0) begin
      fail("public job used the key store or the hand-over entry");
    end
  endtask

  task automatic do_mr(int fd);
    int bits, is_public, expected, model, squarings;
    num_t w, a;
    big_t w_limbs, a_limbs;
    dispatch_t request;
    core_done_t report;
    words_q_t words;
    int core = pick_core();
    int part = job_count % MAX_PARTITIONS;
    int stage_base = (job_count * 53) % STAGE_WORDS;

    void'($fscanf(fd, "%d %d %h %h %d", bits, is_public, w, a, expected));
    context_name = $sformatf("Miller-Rabin %0d, public %0d, core %0d", bits, is_public, core);
    put_words(words, w, bits / 64);
    put_words(words, a, bits / 64);
    stage_load(part, stage_base, words);

    request = new_dispatch(OP_RSA_MR_ROUND, part, bits, 0, 1'(is_public), 0, stage_base, 0, HALF_NONE);
    run_job(core, request, no_entropy, words.size(), 0, take_abort("mr", request), report);
    if (last_hung) return;
    account(is_public ? "mr public" : "mr private", request, report);
    if (report.aborted) return;

    // The model runs the plain round, and the core fails every candidate with s above the tail.
    to_limbs(w, w_limbs);
    to_limbs(a, a_limbs);
    model = srg_mr_round(w_limbs, bits / 32, a_limbs, is_public, squarings);
    if (trailing_zeros(w - 1) > MR_TAIL_BITS) model = 0;
    check("model against the fixture", MAX_BITS'(model), MAX_BITS'(expected));
    check("result words written", MAX_BITS'(out_writes[core]), 0);

    // a candidate below 2^(n-1) is refused
    if (bit_length(w) < bits) begin
      check("status", MAX_BITS'(report.status), MAX_BITS'(ST_OUT_OF_RANGE));
      check("result code", MAX_BITS'(report.result), 0);
      check("cycles of a short candidate", MAX_BITS'(report.used),
            MAX_BITS'(candidate_range_cost(bits)));
    end else begin
      check("status", MAX_BITS'(report.status), MAX_BITS'(ST_OK));
      check("result code", MAX_BITS'(report.result), MAX_BITS'(expected));
    end
  endtask

  // KEYS
  task automatic read_key(int fd);
    void'($fscanf(fd, "%d %h %h %h %h %h %h %h %h", key.bits, key.e, key.p, key.q, key.d, key.dp,
                  key.dq, key.qinv, key.n));
  endtask

  // expected record for the blinding factors r_p and r_q
  task automatic expected_record(input host_word_t r_p, input host_word_t r_q, input num_t d_field,
                                 output host_word_t record[$]);
    int bits = key.bits;
    int half = slots_half(bits);
    int full = slots_full(bits);
    int h = bits / 64;
    num_t fields[11];
    int starts[11];
    int lengths[11];
    int words[11];

    record = {};
    for (int i = 0; i < record_slots(bits) * SLOT_WORDS; i++) record.push_back('0);
    record[0] = {key.e[31:0], 8'h00, 16'(bits), 8'h01};
    record[1] = 64'(record_slots(bits));

    fields[0] = key.p;
    fields[1] = key.q;
    fields[2] = key.dp;
    fields[3] = key.dq;
    fields[4] = key.qinv;
    fields[5] = d_field;
    fields[6] = key.p * key.q;
    fields[7] = model_r2(key.p, h);
    fields[8] = model_r2(key.q, h);
    model_pair(num_t'(r_p), key.e, key.p, h, fields[9], fields[10]);
    for (int i = 0; i < 11; i++) begin
      lengths[i] = (i == 5 || i == 6) ? full : half;
      words[i] = (i == 5 || i == 6) ? bits / 64 : half_words(bits);
      starts[i] = (i == 0) ? 1 : starts[i-1] + lengths[i-1];
    end
    starts[9] = 1 + 7 * half + 2 * full;
    for (int i = 0; i < 9; i++) begin
      for (int j = 0; j < words[i]; j++) record[starts[i]*SLOT_WORDS+j] = fields[i][64*j+:64];
    end

    // pairs: r^e then r^-1, one half-size field each
    for (int prime = 0; prime < 2; prime++) begin
      num_t r_e, r_inv;
      int start = 1 + 7 * half + 2 * full + 2 * half * prime;
      if (prime == 0) begin
        r_e = fields[9];
        r_inv = fields[10];
      end else begin
        model_pair(num_t'(r_q), key.e, key.q, h, r_e, r_inv);
      end
      for (int j = 0; j < half_words(bits); j++) begin
        record[start*SLOT_WORDS+j] = r_e[64*j+:64];
        record[(start+half)*SLOT_WORDS+j] = r_inv[64*j+:64];
      end
    end
  endtask

  function automatic string field_name(int slot_offset, int bits);
    int half = slots_half(bits);
    int full = slots_full(bits);
    string names[11] = '{"p", "q", "dp", "dq", "qinv", "d", "N", "R^2 mod p", "R^2 mod q",
                         "p pair", "q pair"};
    int start = 1;
    if (slot_offset == 0) return "header";
    for (int i = 0; i < 11; i++) begin
      int length = (i == 5 || i == 6) ? full : (i >= 9 ? 2 * half : half);
      if (slot_offset < start + length) return names[i];
      start += length;
    end
    return "beyond the record";
  endfunction

  // A stale record of the wrong values, which the job must overwrite or zeroize.
  task automatic stale_record(int part, int slot, int bits);
    for (int s = 0; s < record_slots(bits); s++) begin
      key_owner[slot+s] = '{assigned: 1'b1, owner: part_id_t'(part)};
      for (int j = 0; j < SLOT_WORDS; j++) key_mem[slot+s][j] = {$urandom, $urandom};
    end
  endtask

  // a field of whole slots, zero above its words
  function automatic void write_field(int slot, int slot_offset, num_t value, int words,
                                      int slots);
    for (int j = 0; j < slots * SLOT_WORDS; j++) begin
      key_mem[slot+slot_offset+j/SLOT_WORDS][j%SLOT_WORDS] = (j < words) ? value[64*j+:64] : '0;
    end
  endfunction

  // the record read back against the expected one, or against zero when none is given
  task automatic check_record(int slot, int bits, host_word_t record[$]);
    int mismatches = 0;
    for (int i = 0; i < record_slots(bits) * SLOT_WORDS; i++) begin
      host_word_t expected = (record.size() == 0) ? '0 : record[i];
      checks++;
      if (key_mem[slot+i/SLOT_WORDS][i%SLOT_WORDS] !== expected) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf("record %s, slot %0d word %0d: seen %h, expected %h",
                         field_name(i / SLOT_WORDS, bits), i / SLOT_WORDS, i % SLOT_WORDS,
                         key_mem[slot+i/SLOT_WORDS][i%SLOT_WORDS], expected));
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%0d record words differ in all", mismatches));
  endtask

  // Status names of key jobs: ok, key_invalid (a blob check, nothing written) and key_discard
  // (the round or the consistency test, record zeroized).
  task automatic do_import(int fd);
    int part, slot;
    string status_name;
    host_word_t r_p, r_q, r_x;
    dispatch_t request;
    core_done_t report;
    words_q_t words;
    host_word_t record[$];
    int bits = key.bits;
    int core = pick_core();
    int stage_base = (job_count * 53) % STAGE_WORDS;
    int abort_after;
    status_e expected_status;
    logic discard;

    void'($fscanf(fd, "%d %d %s %h %h %h", part, slot, status_name, r_p, r_q, r_x));
    if (status_name == "ok") begin
      key_part = part;
      key_slot = slot;
    end
    expected_status = (status_name == "ok") ? ST_OK : ST_KEY_INVALID;
    discard = status_name inside {"key_discard", "key_composite"};
    context_name = $sformatf("import %0d, slot %0d, partition %0d, core %0d, %s", bits, slot, part,
                             core, status_name);
    put_words(words, key.p, half_words(bits));
    put_words(words, key.q, half_words(bits));
    put_words(words, key.dp, half_words(bits));
    put_words(words, key.dq, half_words(bits));
    put_words(words, key.qinv, half_words(bits));
    put_words(words, key.e, 1);
    check("blob words", MAX_BITS'(words.size()), MAX_BITS'(5 * half_words(bits) + 1));
    stage_load(part, stage_base, words);
    stale_record(part, slot, bits);

    request = new_dispatch(OP_RSA_IMPORT, part, bits, 0, 1'b0, slot, stage_base, 3, HALF_NONE);
    abort_after = take_abort("import", request);
    run_job(core, request, {r_p, r_q, r_x}, words.size(), record_slots(bits), abort_after, report);
    if (last_hung) return;
    account("import", request, report);
    if (abort_after != 0) return;

    check("status", MAX_BITS'(report.status), MAX_BITS'(expected_status));
    check("result code", MAX_BITS'(report.result), 0);
    check("result words written", MAX_BITS'(out_writes[core]), 0);
    if (status_name == "key_composite") begin
      check("cycles of an import whose p fails its round", MAX_BITS'(report.used),
            MAX_BITS'(early_cost(2 + rsa_import_checks(bits) + rsa_import_fields(bits) +
                                 rsa_import_round(CFG.num_pe, bits) + rsa_discard(bits))));
    end
    if (status_name == "key_invalid") begin
      check("key words written by an invalid import", MAX_BITS'(key_writes[core]), 0);
    end else if (discard) begin
      check_record(slot, bits, record);
    end else begin
      expected_record(r_p, r_q, '0, record);
      check_record(slot, bits, record);
    end
  endtask

  // KEY-GENERATION SUB-JOBS
  task automatic do_kg_round(int fd);
    int bits, field, expected, count;
    num_t candidate, other;
    host_word_t entropy[$];
    dispatch_t request;
    core_done_t report;
    int core = pick_core();
    int part = 5;
    int slot = 400;
    int h_words;

    void'($fscanf(fd, "%d %d %h %h %d %d", bits, field, candidate, other, expected, count));
    for (int i = 0; i < count; i++) begin
      host_word_t word;
      void'($fscanf(fd, "%h", word));
      entropy.push_back(word);
    end
    h_words = half_words(bits);
    context_name = $sformatf("key-generation round %0d, field %0d, core %0d", bits, field, core);
    stale_record(part, slot, bits);
    write_field(slot, 1, field ? other : candidate, h_words, slots_half(bits));
    write_field(slot, 1 + slots_half(bits), field ? candidate : other, h_words, slots_half(bits));

    request = new_dispatch(OP_KG_MR_ROUND, part, bits, field, 1'b0, slot, 0, count, HALF_NONE);
    run_job(core, request, entropy, 0, record_slots(bits), take_abort("kgmr", request), report);
    if (last_hung) return;
    account("kg round", request, report);
    if (report.aborted) return;

    check("status", MAX_BITS'(report.status), MAX_BITS'(ST_OK));
    check("result code", MAX_BITS'(report.result), MAX_BITS'(expected));
    check("result words written", MAX_BITS'(out_writes[core]), 0);
    check("key words written by a round", MAX_BITS'(key_writes[core]), 0);
  endtask

  // The key generator has written p, q, dp, dq, qinv, d and the header's e, and the header is
  // not valid yet.
  task automatic do_kg_prep(int fd);
    int part, slot;
    string status_name;
    host_word_t r_p, r_q, r_x;
    dispatch_t request;
    core_done_t report;
    host_word_t record[$];
    int bits = key.bits;
    int core = pick_core();
    int half = slots_half(bits);
    status_e expected_status;

    void'($fscanf(fd, "%d %d %s %h %h %h", part, slot, status_name, r_p, r_q, r_x));
    expected_status = (status_name == "ok") ? ST_OK : ST_KEY_INVALID;
    context_name = $sformatf("key preparation %0d, slot %0d, core %0d, %s", bits, slot, core,
                             status_name);
    stale_record(part, slot, bits);
    key_mem[slot][0] = {key.e[31:0], 32'd0};
    for (int j = 1; j < SLOT_WORDS; j++) key_mem[slot][j] = '0;
    write_field(slot, 1, key.p, half_words(bits), half);
    write_field(slot, 1 + half, key.q, half_words(bits), half);
    write_field(slot, 1 + 2 * half, key.dp, half_words(bits), half);
    write_field(slot, 1 + 3 * half, key.dq, half_words(bits), half);
    write_field(slot, 1 + 4 * half, key.qinv, half_words(bits), half);
    write_field(slot, 1 + 5 * half, key.d, bits / 64, slots_full(bits));

    request = new_dispatch(OP_KG_RSA_PREP, part, bits, 0, 1'b0, slot, 0, 3, HALF_NONE);
    run_job(core, request, {r_p, r_q, r_x}, 0, record_slots(bits), take_abort("kgprep", request),
            report);
    if (last_hung) return;
    account("kg prep", request, report);
    if (report.aborted) return;

    check("status", MAX_BITS'(report.status), MAX_BITS'(expected_status));
    check("result code", MAX_BITS'(report.result), 0);
    if (expected_status != ST_OK) begin
      check("result words written", MAX_BITS'(out_writes[core]), 0);
      check_record(slot, bits, record);
      return;
    end
    expected_record(r_p, r_q, key.d, record);
    check_record(slot, bits, record);
    check("result words written", MAX_BITS'(out_writes[core]), MAX_BITS'(bits / 64));
    for (int i = 0; i < bits / 64; i++) begin
      check($sformatf("N word %0d", i), MAX_BITS'(out_mem[core][i]),
            MAX_BITS'(key.n[64*i+:64]));
    end
  endtask

  // CRT SIGNATURE
  function automatic num_t read_field(int slot_offset, int count);
    num_t value = '0;
    for (int j = 0; j < count; j++) begin
      value[64*j+:64] = key_mem[key_slot+slot_offset+j/SLOT_WORDS][j%SLOT_WORDS];
    end
    return value;
  endfunction

  task automatic do_sign(int fd);
    int core_first, core_second;
    string status_name;
    num_t message, expected, model, pair_before[2][2], pair_after[2][2];
    host_word_t blind[2];
    big_t s, msg, p, q, dp, dq, qinv;
    dispatch_t request;
    core_done_t report;
    words_q_t words;
    int bits = key.bits;
    int h = bits / 64;
    int half_slots = slots_half(bits);
    int pair_start = 1 + 7 * half_slots + 2 * slots_full(bits);
    int stage_base = (job_count * 53) % STAGE_WORDS;
    int handover = job_count % HO_ENTRIES;
    status_e expected_status;
    logic aborted = 1'b0;

    void'($fscanf(fd, "%d %d %s %h %h %h %h", core_first, core_second, status_name, message,
                  blind[0], blind[1], expected));
    expected_status = (status_name == "ok") ? ST_OK : ST_OUT_OF_RANGE;
    if (denied_slot >= 0) begin
      expected_status = ST_KEY_SLOT;
      key_owner[denied_slot].owner = part_id_t'(key_part + 1);
    end
    follow_core = -1;
    put_words(words, message, bits / 64);
    stage_load(key_part, stage_base, words);

    for (int half = 0; half < 2; half++) begin
      automatic int core = half ? core_second : core_first;
      automatic crt_half_e which = half ? HALF_SECOND : HALF_FIRST;
      automatic string pair_kind = half ? "second_pair" : "first_pair";
      automatic logic pair_abort = abort_kind == pair_kind;
      automatic int abort_after;
      context_name = $sformatf("CRT sign %0d, %s half, core %0d, slot %0d, %s", bits,
                               half ? "second" : "first", core, key_slot, status_name);
      for (int prime = 0; prime < 2; prime++) begin
        for (int part = 0; part < 2; part++) begin
          pair_before[prime][part] = read_field(pair_start + (2 * prime + part) * half_slots,
                                                half_words(bits));
        end
      end

      request = new_dispatch(OP_RSA_CRT_SIGN, key_part, bits, 0, 1'b0, key_slot, stage_base, 1,
                             which);
      request.handover = core_id_t'(handover);
      abort_after = pair_abort ? take_pair_abort(pair_kind, bits)
                               : take_abort(half ? "second" : "first", request);
      run_job(core, request, {blind[half]}, words.size(), record_slots(bits), abort_after, report);
      if (last_hung) return;
      account(half ? "sign second" : "sign first", request, report);
      if (abort_after >= int'(request.job.cost) - int'(scrub_cycles(CFG))) begin
        check("charge of a half aborted in its scrub", MAX_BITS'(report.used),
              MAX_BITS'(request.job.cost));
        continue;
      end else if (abort_after != 0 && !pair_abort) begin
        aborted = 1'b1;
        break;
      end

      // A half aborted in its first pair write-back still writes r^-1, so its pair is squared
      // whole and the key stays usable.
      if (pair_abort) begin
        checks++;
        if (key_writes_at_abort[core] == 0 || key_writes_at_abort[core] >= half_words(bits)) begin
          fail($sformatf("abort after %0d key writes, outside the first pair write-back",
                         key_writes_at_abort[core]));
        end
      end else begin
        check("status", MAX_BITS'(report.status), MAX_BITS'(expected_status));
        check("result code", MAX_BITS'(report.result), 0);
      end
      if (expected_status == ST_KEY_SLOT) begin
        $display("note: %s: refused key access, used %0d, %0d key writes", context_name,
                 report.used, key_writes[core]);
        check("key words written after a refused read", MAX_BITS'(key_writes[core]), 0);
      end
      if (half == 0 || expected_status != ST_OK || pair_abort) begin
        check("result words written", MAX_BITS'(out_writes[core]), 0);
      end
      if (expected_status == ST_OUT_OF_RANGE) begin
        check("cycles of a message out of range", MAX_BITS'(report.used),
              MAX_BITS'(message_range_cost(bits)));
      end

      // the first half leaves s_p in the hand-over entry
      if (half == 0 && expected_status == ST_OK && !pair_abort) begin
        automatic num_t s_p = model_half_power(message, key.dp, key.p, h);
        for (int i = 0; i < half_words(bits); i++) begin
          check($sformatf("hand-over word %0d", i), MAX_BITS'(ho_mem[handover][i]),
                MAX_BITS'(s_p[64*i+:64]));
        end
      end

      // every half squares the pair of its own prime in Montgomery form
      for (int prime = 0; prime < 2; prime++) begin
        for (int part = 0; part < 2; part++) begin
          automatic num_t prime_value = prime ? key.q : key.p;
          pair_after[prime][part] = read_field(pair_start + (2 * prime + part) * half_slots,
                                               half_words(bits));
          if (verbose) begin
            $display("pair %0d.%0d: before %h after %h", prime, part,
                     pair_before[prime][part][255:0], pair_after[prime][part][255:0]);
          end
          if (prime == half && expected_status == ST_OK) begin
            check($sformatf("%s pair %s after the half", prime ? "q" : "p", part ? "r^-1" : "r^e"),
                  pair_after[prime][part], model_mont_square(pair_before[prime][part],
                                                             prime_value, h));
          end else begin
            check($sformatf("%s pair %s unchanged", prime ? "q" : "p", part ? "r^-1" : "r^e"),
                  pair_after[prime][part], pair_before[prime][part]);
          end
        end
      end
      if (pair_abort) begin
        aborted = 1'b1;
        break;
      end
    end
    if (denied_slot >= 0) begin
      key_owner[denied_slot].owner = part_id_t'(key_part);
      denied_slot = -1;
    end
    if (aborted || expected_status != ST_OK) return;

    to_limbs(message, msg);
    to_limbs(key.p, p);
    to_limbs(key.q, q);
    to_limbs(key.dp, dp);
    to_limbs(key.dq, dq);
    to_limbs(key.qinv, qinv);
    if (srg_rsa_crt_sign(s, msg, p, q, dp, dq, qinv, h, 64'd0, 64'd0) != 0) fail("model refused the signature");
    model = from_limbs(s, 2 * h);
    check("model against the fixture", model, expected);
    check("result words written", MAX_BITS'(out_writes[core_second]), MAX_BITS'(bits / 64));
    for (int i = 0; i < bits / 64; i++) begin
      check($sformatf("signature word %0d", i), MAX_BITS'(out_mem[core_second][i]),
            MAX_BITS'(expected[64*i+:64]));
    end
  endtask

  // SEQUENCE
  initial begin
    string path, kind;
    int fd;

    for (int c = 0; c < CORES; c++) begin
      dispatch_valid[c] = 1'b0;
      dispatch[c] = '0;
      entropy_valid[c] = 1'b0;
      entropy_word[c] = '0;
      abort[c] = 1'b0;
      active[c] = 1'b0;
      job_of[c] = '0;
      abort_cycle[c] = 0;
      stage_latency[c] = 1;
      for (int i = 0; i < PIPE; i++) begin
        stage_pipe[c][i] = '0;
        key_pipe[c][i] = '0;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      key_owner[s] = '0;
      for (int j = 0; j < SLOT_WORDS; j++) key_mem[s][j] = '0;
    end
    for (int e = 0; e < HO_ENTRIES; e++) for (int i = 0; i < 64; i++) ho_mem[e][i] = '0;

    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "tb_srg_core: no +cases=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_srg_core: cannot open %s", path);

    // a real edge, so the asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "tb_srg_core: fixture ends without its end line");
      fixture_line++;
      if (kind == "end") break;
      case (kind)
        "modexp": do_modexp(fd);
        "mr": do_mr(fd);
        "key": read_key(fd);
        "import": begin
          imports++;
          do_import(fd);
        end
        "sign": do_sign(fd);
        "kgmr": do_kg_round(fd);
        "kgprep": do_kg_prep(fd);
        "abort": void'($fscanf(fd, "%s %d", abort_kind, abort_at));
        "pin": void'($fscanf(fd, "%d", pinned_core));
        "together": begin
          string first_kind, second_kind;
          fork
            begin
              void'($fscanf(fd, "%s", first_kind));
              do_modexp(fd, 0);
            end
            begin
              #1;
              void'($fscanf(fd, "%s", second_kind));
              do_modexp(fd, 1);
            end
          join
          check("dispatch cycles of two jobs at once", MAX_BITS'(dispatch_at[0]),
                MAX_BITS'(dispatch_at[1]));
          fixture_line += 2;
        end
        "deny": begin
          void'($fscanf(fd, "%d", denied_slot));
          denied_slot += key_slot;
        end
        default: $fatal(1, "tb_srg_core: unknown fixture line %s", kind);
      endcase
    end
    $fclose(fd);

    // constant time and the charge of private jobs
    foreach (private_count[label]) begin
      $display("core cycles: %s %0d jobs, %0d to %0d, charged %0d", label, private_count[label],
               private_min[label], private_max[label], private_charge[label]);
      if (private_min[label] != private_max[label]) begin
        fail($sformatf("%s takes %0d to %0d cycles", label, private_min[label], private_max[label]));
      end
    end
    foreach (public_max[label]) begin
      $display("core cycles: %s at most %0d, charged %0d for that job", label, public_max[label],
               public_bound[label]);
    end
    if (imports != 0 && private_count.num() == 0) fail("no private job completed");

    $display("core: %0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "tb_srg_core: %0d errors", errors);
    $finish;
  end

endmodule
