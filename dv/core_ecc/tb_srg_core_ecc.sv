module tb_srg_core_ecc;

  import srg_pkg::*;
  import srg_core_pkg::*;

  // CONFIGURATION
  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
  localparam int SLOTS = 512;
  localparam int PIPE = 16;
  localparam int ERROR_LIMIT = 40;
  localparam int JOB_MARGIN = 20_000;  // watchdog slack over the charge
  localparam int PART = 1;

  typedef logic [out_addr_w(CFG)-1:0] out_addr_t;
  typedef logic [ho_addr_w(CFG)-1:0] ho_addr_t;

  // CLOCK, RESET AND FRAME
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  frame_phase_t frame;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign frame = frame_phase_t'(cycle % FRAME_LEN);

  // DUT
  logic dispatch_valid = 1'b0;
  dispatch_t dispatch = '0;
  logic idle;
  logic abort = 1'b0;
  logic entropy_valid = 1'b0;
  host_word_t entropy_word = '0;
  stage_req_t stage_req;
  stage_rsp_t stage_rsp;
  key_req_t key_req;
  key_rsp_t key_rsp;
  logic out_wr;
  out_addr_t out_addr;
  host_word_t out_data;
  logic ho_wr;
  logic ho_rd;
  ho_addr_t ho_addr;
  host_word_t ho_wdata;
  logic done_valid;
  core_done_t done;

  srg_core #(
      .CFG(CFG),
      .CORE_ID(0)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .frame_i         (frame),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_i      (dispatch),
      .idle_o          (idle),
      .entropy_valid_i (entropy_valid),
      .entropy_word_i  (entropy_word),
      .abort_i         (abort),
      .stage_req_o     (stage_req),
      .stage_rsp_i     (stage_rsp),
      .key_req_o       (key_req),
      .key_rsp_i       (key_rsp),
      .out_wr_o        (out_wr),
      .out_addr_o      (out_addr),
      .out_data_o      (out_data),
      .ho_wr_o         (ho_wr),
      .ho_rd_o         (ho_rd),
      .ho_addr_o       (ho_addr),
      .ho_wdata_o      (ho_wdata),
      .ho_rdata_i      ('0),
      .done_valid_o    (done_valid),
      .done_o          (done)
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;
  string case_name = "";

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR %0d: %s: %s", cycle, case_name, message);
  endfunction

  // PORT MODELS
  // Staging and key store answer on the core's own frame phase after a fixed delay, and only
  // inside the job's operands and record.
  host_word_t stage_mem[STAGE_WORDS];
  host_word_t key_mem[SLOTS][SLOT_WORDS];
  host_word_t out_mem[128];
  logic out_seen[128];
  logic key_written[SLOTS][SLOT_WORDS];
  stage_rsp_t stage_pipe[PIPE];
  key_rsp_t key_pipe[PIPE];
  int unsigned stage_span = 0;
  int unsigned record_slots = 0;
  logic active = 1'b0;
  logic refuse_key = 1'b0;  // answer every key access of the job with an error
  int unsigned abort_after = 0;
  logic fault_armed = 1'b0;  // fail the job's last point check
  int unsigned fault_hits = 0;
  logic wedged = 1'b0;  // a job never reported done
  logic done_seen = 1'b0;
  core_done_t done_record;
  longint unsigned done_cycle = 0;

  always @(posedge clk) begin
    automatic int unsigned now = (cycle + 1) % PIPE;
    if (!rst_n) begin
      stage_rsp <= '0;
      key_rsp <= '0;
    end else begin
      if (stage_req.valid) begin
        automatic int unsigned distance = (int'(stage_req.addr) + STAGE_WORDS -
                                           int'(dispatch.job.stage_base)) % STAGE_WORDS;
        if (frame != '0) fail($sformatf("staging read on phase %0d", frame));
        if (!active || distance >= stage_span) fail($sformatf("staging read at %0d", stage_req.addr));
        stage_pipe[(cycle+2)%PIPE] = '{valid: 1'b1, rdata: stage_mem[stage_req.addr]};
      end
      stage_rsp <= stage_pipe[now];
      stage_pipe[now] = '0;

      if (key_req.valid) begin
        automatic key_rsp_t response = '{valid: 1'b1, error: 1'b0, rdata: '0};
        automatic int unsigned offset = (int'(key_req.slot) + SLOTS -
                                         int'(dispatch.job.key_slot)) % SLOTS;
        if (frame != '0) fail($sformatf("key access on phase %0d", frame));
        if (!active || offset >= record_slots || key_req.part != part_id_t'(PART)) begin
          fail($sformatf("key access to slot %0d", key_req.slot));
          response.error = 1'b1;
        end else if (refuse_key) begin
          response.error = 1'b1;
        end else if (key_req.write) begin
          key_mem[key_req.slot][key_req.word] = key_req.wdata;
          key_written[key_req.slot][key_req.word] = 1'b1;
        end else begin
          response.rdata = key_mem[key_req.slot][key_req.word];
        end
        key_pipe[(cycle+KEY_RSP_LATENCY)%PIPE] = response;
      end
      key_rsp <= key_pipe[now];
      key_pipe[now] = '0;

      if (out_wr) begin
        if (!active) fail("result write while idle");
        out_mem[out_addr] = out_data;
        out_seen[out_addr] = 1'b1;
      end
      if (ho_wr || ho_rd) fail("hand-over access in an ECC job");
      if (done_valid) begin
        done_seen = 1'b1;
        done_record = done;
        done_cycle = cycle;
      end
    end
  end

  // POINT FAULT
  // The compare flag is forced low for the one cycle in which the step after the last point
  // check reads it, so the output point looks off its curve to the sequencer.
  always @(negedge clk) begin
    if (fault_armed && active && dut.u_eccseq.busy_o &&
        dut.u_eccseq.inst.kind == srg_eccseq_pkg::EK_SET &&
        dut.u_eccseq.inst.op == 4'(srg_eccseq_pkg::ES_FAULT_NOT_EQUAL)) begin
      force dut.u_eccseq.equal_q = 1'b0;
      fault_armed = 1'b0;
      fault_hits++;
      @(negedge clk);
      release dut.u_eccseq.equal_q;
    end
  end

  // CASES
  // Each job is a block of lines written by cases.py: job, then stage, key, entropy, out and
  // keyw lines, then end.
  int fd;
  string kind;
  int unsigned jobs_of[string];
  int unsigned private_min[string];
  int unsigned private_max[string];

  task automatic run_job(input opcode_e opcode, input curve_e curve, input int size_bits,
                         input int key_slot, input host_word_t entropy[$], input int expect_status,
                         input int expect_result, input host_word_t expect_out[int],
                         input host_word_t expect_key[int], input int expect_cycles,
                         input int is_private);
    longint unsigned dispatch_cycle;
    longint unsigned measured;
    int unsigned limit;
    int entropy_index = 0;
    dispatch_t request = '0;
    string key_name;

    request.job.part = part_id_t'(PART);
    request.job.opcode = opcode;
    request.job.curve = curve;
    request.job.size_bits = size_bits_t'(size_bits);
    request.job.key_slot = slot_id_t'(key_slot);
    request.job.stage_base = stage_addr_t'(17);
    request.job.cost = op_cost(CFG, opcode, size_bits_t'(size_bits), '0, HALF_NONE);
    request.job.entropy_words = ENTROPY_CNT_W'(entropy.size());
    for (int i = 0; i < 128; i++) out_seen[i] = 1'b0;
    for (int s = 0; s < SLOTS; s++) for (int w = 0; w < SLOT_WORDS; w++) key_written[s][w] = 1'b0;

    do @(posedge clk); while (!(idle === 1'b1 && (cycle + 1) % FRAME_LEN == FRAME_DISPATCH_PHASE));
    dispatch_cycle = cycle + 1;
    dispatch <= request;
    dispatch_valid <= 1'b1;
    active = 1'b1;
    done_seen = 1'b0;
    limit = int'(request.job.cost) + JOB_MARGIN;

    forever begin
      @(posedge clk);
      dispatch_valid <= 1'b0;
      if (done_seen) break;
      if (entropy_index < entropy.size()) begin
        entropy_valid <= 1'b1;
        entropy_word <= entropy[entropy_index];
        entropy_index++;
      end else begin
        entropy_valid <= 1'b0;
      end
      abort <= abort_after != 0 && cycle + 1 - dispatch_cycle == abort_after;
      if (cycle - dispatch_cycle > limit) break;
    end
    entropy_valid <= 1'b0;
    abort <= 1'b0;
    @(posedge clk);
    active = 1'b0;

    if (!done_seen) begin
      fail($sformatf("watchdog: no done after %0d cycles", limit));
      wedged = 1'b1;
      return;
    end
    measured = done_cycle - dispatch_cycle + 1;
    checks++;
    if (done_record.used != measured) fail($sformatf("used %0d, measured %0d", done_record.used, measured));
    if (int'(done_record.status) != expect_status) begin
      fail($sformatf("status %0h, expected %0h", done_record.status, expect_status));
    end
    if (int'(done_record.result) != expect_result) begin
      fail($sformatf("result %0d, expected %0d", done_record.result, expect_result));
    end
    if (fault_armed) begin
      fail("the point check to be failed was never reached");
      fault_armed = 1'b0;
    end
    if (done_record.aborted != (abort_after != 0)) begin
      fail($sformatf("aborted %0b after an abort at %0d", done_record.aborted, abort_after));
    end

    // An aborted job must end within one product of the abort, so its line gives the latest end.
    if (abort_after != 0) begin
      if (done_record.used > cost_t'(expect_cycles) ||
          done_record.used <= cost_t'(abort_after)) begin
        fail($sformatf("used %0d after an abort at %0d, latest %0d", done_record.used, abort_after,
                       expect_cycles));
      end
    end else if (done_record.used != cost_t'(expect_cycles)) begin
      fail($sformatf("used %0d, the model gives %0d", done_record.used, expect_cycles));
    end
    if (is_private != 0 && done_record.used != request.job.cost) begin
      fail($sformatf("used %0d, charged %0d", done_record.used, request.job.cost));
    end
    if (done_record.used > request.job.cost) begin
      fail($sformatf("used %0d above the charge %0d", done_record.used, request.job.cost));
    end
    for (int i = 0; i < 128; i++) begin
      if (expect_out.exists(i)) begin
        if (!out_seen[i] || out_mem[i] !== expect_out[i]) begin
          fail($sformatf("result word %0d: %0h, expected %0h", i, out_mem[i], expect_out[i]));
        end
      end else if (out_seen[i]) begin
        fail($sformatf("result word %0d written", i));
      end
    end
    for (int i = 0; i < 8 * 8; i++) begin
      automatic int slot = key_slot + i / 8;
      if (expect_key.exists(i)) begin
        if (!key_written[slot][i%8] || key_mem[slot][i%8] !== expect_key[i]) begin
          fail($sformatf("key word %0d: %0h, expected %0h", i, key_mem[slot][i%8], expect_key[i]));
        end
      end else if (key_written[slot][i%8]) begin
        fail($sformatf("key word %0d written", i));
      end
    end

    key_name = $sformatf("%s %s", curve.name(), opcode.name());
    if (is_private != 0) begin
      if (!private_min.exists(key_name) || done_record.used < private_min[key_name]) begin
        private_min[key_name] = done_record.used;
      end
      if (!private_max.exists(key_name) || done_record.used > private_max[key_name]) begin
        private_max[key_name] = done_record.used;
      end
      jobs_of[key_name] = jobs_of.exists(key_name) ? jobs_of[key_name] + 1 : 1;
    end
  endtask

  initial begin
    string path;
    int opcode_value, curve_value, size_bits, key_slot, expect_status, expect_result;
    int expect_cycles, is_private, index;
    host_word_t value;
    host_word_t entropy[$];
    host_word_t expect_out[int];
    host_word_t expect_key[int];
    int stage_index;
    int jobs;
    int failed_jobs;
    int errors_before;

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "tb_srg_core_ecc: no +cases file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_srg_core_ecc: cannot open %s", path);
    jobs = 0;
    failed_jobs = 0;
    for (int s = 0; s < SLOTS; s++) for (int w = 0; w < SLOT_WORDS; w++) key_mem[s][w] = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "job") begin
        void'($fscanf(fd, "%d %d %d %d %d %d %d %d %s", opcode_value, curve_value, size_bits,
                      key_slot, expect_status, expect_result, expect_cycles, is_private,
                      case_name));
        entropy.delete();
        expect_out.delete();
        expect_key.delete();
        stage_index = 0;
        stage_span = 0;
        refuse_key = 1'b0;
        abort_after = 0;
      end else if (kind == "stage") begin
        void'($fscanf(fd, "%h", value));
        stage_mem[(17+stage_index)%STAGE_WORDS] = value;
        stage_index++;
        stage_span = stage_index;
      end else if (kind == "key") begin
        void'($fscanf(fd, "%d %h", index, value));
        key_mem[key_slot+index/8][index%8] = value;
      end else if (kind == "slots") begin
        void'($fscanf(fd, "%d", record_slots));
      end else if (kind == "refuse") begin
        refuse_key = 1'b1;
      end else if (kind == "fault") begin
        fault_armed = 1'b1;
      end else if (kind == "abort") begin
        void'($fscanf(fd, "%d", abort_after));
      end else if (kind == "entropy") begin
        void'($fscanf(fd, "%h", value));
        entropy.push_back(value);
      end else if (kind == "out") begin
        void'($fscanf(fd, "%d %h", index, value));
        expect_out[index] = value;
      end else if (kind == "keyw") begin
        void'($fscanf(fd, "%d %h", index, value));
        expect_key[index] = value;
      end else if (kind == "end") begin
        errors_before = errors;
        run_job(opcode_e'(opcode_value), curve_e'(curve_value), size_bits, key_slot, entropy,
                expect_status, expect_result, expect_out, expect_key, expect_cycles, is_private);
        jobs++;
        if (errors != errors_before) failed_jobs++;

        // A core that missed its done never turns idle again, so the remaining cases would wait
        // for it forever.
        if (wedged) break;
      end else begin
        $fatal(1, "tb_srg_core_ecc: unknown line %s", kind);
      end
    end

    foreach (private_min[name]) begin
      $display("core ecc cycles: %s: %0d jobs, %0d to %0d cycles", name, jobs_of[name],
               private_min[name], private_max[name]);
      if (private_min[name] != private_max[name]) fail($sformatf("%s cycles differ", name));
    end
    if (errors != 0 && failed_jobs == 0) failed_jobs = 1;
    $display("core_ecc: %0d jobs, %0d passed, %0d failed", jobs, jobs - failed_jobs, failed_jobs);
    $finish;
  end

endmodule
