module tb_keygen;

  import srg_pkg::*;
  import srg_keygen_pkg::*;
  import srg_divstep_pkg::*;

  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;  // the whole run takes about 1.3 million
  localparam int unsigned MAX_WORDS = 64;  // 4,096 bits
  localparam int unsigned RUN_CAP = 3000;  // model cores run at most this many cycles
  localparam int unsigned CORES = 4;

  import "DPI-C" function void kg_ecc_set_word(
    int index,
    longint unsigned word
  );
  import "DPI-C" function longint unsigned kg_ecc_get_word(int index);
  import "DPI-C" function int kg_ecc_public(
    int curve,
    int words
  );

  typedef logic [2*CFG.max_operand_bits-1:0] big_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint unsigned cycle = 0;
  string case_dir;
  int key_file;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "tb_keygen: watchdog after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("tb_keygen: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // FRAME
  frame_phase_t frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '0;
    end else begin
      frame <= (frame == frame_phase_t'(FRAME_LEN - 1)) ? '0 : frame + 1'b1;
    end
  end

  // DEVICE UNDER TEST
  logic                  req_valid;
  kg_req_t               req;
  logic         [NP-1:0] free;
  logic                  sub_valid;
  logic                  sub_ready;
  kg_sub_t               sub;
  logic                  sub_end_valid;
  kg_sub_end_t           sub_end;
  key_req_t              key_req;
  logic                  key_gnt;
  key_rsp_t              key_rsp;
  key_install_t          install;
  logic                  install_ready;
  logic                  entropy_valid;
  logic                  entropy_ready;
  host_word_t            entropy_word;
  logic                  entropy_fail;
  logic         [NP-1:0] part_reset;
  logic         [NP-1:0] part_idle;
  alarm_vec_t            alarm;

  srg_keygen #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .free_o         (free),
      .sub_valid_o    (sub_valid),
      .sub_ready_i    (sub_ready),
      .sub_o          (sub),
      .sub_end_valid_i(sub_end_valid),
      .sub_end_i      (sub_end),
      .key_req_o      (key_req),
      .key_gnt_i      (key_gnt),
      .key_rsp_i      (key_rsp),
      .install_o      (install),
      .install_ready_i(install_ready),
      .record_quiet_i ('1),
      .entropy_valid_i(entropy_valid),
      .entropy_ready_o(entropy_ready),
      .entropy_word_i (entropy_word),
      .entropy_fail_i (entropy_fail),
      .part_reset_i   (part_reset),
      .part_idle_o    (part_idle),
      .alarm_o        (alarm)
  );

  // KEY STORE MODEL
  // The shared phase grants one access a frame. The owner is checked in the cycle of the access,
  // and a refused access reads zero with its error flag, as in the key store.
  host_word_t store[int];
  logic owned[CFG.num_key_slots];
  part_id_t owner[CFG.num_key_slots];
  key_rsp_t response_pipe[KEY_RSP_LATENCY];
  int key_writes = 0;
  int stuck_address = -1;  // a word that ignores writes through the port, for a store fault

  assign key_gnt = rst_n && frame == FRAME_SHARED_PHASE;
  assign key_rsp = response_pipe[KEY_RSP_LATENCY-1];

  function automatic host_word_t store_read(int slot, int word);
    int address = slot * SLOT_WORDS + word;
    return store.exists(address) ? store[address] : '0;
  endfunction

  function automatic void store_write(int slot, int word, host_word_t value);
    store[slot*SLOT_WORDS+word] = value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < KEY_RSP_LATENCY; stage++) response_pipe[stage] <= '0;
    end else begin
      key_rsp_t fresh;
      fresh = '0;
      if (key_req.valid && key_gnt) begin
        int slot;
        slot = int'(key_req.slot);
        fresh.valid = 1'b1;
        if (!owned[slot] || owner[slot] != key_req.part) begin
          fresh.error = 1'b1;
        end else if (key_req.write) begin
          if (slot * SLOT_WORDS + int'(key_req.word) != stuck_address) begin
            store_write(slot, int'(key_req.word), key_req.wdata);
          end
          key_writes++;
        end else begin
          fresh.rdata = store_read(slot, int'(key_req.word));
        end
      end
      response_pipe[0] <= fresh;
      for (int stage = 1; stage < KEY_RSP_LATENCY; stage++) begin
        response_pipe[stage] <= response_pipe[stage-1];
      end
    end
  end

  function automatic big_t read_field(int slot, int words);
    big_t value = '0;
    for (int index = words - 1; index >= 0; index--) begin
      value = (value << 64) | big_t'(store_read(slot + index / 8, index % 8));
    end
    return value;
  endfunction

  function automatic void write_field(int slot, int words, big_t value);
    for (int index = 0; index < words; index++) begin
      store_write(slot + index / 8, index % 8, value[64*index+:64]);
    end
  endfunction

  // ENTROPY MODEL
  // Words from a directed stream first, then from the seed. With entropy_gap set, a word comes
  // every entropy_gap cycles and stays offered until it is taken, as from the entropy FIFO.
  host_word_t entropy_queue[$];
  logic entropy_latch;
  int entropy_taken = 0;
  int entropy_gap = 0;
  logic entropy_armed = 1'b0;

  assign entropy_fail  = entropy_latch;
  assign entropy_valid = rst_n && !entropy_latch && (entropy_gap == 0 || entropy_armed);
  assign entropy_word  = entropy_queue.size() != 0 ? entropy_queue[0] : '0;

  bit entropy_pop = 1'b0;

  always @(posedge clk) begin
    if (rst_n && entropy_valid && entropy_ready) begin
      entropy_pop = 1'b1;
      entropy_taken++;
      entropy_armed <= 1'b0;
    end else if (entropy_gap != 0 && cycle % longint'(entropy_gap) == 0) begin
      entropy_armed <= 1'b1;
    end
  end

  // The taken word is dropped and the queue refilled at the falling edge. Changed at the rising
  // edge, the word raced the key generator's sampling of it.
  always @(negedge clk) begin
    if (entropy_pop) void'(entropy_queue.pop_front());
    entropy_pop = 1'b0;
    if (entropy_queue.size() == 0) entropy_queue.push_back({$urandom, $urandom});
  end

  // A draw never holds the executor while the FIFO is empty: it takes the words there are and
  // yields, so the executor sits at most one cycle in a draw's take without a word.
  int draw_yields = 0;
  int take_idle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_exec.state_q.name() == "EX_DRAW_TAKE" && !entropy_valid && !entropy_fail) begin
        take_idle++;
        if (take_idle > 1) fail("the executor waits for entropy in a draw");
      end else begin
        take_idle = 0;
      end
      if (u_dut.exec_done && u_dut.exec_outcome == OUT_YIELD) draw_yields++;
    end
  end

  task automatic load_stream(string name);
    int file;
    host_word_t word;
    file = $fopen({case_dir, "/", name, ".hex"}, "r");
    if (file == 0) begin
      fail($sformatf("no entropy stream %s", name));
      return;
    end
    entropy_queue.delete();
    while ($fscanf(
        file, "%h", word
    ) == 1) begin
      entropy_queue.push_back(word);
    end
    $fclose(file);
  endtask

  function automatic big_t expected_value(string name, int index);
    int   file;
    big_t value;
    value = '0;
    file  = $fopen({case_dir, "/", name, ".expect"}, "r");
    for (int line = 0; line <= index; line++) begin
      void'($fscanf(file, "%h", value));
    end
    $fclose(file);
    return value;
  endfunction

  // ARITHMETIC FOR THE CORE MODELS
  // Remainders of 8,192-bit numbers are taken in C, because Verilator refuses a divide that wide.
  // An unknown operand or a zero modulus gives an unknown result, as the operator does.
  typedef bit [$bits(big_t)-1:0] big_bits_t;

  import "DPI-C" function void kg_big_mod(
    output big_bits_t result,
    input big_bits_t value,
    input big_bits_t modulus,
    input int width
  );
  import "DPI-C" function void kg_big_mul_mod(
    output big_bits_t result,
    input big_bits_t left,
    input big_bits_t right,
    input big_bits_t modulus,
    input int width
  );
  import "DPI-C" function void kg_big_mod_pow(
    output big_bits_t result,
    input big_bits_t base,
    input big_bits_t exponent,
    input big_bits_t modulus,
    input int bits,
    input int width
  );

  function automatic big_t big_mod(big_t value, big_t modulus);
    big_bits_t result;
    if ($isunknown({value, modulus}) || modulus == '0) return 'x;
    kg_big_mod(result, value, modulus, $bits(big_t));
    return result;
  endfunction

  function automatic big_t big_mul_mod(big_t left, big_t right, big_t modulus);
    big_bits_t result;
    if ($isunknown({left, right, modulus}) || modulus == '0) return 'x;
    kg_big_mul_mod(result, left, right, modulus, $bits(big_t));
    return result;
  endfunction

  // square and multiply over the low bits of the exponent
  function automatic big_t mod_pow(big_t base, big_t exponent, big_t modulus, int bits);
    big_bits_t result;
    if ($isunknown({base, exponent, modulus}) || modulus == '0) return 'x;
    kg_big_mod_pow(result, base, exponent, modulus, bits, $bits(big_t));
    return result;
  endfunction

  // one round of Miller-Rabin with a random witness, without an early end
  function automatic logic [7:0] miller_rabin(big_t candidate, int bits, output status_e status);
    big_t odd, witness, x;
    int   shift;
    logic probable;
    odd   = candidate - 1;
    shift = 0;
    while (odd[0] == 1'b0) begin
      odd = odd >> 1;
      shift++;
    end
    status = ST_OK;
    if (shift > 64 || candidate[bits-1] == 1'b0) begin
      status = ST_OUT_OF_RANGE;
      return 8'd0;
    end
    witness = '0;
    for (int index = 0; index < 4; index++) witness = (witness << 32) | big_t'($urandom);
    witness = 2 + big_mod(witness, candidate - 3);
    x = mod_pow(witness, odd, candidate, bits);
    probable = x == 1 || x == candidate - 1;
    for (int step = 1; step < shift; step++) begin
      x = big_mul_mod(x, x, candidate);
      probable |= x == candidate - 1;
    end
    return probable ? 8'd1 : 8'd0;
  endfunction

  // SCHEDULER AND CORE MODEL
  // Sub-jobs run on up to four model cores for a capped number of cycles. The last sub-job of a
  // request ends in a completion record with the request's result words.
  typedef struct {
    part_id_t   part;
    logic [3:0] job_id;
    status_e    status;
    cost_t      charged;
    big_t       data;
    int         data_words;
  } completion_t;

  completion_t completions[$];
  int sub_running = 0;
  int sub_seen[NP];
  cost_t sub_used[NP];  // cycles of the request's sub-jobs, from the models
  logic reset_seen[NP];
  kg_sub_end_t end_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_ready <= 1'b0;
    end else begin
      sub_ready <= sub_running < CORES && $urandom_range(3) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && sub_valid && sub_ready) begin
      kg_sub_t taken;
      taken = sub;
      sub_running++;
      sub_seen[taken.job.part]++;
      fork
        run_sub(taken);
      join_none
    end
  end

  // ends go back one a cycle
  initial begin
    sub_end_valid = 1'b0;
    sub_end = '0;
    forever begin
      @(posedge clk);
      sub_end_valid <= 1'b0;
      if (end_queue.size() != 0) begin
        sub_end_valid <= 1'b1;
        sub_end <= end_queue.pop_front();
      end
    end
  end

  task automatic run_sub(kg_sub_t job);
    kg_sub_end_t report;
    completion_t record;
    int part;
    int length;
    int slot;
    int half_slots;
    int full_slots;
    int half_words;
    big_t p, q, modulus;
    part = int'(job.job.part);
    report = '{part: job.job.part, status: ST_OK, result: RESULT_NONE, used: '0, aborted: 1'b0};
    record = '{
        part: job.job.part,
        job_id: job.job.job_id,
        status: ST_OK,
        charged: '0,
        data: '0,
        data_words: 0
    };
    slot = int'(job.job.key_slot);
    half_slots = (int'(job.job.size_bits) + 1023) / 1024;
    full_slots = (int'(job.job.size_bits) + 511) / 512;
    half_words = (int'(job.job.size_bits) + 127) / 128;

    // entropy words the core programs take
    if (!job.finish) begin
      int expected_words;
      case (job.job.opcode)
        OP_KG_MR_ROUND: expected_words = half_words < 16 ? half_words : 16;
        OP_KG_RSA_PREP: expected_words = 3;
        OP_KG_ECC_PUBLIC: expected_words = (job.job.curve == CURVE_X25519) ? 4 : 1;
        default: expected_words = -1;
      endcase
      if (int'(job.job.entropy_words) != expected_words) begin
        fail($sformatf("%s asks for %0d entropy words, the program takes %0d",
                       job.job.opcode.name(), job.job.entropy_words, expected_words));
      end
    end

    if (job.finish) begin
      record.status  = job.status;
      record.charged = job.carried;
    end else if (entropy_latch && job.job.entropy_words != 0) begin
      report.status  = ST_ENTROPY;
      record.status  = ST_ENTROPY;
      record.charged = job.carried;
    end else begin
      length = int'(job.job.cost) < RUN_CAP ? int'(job.job.cost) : RUN_CAP;
      for (int waited = 0; waited < length; waited++) begin
        @(posedge clk);
        if (reset_seen[part]) begin
          report.aborted = 1'b1;
          length = waited + 1;
          break;
        end
      end
      report.used = cost_t'(length);
      sub_used[part] += cost_t'(length);
      record.charged = job.carried + cost_t'(length);
      if (!report.aborted) begin
        case (job.job.opcode)
          OP_KG_MR_ROUND: begin
            status_e status;
            logic [7:0] result;
            big_t candidate;
            candidate = read_field(slot + 1 + (job.job.exp_bits[0] ? half_slots : 0), half_words);
            result = miller_rabin(candidate, int'(job.job.size_bits) / 2, status);
            if ($test$plusargs("trace"))
              $display(
                  "%0d: round on %h gives %0d status %s", cycle, candidate, result, status.name()
              );
            report.status = status;
            report.result = result_code_e'(result);
          end
          OP_KG_RSA_PREP: begin
            big_t dp, dq, qinv, exponent, message, s_p, s_q, h, signature;
            logic consistent;
            p = read_field(slot + 1, half_words);
            q = read_field(slot + 1 + half_slots, half_words);
            dp = read_field(slot + 1 + 2 * half_slots, half_words);
            dq = read_field(slot + 1 + 3 * half_slots, half_words);
            qinv = read_field(slot + 1 + 4 * half_slots, half_words);
            exponent = big_t'(store_read(slot, 0) >> 32);
            modulus = p * q;
            write_field(slot + 1 + 5 * half_slots + full_slots, 2 * half_words, modulus);
            // consistency: qinv q = 1 mod p, and a CRT signature verified against N
            message = big_mod(big_t'({$urandom, $urandom}), modulus);
            s_p = mod_pow(message, dp, p, int'(job.job.size_bits) / 2);
            s_q = mod_pow(message, dq, q, int'(job.job.size_bits) / 2);
            h = big_mul_mod(qinv, big_mod(s_p + p - big_mod(s_q, p), p), p);
            signature = s_q + q * h;
            consistent = big_mul_mod(qinv, q, p) == 1;
            consistent &= mod_pow(signature, exponent, modulus, 32) == message;
            if (!consistent) begin
              report.status = ST_KEY_INVALID;
              record.status = ST_KEY_INVALID;
            end else begin
              record.data = modulus;
              record.data_words = 2 * half_words;
            end
          end
          default: begin
            int words;
            int curve;
            int point_slot;
            words = int'(curve_words(job.job.curve));
            curve = int'(job.job.curve);
            point_slot = slot + 1 + (words + 7) / 8;
            for (int index = 0; index < words; index++) begin
              kg_ecc_set_word(index, store_read(slot + 1 + index / 8, index % 8));
            end
            if (kg_ecc_public(curve, words) != 0) begin
              report.status = ST_KEY_INVALID;
              record.status = ST_KEY_INVALID;
            end else begin
              int point_words;
              point_words = (curve == int'(CURVE_X25519)) ? words : 2 * words;
              for (int index = 0; index < point_words; index++) begin
                store_write(point_slot + index / 8, index % 8, kg_ecc_get_word(index));
                record.data[64*index+:64] = kg_ecc_get_word(index);
              end
              record.data_words = point_words;
              store_write(slot, 0, {40'h0, curve_bits(job.job.curve), 8'(curve_kind(job.job.curve))
                          });
              store_write(slot, 1, host_word_t'(ecc_record_slots(job.job.curve)));
            end
          end
        endcase
      end
    end

    if (job.last && !report.aborted && !reset_seen[part]) begin
      completions.push_back(record);
    end
    end_queue.push_back(report);
    sub_running--;
  endtask

  // DIVSTEP TIMING
  // Every operation of one kind and bit length must take the same cycles.
  int divstep_cycles[string];
  int divstep_count[string];
  longint unsigned divstep_start;
  string divstep_key;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_exec.u_div.div_req_valid && u_dut.u_exec.u_div.div_req_ready) begin
        divstep_start = cycle;
        divstep_key =
            $sformatf("%s/%0d", u_dut.u_exec.u_div.div_req.op.name(), u_dut.u_exec.u_div.div_req.bits);
      end
      if (u_dut.u_exec.u_div.div_rsp_valid) begin
        int taken;
        taken = int'(cycle - divstep_start);
        if (!divstep_cycles.exists(divstep_key)) begin
          divstep_cycles[divstep_key] = taken;
          divstep_count[divstep_key]  = 0;
        end else if (divstep_cycles[divstep_key] != taken) begin
          fail($sformatf(
               "divstep %s took %0d cycles, earlier %0d",
               divstep_key,
               taken,
               divstep_cycles[divstep_key]
               ));
        end
        divstep_count[divstep_key]++;
      end
    end
  end

  // STEP LENGTHS
  // The longest executor step of each kind, from its start to its end.
  int step_longest[string];
  longint unsigned step_start;
  string step_name;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.exec_start) begin
        step_start = cycle;
        step_name  = $sformatf("%s/%0d", u_dut.ticket.step.name(), u_dut.ticket.size_bits);
      end
      if (u_dut.exec_done) begin
        int taken;
        taken = int'(cycle - step_start) + 1;
        if (!step_longest.exists(step_name) || step_longest[step_name] < taken) begin
          step_longest[step_name] = taken;
        end
      end
    end
  end

  // INSTALL MONITOR
  // The queue manager's imports hold the key store's install port now and then.
  int installs[NP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_ready <= 1'b0;
    end else begin
      install_ready <= $urandom_range(3) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && install.valid && install_ready) begin
      installs[install.part]++;
    end
  end

  // TEST HELPERS
  int tests_passed = 0;
  int tests_failed = 0;

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("tb_keygen: %s passed at cycle %0d", name, cycle);
    end else begin
      tests_failed++;
      $display("tb_keygen: %s FAILED", name);
    end
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    req_valid = 1'b0;
    req = '0;
    part_reset <= '0;
    entropy_latch = 1'b0;
    for (int slot = 0; slot < CFG.num_key_slots; slot++) begin
      owned[slot] = 1'b0;
      owner[slot] = '0;
    end
    for (int part = 0; part < NP; part++) begin
      sub_seen[part]   = 0;
      sub_used[part]   = '0;
      reset_seen[part] = 1'b0;
      installs[part]   = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic assign_slots(int first, int count, int part);
    for (int slot = first; slot < first + count; slot++) begin
      owned[slot] = 1'b1;
      owner[slot] = part_id_t'(part);
    end
  endtask

  task automatic request(int part, opcode_e opcode, int size, curve_e curve, int slot,
                         logic [31:0] exponent, int job_id = 3);
    kg_req_t value;
    value = '0;
    value.job.part = part_id_t'(part);
    value.job.job_id = 4'(job_id);
    value.job.opcode = opcode;
    value.job.curve = curve;
    value.job.size_bits = size_bits_t'(size);
    value.job.key_slot = slot_id_t'(slot);
    value.exponent = exponent;
    sub_used[part] = '0;
    @(negedge clk);
    while (!free[part]) @(negedge clk);
    req_valid = 1'b1;
    req = value;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic wait_completion(int part, output completion_t record, input int unsigned limit);
    int unsigned waited = 0;
    int index;
    index = -1;
    while (waited < limit) begin
      foreach (completions[position]) begin
        if (completions[position].part == part_id_t'(part)) index = position;
      end
      if (index >= 0) break;
      @(posedge clk);
      waited++;
    end
    if (index < 0) begin
      fail($sformatf("partition %0d: no completion after %0d cycles", part, limit));
      record = '{
          part: '0,
          job_id: '0,
          status: ST_FAULT,
          charged: '0,
          data: '0,
          data_words: 0
      };
      return;
    end
    record = completions[index];
    completions.delete(index);
  endtask

  task automatic wait_free(int part, int unsigned limit = 200_000);
    int unsigned waited = 0;
    while (!free[part] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!free[part]) fail($sformatf("partition %0d context still busy", part));
    repeat (4) @(posedge clk);
  endtask

  function automatic void check_zero(int part, int first, int count);
    for (int slot = first; slot < first + count; slot++) begin
      for (int word = 0; word < SLOT_WORDS; word++) begin
        if (store_read(slot, word) != '0) begin
          fail($sformatf("partition %0d: slot %0d word %0d not zeroized", part, slot, word));
          return;
        end
      end
    end
  endfunction

  // Record dump for the checker, one key a line.
  task automatic dump_rsa(int part, int slot, int size, completion_t record);
    int half_slots;
    int full_slots;
    int half_words;
    half_slots = (size + 1023) / 1024;
    full_slots = (size + 511) / 512;
    half_words = (size + 127) / 128;
    $fdisplay(key_file, "rsa %0d %0d %h %h %h %h %h %h %h %h %h", part, size, store_read(slot, 0
              ) >> 32, read_field(slot + 1, half_words), read_field(
              slot + 1 + half_slots, half_words), read_field(slot + 1 + 2 * half_slots, half_words
              ), read_field(slot + 1 + 3 * half_slots, half_words), read_field(
              slot + 1 + 4 * half_slots, half_words), read_field(slot + 1 + 5 * half_slots,
                                                                 2 * half_words), read_field(
              slot + 1 + 5 * half_slots + full_slots, 2 * half_words), record.data);
  endtask

  task automatic dump_ecc(int part, int slot, curve_e curve, completion_t record);
    int words;
    int point_slot;
    big_t x, y;
    words = int'(curve_words(curve));
    point_slot = slot + 1 + (words + 7) / 8;
    x = read_field(point_slot, 2 * words);
    y = x >> (64 * words);
    x = x & ((big_t'(1) << (64 * words)) - 1);
    if (curve == CURVE_X25519) y = '0;
    $fdisplay(key_file, "ecc %0d %0d %h %h %h %h %h", part, int'(curve), read_field(slot + 1, words
              ), x, y, record.data & ((big_t'(1) << (64 * words)) - 1),
              (curve == CURVE_X25519) ? big_t'(0) : record.data >> (64 * words));
  endtask

  task automatic check_done(string name, int part, completion_t record, status_e status,
                            int job_id = 3);
    if (record.status != status) begin
      fail($sformatf("%s: status %s, expected %s", name, record.status.name(), status.name()));
    end
    if (record.job_id != 4'(job_id)) begin
      fail($sformatf("%s: completion for job %0d, expected %0d", name, record.job_id, job_id));
    end
    if (record.charged != sub_used[part]) begin
      fail($sformatf("%s: charged %0d, sub-jobs used %0d", name, record.charged, sub_used[part]));
    end
  endtask

  `include "tb_keygen_tests.svh"

  initial begin
    string only;
    if (!$value$plusargs("cases=%s", case_dir)) begin
      $fatal(1, "tb_keygen: +cases=DIR missing");
    end
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    key_file = $fopen({case_dir, "/keys.txt"}, "w");
    reset_all();
    if (only == "" || only == "rsa_e65537") test_rsa_e65537();
    if (only == "" || only == "rsa_e3") test_rsa_e3();
    if (only == "" || only == "ecc") test_ecc();
    if (only == "" || only == "two_partitions") test_two_partitions();
    if (only == "" || only == "low_p") test_low_p();
    if (only == "" || only == "slow_entropy") test_slow_entropy();
    if (only == "" || only == "part_reset") test_part_reset();
    if (only == "" || only == "entropy_fail") test_entropy_fail();
    if (only == "" || only == "not_owned") test_not_owned();
    if (only == "" || only == "bad_exponent") test_bad_exponent();
    if (only == "" || only == "entropy_at_start") test_entropy_at_start();
    if (only == "" || only == "zeroize_fault") test_zeroize_fault();
    if (only == "reset_in_steps") test_reset_in_steps();
    check_divstep();
    foreach (step_longest[name]) begin
      $display("tb_keygen: longest step %s %0d cycles", name, step_longest[name]);
    end
    $fclose(key_file);
    if (errors == 0) begin
      $display("keygen: %0d passed, 0 failed", tests_passed);
    end else begin
      $display("keygen: %0d passed, %0d failed", tests_passed, tests_failed);
      $fatal(1, "tb_keygen: %0d errors", errors);
    end
    $finish;
  end

endmodule
