// Unit test of the generation request hand-over and the release of its staged word.
module tb_keygen_fetch;

  import srg_pkg::*;
  import srg_keygen_pkg::*;

  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned STAGE_LATENCY = srg_qmgr_pkg::STAGE_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = 50_000;
  localparam int unsigned WAIT_LIMIT = 40;  // a request takes at most two frames and the answer

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == longint'(WATCHDOG_CYCLES)) $fatal(1, "tb_keygen_fetch: watchdog");
  end

  function automatic void fail(string message);
    errors++;
    $display("tb_keygen_fetch: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // FRAME
  frame_phase_t frame;

  srg_frame u_frame (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .phase_o(frame)
  );

  // DEVICE UNDER TEST
  logic                    job_valid;
  job_t                    job;
  logic           [NP-1:0] sched_free;
  logic           [NP-1:0] context_free;
  logic                    req_valid;
  kg_req_t                 req;
  stage_req_t              stage_req;
  stage_rsp_t              stage_rsp;
  stage_release_t          stage_release;
  logic           [NP-1:0] part_reset;
  logic           [NP-1:0] part_idle;

  srg_keygen_fetch #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_phase_i  (frame),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .free_o         (sched_free),
      .free_i         (context_free),
      .req_valid_o    (req_valid),
      .req_o          (req),
      .stage_req_o    (stage_req),
      .stage_rsp_i    (stage_rsp),
      .stage_release_o(stage_release),
      .part_reset_i   (part_reset),
      .part_idle_o    (part_idle)
  );

  // STAGING MODEL
  // Words are answered STAGE_LATENCY cycles after the request, as the queue manager does.
  host_word_t staged[NP][STAGE_WORDS];
  stage_rsp_t answer_pipe[STAGE_LATENCY];
  int unsigned stage_reads = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(STAGE_LATENCY); stage++) answer_pipe[stage] <= '0;
    end else begin
      answer_pipe[0] <= '0;
      if (stage_req.valid) begin
        stage_reads++;
        if (frame != FRAME_SHARED_PHASE) fail("staging read off the shared phase");
        answer_pipe[0] <= '{valid: 1'b1, rdata: staged[stage_req.part][stage_req.addr]};
      end
      for (int stage = 1; stage < int'(STAGE_LATENCY); stage++) begin
        answer_pipe[stage] <= answer_pipe[stage-1];
      end
    end
  end

  assign stage_rsp = answer_pipe[STAGE_LATENCY-1];

  // CONTEXT MODEL
  // A context takes a request when it is free and stays busy until the test frees it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_free <= '1;
    end else if (req_valid) begin
      context_free[req.job.part] <= 1'b0;
    end
  end

  // MONITOR
  // Every release must come in the cycle its request is taken and name that request's job.
  int unsigned releases = 0;
  int unsigned requests = 0;
  longint unsigned release_cycle = 0;
  longint unsigned request_cycle = 0;
  stage_release_t last_release;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid) begin
        requests++;
        request_cycle = cycle;
      end
      if (stage_release.valid) begin
        releases++;
        release_cycle = cycle;
        last_release  = stage_release;
        if (!req_valid || !context_free[req.job.part]) fail("release without a request taken");
        else if (stage_release.part != req.job.part || stage_release.job_id != req.job.job_id)
          fail($sformatf(
               "release names partition %0d job %0d, the request is %0d job %0d",
               stage_release.part,
               stage_release.job_id,
               req.job.part,
               req.job.job_id
               ));
      end else if (req_valid && context_free[req.job.part]) begin
        fail("request taken without its release");
      end
    end
  end

  // DRIVERS
  function automatic job_t keygen_job(opcode_e opcode, int part, int job_id, int base);
    job_t value = '0;
    value.part = part_id_t'(part);
    value.job_id = JOB_ID_W'(job_id);
    value.opcode = opcode;
    value.size_bits = size_bits_t'(opcode == OP_RSA_KEYGEN ? 512 : 0);
    value.curve = (opcode == OP_ECC_KEYGEN) ? CURVE_P256 : CURVE_NONE;
    value.key_slot = slot_id_t'(8 * part);
    value.stage_base = stage_addr_t'(base);
    return value;
  endfunction

  task automatic hand_over(job_t value);
    int unsigned waited = 0;
    while (!sched_free[value.part]) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("partition %0d never free for a hand-over", value.part));
        return;
      end
    end
    job_valid = 1'b1;
    job = value;
    @(negedge clk);
    job_valid = 1'b0;
    job = '0;
  endtask

  // Waits for the request of value and checks its exponent and the one release beside it.
  task automatic expect_request(job_t value, logic [31:0] exponent, int unsigned reads);
    int unsigned releases_before = releases;
    int unsigned reads_before = stage_reads;
    int unsigned waited = 0;
    while (!(req_valid && req.job == value)) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("no request of partition %0d job %0d", value.part, value.job_id));
        return;
      end
    end
    if (req.exponent != exponent)
      fail($sformatf("exponent %0d, staged %0d", req.exponent, exponent));
    @(negedge clk);
    if (releases != releases_before + 1)
      fail($sformatf("%0d releases for one request", releases - releases_before));
    else if (release_cycle != request_cycle) fail("release and request in different cycles");
    else if (last_release.part != value.part || last_release.job_id != value.job_id)
      fail("release of another job");
    repeat (2 * FRAME_LEN) @(negedge clk);
    if (releases > releases_before + 1) fail("a second release after the request");
    if (stage_reads != reads_before + reads)
      fail($sformatf("%0d staging reads, expected %0d", stage_reads - reads_before, reads));
  endtask

  task automatic free_context(int part);
    @(negedge clk);
    context_free[part] = 1'b1;
  endtask

  // TESTS
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("tb_keygen_fetch: %s passed at cycle %0d", name, cycle);
    end else begin
      tests_failed++;
      $display("tb_keygen_fetch: %s FAILED", name);
    end
  endtask

  task automatic test_rsa(string name, int part, int job_id, int base, host_word_t word,
                          logic [31:0] exponent);
    int   errors_before = errors;
    job_t value = keygen_job(OP_RSA_KEYGEN, part, job_id, base);
    staged[part][base] = word;
    hand_over(value);
    expect_request(value, exponent, 1);
    free_context(part);
    finish_test(name, errors_before);
  endtask

  task automatic test_ecc();
    int   errors_before = errors;
    job_t value = keygen_job(OP_ECC_KEYGEN, 1, 2, 0);
    hand_over(value);
    expect_request(value, '0, 0);
    free_context(1);
    finish_test("ecc_no_staging", errors_before);
  endtask

  // A reset of the request's partition while it waits for its word gives no request and no
  // release. A reset of another partition changes nothing.
  task automatic test_reset(string name, int part, int reset_part);
    int errors_before = errors;
    int unsigned releases_before = releases;
    int unsigned requests_before = requests;
    job_t value = keygen_job(OP_RSA_KEYGEN, part, 9, 100);
    staged[part][100] = 64'd3;
    hand_over(value);
    while (!stage_req.valid) @(negedge clk);
    @(negedge clk);
    part_reset[reset_part] = 1'b1;
    @(negedge clk);
    part_reset[reset_part] = 1'b0;
    if (reset_part == part) begin
      repeat (2 * FRAME_LEN) @(negedge clk);
      if (requests != requests_before) fail("a request after its partition's reset");
      if (releases != releases_before) fail("a release after its partition's reset");
      if (!part_idle[part]) fail("the fetch still holds the reset partition");
      value.job_id = JOB_ID_W'(10);
      hand_over(value);
      expect_request(value, 32'd3, 1);
    end else begin
      expect_request(value, 32'd3, 0);
    end
    free_context(part);
    finish_test(name, errors_before);
  endtask

  // Every partition in turn, with the contexts held busy, then freed.
  task automatic test_all_partitions();
    int errors_before = errors;
    for (int part = 0; part < int'(NP); part++) begin
      job_t value = keygen_job(OP_RSA_KEYGEN, part, 15 - part, 191 - part);
      staged[part][191-part] = 64'(65537 + 2 * part);
      hand_over(value);
      expect_request(value, 32'(65537 + 2 * part), 1);
    end
    if (context_free != '0) fail("a context did not take its request");
    for (int part = 0; part < int'(NP); part++) free_context(part);
    finish_test("all_partitions", errors_before);
  endtask

  // MAIN
  initial begin
    job_valid = 1'b0;
    job = '0;
    part_reset = '0;
    foreach (staged[part, word]) staged[part][word] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_rsa("rsa_e65537", 3, 5, 17, 64'd65537, 32'd65537);
    test_rsa("rsa_e_last_word", 0, 0, STAGE_WORDS - 1, 64'hffff_ffff, 32'hffff_ffff);
    test_rsa("rsa_e_too_wide", 6, 14, 40, 64'h1_0000_0003, 32'd0);
    test_ecc();
    test_reset("reset_in_wait", 2, 2);
    test_reset("other_partition_reset", 4, 5);
    test_all_partitions();

    if (requests != releases) fail($sformatf("%0d requests, %0d releases", requests, releases));
    $display("tb_keygen_fetch: %0d requests, %0d releases", requests, releases);
    $display("keygen fetch: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) $error("tb_keygen_fetch: %0d errors", errors);
    $finish;
  end

endmodule
