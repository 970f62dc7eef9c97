module tb_sched;

  import srg_pkg::*;

`ifdef TB_ONE_CORE
  localparam srg_cfg_t CFG = SRG_LAYOUT_CFG;
`else
  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
`endif
  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned IDS = 16;
  localparam int unsigned QUOTA = 8;
  localparam int unsigned RESULT_WORDS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;

  typedef logic [out_addr_w(CFG)-1:0] out_addr_t;
  typedef logic [ho_addr_w(CFG)-1:0] ho_addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "tb_sched: watchdog after %0d cycles", cycle);
    end
  end

  // Cycle of each partition's last refund, for tests that hand a job over right after it.
  longint unsigned refund_at[NP];

  always @(posedge clk) begin
    if (u_sched.refund_valid) begin
      refund_at[u_sched.refund_part] <= cycle;
    end
  end

  task automatic fail(string message);
    errors++;
    $display("tb_sched: ERROR at cycle %0d: %s", cycle, message);
  endtask

  // FRAME
  frame_phase_t frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '0;
    end else begin
      frame <= (frame == frame_phase_t'(FRAME_LEN - 1)) ? '0 : frame + 1'b1;
    end
  end

  // DEVICES UNDER TEST
  logic                                                    job_valid;
  logic                                                    job_ready;
  job_t                                                    job;
  part_cfg_t                   [NP-1:0]                    part_cfg;
  cost_t                                                   base_quantum;
  logic                        [NP-1:0]                    halt;
  logic                        [NP-1:0]                    part_reset;
  logic                        [NP-1:0]                    part_idle;
  logic                                                    entropy_fail;
  logic                        [NC-1:0][ENTROPY_CNT_W-1:0] entropy_count;
  entropy_take_t                                           entropy_take;
  logic                        [NC-1:0]                    dispatch_valid;
  dispatch_t                                               dispatch;
  logic                                                    dispatch_slot;
  logic                        [NC-1:0]                    core_idle;
  logic                        [NC-1:0]                    core_done_valid;
  core_done_t                  [NC-1:0]                    core_done;
  logic                        [NC-1:0]                    core_abort;
  logic                        [NC-1:0][              1:0] slot_free;
  logic                        [NC-1:0]                    ho_ready;
  ho_free_t                                                ho_free;
  logic                        [NP-1:0]                    guard_busy;
  logic                                                    end_valid;
  logic                                                    end_ready;
  job_end_t                                                end_event;
  cost_t                       [NP-1:0]                    charge_total;
  logic                        [NC-1:0]                    out_wr;
  out_addr_t                   [NC-1:0]                    out_addr;
  host_word_t                  [NC-1:0]                    out_data;
  logic                        [NC-1:0]                    ho_wr;
  logic                        [NC-1:0]                    ho_rd;
  ho_addr_t                    [NC-1:0]                    ho_addr;
  host_word_t                  [NC-1:0]                    ho_wdata;
  host_word_t                  [NC-1:0]                    ho_rdata;
  logic                                                    result_valid;
  logic                                                    result_ready;
  result_t                                                 result;
  out_req_t                                                slot_read;
  core_id_t                                                slot_read_core;
  logic                                                    slot_read_slot;
  host_word_t                                              slot_read_data;
  logic                                                    slot_release_valid;
  core_id_t                                                slot_release_core;
  logic                                                    slot_release_slot;
  alarm_vec_t                                              alarm;
  logic                                                    kg_req_valid;
  job_t                                                    kg_req;
  logic                        [NP-1:0]                    kg_free;
  logic                        [NP-1:0]                    kg_active;
  logic                                                    sub_valid;
  logic                                                    sub_ready;
  srg_keygen_pkg::kg_sub_t                                 sub;
  logic                                                    sub_end_valid;
  srg_keygen_pkg::kg_sub_end_t                             sub_end;

  // A request counts as open from the stub's hand-over until its context is reported free.
  assign kg_active = ~kg_free;

  srg_sched #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_sched (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .frame_i          (frame),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .kg_req_valid_o   (kg_req_valid),
      .kg_req_o         (kg_req),
      .kg_free_i        (kg_free),
      .kg_active_i      (kg_active),
      .sub_valid_i      (sub_valid),
      .sub_ready_o      (sub_ready),
      .sub_i            (sub),
      .sub_end_valid_o  (sub_end_valid),
      .sub_end_o        (sub_end),
      .part_cfg_i       (part_cfg),
      .base_quantum_i   (base_quantum),
      .halt_i           (halt),
      .part_reset_i     (part_reset),
      .part_idle_o      (part_idle),
      .entropy_fail_i   (entropy_fail),
      .entropy_count_i  (entropy_count),
      .entropy_take_o   (entropy_take),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_o       (dispatch),
      .dispatch_slot_o  (dispatch_slot),
      .core_idle_i      (core_idle),
      .core_done_valid_i(core_done_valid),
      .core_done_i      (core_done),
      .core_abort_o     (core_abort),
      .slot_free_i      (slot_free),
      .ho_ready_i       (ho_ready),
      .ho_free_o        (ho_free),
      .guard_busy_i     (guard_busy),
      .end_valid_o      (end_valid),
      .end_ready_i      (end_ready),
      .end_o            (end_event),
      .charge_total_o   (charge_total)
  );

  srg_guard #(
      .CFG(CFG)
  ) u_guard (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_i          (dispatch),
      .dispatch_slot_i     (dispatch_slot),
      .slot_free_o         (slot_free),
      .out_wr_i            (out_wr),
      .out_addr_i          (out_addr),
      .out_data_i          (out_data),
      .ho_wr_i             (ho_wr),
      .ho_rd_i             (ho_rd),
      .ho_addr_i           (ho_addr),
      .ho_wdata_i          (ho_wdata),
      .ho_rdata_o          (ho_rdata),
      .ho_free_i           (ho_free),
      .ho_ready_o          (ho_ready),
      .end_valid_i         (end_valid),
      .end_ready_o         (end_ready),
      .end_i               (end_event),
      .part_reset_i        (part_reset),
      .guard_busy_o        (guard_busy),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .slot_read_i         (slot_read),
      .slot_read_core_i    (slot_read_core),
      .slot_read_slot_i    (slot_read_slot),
      .slot_read_data_o    (slot_read_data),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_core_i (slot_release_core),
      .slot_release_slot_i (slot_release_slot),
      .alarm_o             (alarm)
  );

  // JOB TABLE
  // Everything the testbench expects of a job, indexed by partition and job id.
  typedef enum int {
    JOB_FREE,
    JOB_WAITING,
    JOB_DONE
  } job_state_e;

  job_state_e job_state[NP][IDS];
  job_t job_desc[NP][IDS];
  int unsigned job_length[NP][IDS][2];  // cycles of each half, or of the job
  status_e job_fault[NP][IDS][2];  // status the stub core reports
  longint unsigned job_used[NP][IDS];
  int job_ends[NP][IDS];
  int job_first_core[NP][IDS];
  logic job_first_ok[NP][IDS];
  logic job_cancelled[NP][IDS];  // entropy failure before the second half
  logic job_reset[NP][IDS];  // partition reset while the job was here
  longint unsigned job_ready_at[NP][IDS];
  longint unsigned job_start_at[NP][IDS];
  int unsigned job_free_in[NP][IDS];  // cycles from hand-off to the first free core
  int job_dispatches[NP][IDS];
  int job_ho_frees[NP][IDS];
  int unsigned next_id[NP];
  int unsigned outstanding[NP];
  longint unsigned held[NP];  // core-cycles measured at the cores
  longint unsigned completions[NP];

  function automatic host_word_t word_of(int part, int id, int index, int salt);
    return {
      8'(part), 8'(id), 8'(salt), 8'(index), 32'hA5C3_0F00 ^ 32'(part * 7919 + id * 31 + index)
    };
  endfunction

  function automatic logic crt(job_t value);
    return value.opcode == OP_RSA_CRT_SIGN;
  endfunction

  // STUB CORES
  // A core runs a job for the programmed number of cycles, counting its dispatch cycle and the
  // cycle of its report. A first half writes its hand-over words, a second half reads them back,
  // and a job that ends well writes its result words into its output slot.
  typedef struct {
    logic        busy;
    job_t        job;
    crt_half_e   half;
    int unsigned length;
    int unsigned age;
    int          abort_at;
    status_e     status;
    logic        check_handover;
  } core_state_t;

  core_state_t cores[NC];

  for (genvar core = 0; core < NC; core++) begin : g_core
    logic       read_pending;
    int         read_index;
    int         check_index;
    host_word_t read_expect;
    host_word_t check_expect;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cores[core].busy <= 1'b0;
        core_done_valid[core] <= 1'b0;
        core_done[core] <= '0;
        out_wr[core] <= 1'b0;
        ho_wr[core] <= 1'b0;
        ho_rd[core] <= 1'b0;
        read_pending <= 1'b0;
      end else begin
        core_done_valid[core] <= 1'b0;
        out_wr[core] <= 1'b0;
        ho_wr[core] <= 1'b0;
        ho_rd[core] <= 1'b0;
        read_pending <= ho_rd[core];
        check_expect <= read_expect;
        check_index <= read_index;

        if (read_pending && ho_rdata[core] !== check_expect) begin
          fail($sformatf(
               "core %0d hand-over word %0d read %h, expected %h",
               core,
               check_index,
               ho_rdata[core],
               check_expect
               ));
        end

        if (dispatch_valid[core]) begin
          job_t given;
          int   half_index;
          given = dispatch.job;
          half_index = (dispatch.half == HALF_SECOND) ? 1 : 0;
          if (cores[core].busy) begin
            fail($sformatf("dispatch to busy core %0d", core));
          end
          cores[core].busy <= 1'b1;
          cores[core].job <= given;
          cores[core].half <= dispatch.half;
          cores[core].length <= job_length[int'(given.part)][int'(given.job_id)][half_index];
          cores[core].status <= job_fault[int'(given.part)][int'(given.job_id)][half_index];
          cores[core].age <= 1;
          cores[core].abort_at <= -1;
          cores[core].check_handover <= 1'b0;
          // a first half finds its entry zeroed
          if (dispatch.half == HALF_FIRST) begin
            ho_rd[core] <= 1'b1;
            ho_addr[core] <= '0;
            read_index <= 0;
            read_expect <= '0;
          end
        end else if (cores[core].busy) begin
          job_t        running;
          int unsigned age;
          logic        finish;
          logic        aborted;
          running = cores[core].job;
          age = cores[core].age + 1;
          cores[core].age <= age;

          aborted = 1'b0;
          if (core_abort[core] && cores[core].abort_at < 0) begin
            cores[core].abort_at <= int'(age) + 3;
          end
          finish = age + 1 == cores[core].length;
          if (cores[core].abort_at >= 0 && age >= cores[core].abort_at) begin
            finish  = 1'b1;
            aborted = 1'b1;
          end

          // first half: hand-over words early; others: result words last, hand-over reads
          // just before them
          if (!aborted && cores[core].abort_at < 0 && cores[core].status == ST_OK) begin
            int unsigned left;
            left = cores[core].length - age - 1;
            if (cores[core].half == HALF_FIRST) begin
              if (age >= 2 && age < 2 + RESULT_WORDS) begin
                ho_wr[core] <= 1'b1;
                ho_addr[core] <= ho_addr_t'(age - 2);
                ho_wdata[core] <= word_of(
                    int'(running.part), int'(running.job_id), int'(age - 2), 1
                );
              end
            end else if (left < RESULT_WORDS) begin
              out_wr[core]   <= 1'b1;
              out_addr[core] <= out_addr_t'(left);
              out_data[core] <= word_of(int'(running.part), int'(running.job_id), int'(left), 2);
            end else if (cores[core].half == HALF_SECOND && left < 2 * RESULT_WORDS
                         && job_first_ok[int'(running.part)][int'(running.job_id)]) begin
              int unsigned index;
              index = left - RESULT_WORDS;
              ho_rd[core] <= 1'b1;
              ho_addr[core] <= ho_addr_t'(index);
              read_index <= int'(index);
              read_expect <= word_of(int'(running.part), int'(running.job_id), int'(index), 1);
            end
          end

          if (finish) begin
            cores[core].busy <= 1'b0;
            core_done_valid[core] <= 1'b1;
            core_done[core] <= '{
                part: running.part,
                job_id: running.job_id,
                half: cores[core].half,
                status: aborted ? ST_OK : cores[core].status,
                result: result_code_e'(running.job_id + 1),
                used: cost_t'(longint'(age) + 1),
                aborted: aborted
            };
          end
        end
      end
    end

    assign core_idle[core] = !cores[core].busy;
  end

  // ENTROPY
  // Per-core word counts, refilled slowly, taken at dispatch.
  int unsigned entropy_refill_period = 4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entropy_count <= '0;
    end else begin
      for (int core = 0; core < NC; core++) begin
        int count;
        count = int'(entropy_count[core]);
        if (entropy_take.valid && int'(entropy_take.core) == core) begin
          if (int'(entropy_take.words) > count) begin
            fail($sformatf(
                 "entropy take of %0d words from core %0d holding %0d",
                 entropy_take.words,
                 core,
                 count
                 ));
          end
          count -= int'(entropy_take.words);
        end
        if (entropy_fail) begin
          count = 0;
        end else if (cycle % longint'(entropy_refill_period) == 0 && count < ENTROPY_WORDS) begin
          count++;
        end
        entropy_count[core] <= ENTROPY_CNT_W'(count);
      end
    end
  end

  // MONITORS
  bit trace = $test$plusargs("trace");
  int dispatch_order[$];  // partition * 100 + job id * 2 + second half
  int entry_part[NC];
  int entry_id[NC];
  longint unsigned done_at[$];  // cycles of core reports

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NC; core++) begin
        if (cores[core].busy || dispatch_valid[core] || core_done_valid[core]) begin
          int part;
          part = dispatch_valid[core] ? int'(dispatch.job.part) : int'(cores[core].job.part);
          held[part]++;
        end
      end

      if (dispatch_valid != '0) begin
        int core;
        int part;
        int id;
        core = $clog2(dispatch_valid);
        part = int'(dispatch.job.part);
        id   = int'(dispatch.job.job_id);
        if (frame != FRAME_DISPATCH_PHASE) begin
          fail("dispatch off its frame phase");
        end
        if (job_state[part][id] != JOB_WAITING) begin
          fail($sformatf("dispatch of job %0d.%0d that is not waiting", part, id));
        end
        if (part_reset[part]) begin
          fail($sformatf("dispatch for partition %0d in reset", part));
        end
        if (halt[part]) begin
          fail($sformatf("dispatch for halted partition %0d", part));
        end
        job_dispatches[part][id]++;
        dispatch_order.push_back(part * 100 + id * 2 + (dispatch.half == HALF_SECOND));
        if (trace) begin
          $display("%0d: dispatch %0d.%0d half %0d core %0d entry %0d slot %0d", cycle, part, id,
                   dispatch.half, core, dispatch.handover, dispatch_slot);
        end
        if (dispatch.half != HALF_SECOND) begin
          job_start_at[part][id] = cycle;
        end
        if (dispatch.half == HALF_FIRST) begin
          job_first_core[part][id] = core;
          entry_part[int'(dispatch.handover)] = part;
          entry_id[int'(dispatch.handover)] = id;
        end
        if (dispatch.half == HALF_SECOND && NC > 1 && job_first_core[part][id] == core) begin
          fail($sformatf("job %0d.%0d second half on the core of its first", part, id));
        end
        // blinding-pair lock
        if (dispatch.half != HALF_NONE) begin
          for (int other = 0; other < NC; other++) begin
            if (cores[other].busy && cores[other].half == dispatch.half
                && cores[other].job.key_slot == dispatch.job.key_slot) begin
              fail($sformatf(
                   "key %0d half %0d dispatched while core %0d holds its lock",
                   dispatch.job.key_slot,
                   dispatch.half,
                   other
                   ));
            end
          end
        end
      end

      for (int core = 0; core < NC; core++) begin
        if (core_done_valid[core]) begin
          int part;
          int id;
          done_at.push_back(cycle);
          part = int'(core_done[core].part);
          id   = int'(core_done[core].job_id);
          job_used[part][id] += longint'(core_done[core].used);
          if (trace) begin
            $display("%0d: done %0d.%0d half %0d core %0d used %0d status %0h aborted %0b", cycle,
                     part, id, core_done[core].half, core, core_done[core].used,
                     core_done[core].status, core_done[core].aborted);
          end
          if (core_done[core].half == HALF_FIRST) begin
            job_first_ok[part][id] = !core_done[core].aborted && core_done[core].status == ST_OK;
          end
        end
      end

      if (ho_free.valid) begin
        int part;
        int id;
        part = entry_part[int'(ho_free.entry)];
        id   = entry_id[int'(ho_free.entry)];
        if (part != int'(ho_free.part)) begin
          fail($sformatf(
               "entry %0d freed for partition %0d, held by %0d", ho_free.entry, ho_free.part, part
               ));
        end
        job_ho_frees[part][id]++;
      end
    end
  end

  // RESULT PORT
  // Takes results with random backpressure, reads the words of every result that has data,
  // and releases the slot some cycles later.
  int unsigned ready_percent = 70;
  int unsigned release_delay_max = 20;

  result_t read_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= ($urandom_range(99) < ready_percent);
      if (result_valid && result_ready) begin
        check_result(result);
        if (result.has_data) begin
          read_queue.push_back(result);
        end
      end
    end
  end

  initial begin
    slot_read = '0;
    slot_read_core = '0;
    slot_read_slot = 1'b0;
    slot_release_valid = 1'b0;
    slot_release_core = '0;
    slot_release_slot = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && read_queue.size() != 0) begin
        result_t taken;
        taken = read_queue.pop_front();
        for (int index = 0; index <= RESULT_WORDS; index++) begin
          slot_read.valid <= index < RESULT_WORDS;
          slot_read.addr  <= 7'(index);
          slot_read_core  <= taken.core;
          slot_read_slot  <= taken.slot;
          @(posedge clk);
          if (index > 0) begin
            if (slot_read_data !== word_of(
                    int'(taken.part), int'(taken.job_id), index - 1, 2
                )) begin
              fail($sformatf(
                   "job %0d.%0d result word %0d read %h",
                   taken.part,
                   taken.job_id,
                   index - 1,
                   slot_read_data
                   ));
            end
          end
        end
        slot_read.valid <= 1'b0;
        repeat ($urandom_range(release_delay_max)) @(posedge clk);
        // the slot must still be held while it waits for this release
        if (slot_free[taken.core][taken.slot]) begin
          fail($sformatf("slot %0d of core %0d freed before its release", taken.slot, taken.core));
        end
        slot_release_valid <= 1'b1;
        slot_release_core  <= taken.core;
        slot_release_slot  <= taken.slot;
        @(posedge clk);
        slot_release_valid <= 1'b0;
      end
    end
  end

  task automatic check_result(result_t value);
    int      part;
    int      id;
    status_e expect_status;
    if (trace) begin
      $display("%0d: result %0d.%0d status %0h data %0b charged %0d", cycle, value.part,
               value.job_id, value.status, value.has_data, value.charged);
    end
    part = int'(value.part);
    id   = int'(value.job_id);
    if (job_state[part][id] != JOB_WAITING) begin
      fail($sformatf(
           "result for job %0d.%0d that is not waiting (state %0d)", part, id, job_state[part][id]
           ));
      return;
    end
    if (job_reset[part][id]) begin
      fail($sformatf("result for job %0d.%0d of a reset partition", part, id));
    end
    expect_status = ST_OK;
    if (job_cancelled[part][id]) begin
      expect_status = ST_ENTROPY;
    end
    for (int half = 0; half < 2; half++) begin
      if (job_fault[part][id][half] != ST_OK && expect_status == ST_OK && (half == 0 || crt(
              job_desc[part][id]
          ))) begin
        expect_status = job_fault[part][id][half];
      end
    end
    if (value.status != expect_status) begin
      fail($sformatf("job %0d.%0d status %0h, expected %0h", part, id, value.status, expect_status
           ));
    end
    if (value.charged != cost_t'(job_used[part][id])) begin
      fail(
          $sformatf(
          "job %0d.%0d charged %0d, cores measured %0d", part, id, value.charged, job_used[part][id]
          ));
    end
    if (value.has_data != (expect_status == ST_OK)) begin
      fail($sformatf(
           "job %0d.%0d has_data %0b with status %0h", part, id, value.has_data, value.status));
    end
    if (crt(job_desc[part][id]) && job_ho_frees[part][id] > 1) begin
      fail($sformatf("job %0d.%0d hand-over entry freed twice", part, id));
    end
    job_state[part][id] = JOB_DONE;
    completions[part]++;
    outstanding[part]--;
  endtask

  // FIRST FREE CORE
  // Read just after a clock edge, so the cores' state is that of the cycle the edge ended. A core
  // holds its job up to and including the cycle of its end report.
  function automatic int unsigned first_free_in();
    int unsigned remaining = '1;
    for (int core = 0; core < NC; core++) begin
      int unsigned left;
      if (dispatch_valid[core]) begin
        left = job_length[int'(dispatch.job.part)][int'(dispatch.job.job_id)][
            (dispatch.half == HALF_SECOND) ? 1 : 0];
      end else if (core_done_valid[core]) begin
        left = 1;
      end else if (cores[core].busy) begin
        left = cores[core].length - cores[core].age;
      end else begin
        left = 0;
      end
      if (left < remaining) begin
        remaining = left;
      end
    end
    return remaining;
  endfunction

  // JOB SOURCE
  function automatic job_t make_job(int part, int id, opcode_e opcode, int unsigned cost,
                                    logic is_public, int key);
    job_t value;
    value = '0;
    value.part = part_id_t'(part);
    value.job_id = 4'(id);
    value.opcode = opcode;
    value.is_public = is_public;
    value.key_slot = slot_id_t'(key);
    value.cost = cost_t'(cost);
    value.entropy_words = (opcode == OP_RSA_CRT_SIGN) ? 5'd1 : 5'd0;
    return value;
  endfunction

  // Returns the job id used. The lengths follow the cost: exact for private jobs, and for public
  // ones the given length or, by default, up to a quarter less than the cost.
  task automatic submit(int part, opcode_e opcode, int unsigned cost, logic is_public = 1'b0,
                        int key = 0, output int id, input int unsigned length = 0);
    job_t value;
    id = int'(next_id[part]);
    while (job_state[part][id] == JOB_WAITING) begin
      id = (id + 1) % IDS;
    end
    next_id[part] = (id + 1) % IDS;
    value = make_job(part, id, opcode, cost, is_public, key);
    job_state[part][id] = JOB_WAITING;
    job_desc[part][id] = value;
    if (opcode == OP_RSA_CRT_SIGN) begin
      job_length[part][id][0] = cost / 2;
      job_length[part][id][1] = cost - cost / 2;
    end else begin
      if (!is_public) begin
        job_length[part][id][0] = cost;
      end else if (length != 0) begin
        job_length[part][id][0] = length;
      end else begin
        job_length[part][id][0] = cost - $urandom_range(cost / 4);
      end
      job_length[part][id][1] = 0;
    end
    job_fault[part][id][0] = ST_OK;
    job_fault[part][id][1] = ST_OK;
    job_used[part][id] = 0;
    job_first_core[part][id] = -1;
    job_first_ok[part][id] = 1'b0;
    job_cancelled[part][id] = 1'b0;
    job_reset[part][id] = 1'b0;
    job_dispatches[part][id] = 0;
    job_ho_frees[part][id] = 0;
    outstanding[part]++;
    // driven away from the clock edge, so a sampled handshake is never raced
    @(negedge clk);
    job_valid = 1'b1;
    job = value;
    do begin
      @(posedge clk);
    end while (!job_ready);
    job_ready_at[part][id] = cycle;
    job_free_in[part][id] = first_free_in();
    #1;
    job_valid = 1'b0;
  endtask

  // CONTROL
  task automatic reset_all();
    rst_n <= 1'b0;
    job_valid = 1'b0;
    job = '0;
    sub_valid = 1'b0;
    sub = '0;
    kg_free <= '1;
    halt <= '0;
    part_reset <= '0;
    entropy_fail <= 1'b0;
    base_quantum <= cost_t'(1000);
    for (int part = 0; part < NP; part++) begin
      part_cfg[part] <= '{weight: 8'd1, quota: 4'd8};
      next_id[part] = 0;
      outstanding[part] = 0;
      held[part] = 0;
      completions[part] = 0;
      for (int id = 0; id < IDS; id++) begin
        job_state[part][id] = JOB_FREE;
      end
    end
    read_queue.delete();
    dispatch_order.delete();
    done_at.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(int unsigned limit = 200_000);
    int unsigned waited = 0;
    while (waited < limit) begin
      int busy = 0;
      for (int part = 0; part < NP; part++) begin
        busy += outstanding[part];
      end
      if (busy == 0 && read_queue.size() == 0) begin
        break;
      end
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail("jobs did not drain");
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic check_charges(string name);
    for (int part = 0; part < NP; part++) begin
      if (charge_total[part] != cost_t'(held[part])) begin
        fail($sformatf(
             "%s: partition %0d charged %0d, cores held it %0d cycles",
             name,
             part,
             charge_total[part],
             held[part]
             ));
      end
    end
  endtask

  // TEST HELPERS
  int tests_passed = 0;
  int tests_failed = 0;

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("tb_sched: %s passed at cycle %0d", name, cycle);
    end else begin
      tests_failed++;
      $display("tb_sched: %s FAILED", name);
    end
  endtask

  // every CRT job that left the scheduler freed its entry exactly once
  task automatic check_entries(string name);
    for (int part = 0; part < NP; part++) begin
      for (int id = 0; id < IDS; id++) begin
        if (job_state[part][id] != JOB_FREE && crt(
                job_desc[part][id]
            ) && job_dispatches[part][id] > 0 && job_ho_frees[part][id] != 1) begin
          fail($sformatf(
               "%s: job %0d.%0d freed its hand-over entry %0d times",
               name,
               part,
               id,
               job_ho_frees[part][id]
               ));
        end
      end
    end
  endtask

  task automatic wait_dispatches(int part, int id, int count, int unsigned limit = 100_000);
    int unsigned waited = 0;
    while (job_dispatches[part][id] < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("job %0d.%0d not dispatched %0d times", part, id, count));
    end
  endtask

  // LIGHT JOB BESIDE A STAGED BACKLOG
  // The busy partition's jobs are staged one at a time, each some tens of cycles after the
  // dispatch of the one before, so its queue runs empty while its jobs hold every core. Their
  // lengths differ by 1,500 cycles, so the cores free far apart. The light partition's job must
  // start within 200 cycles of the first core report after it is ready.
  task automatic light_beside_staged(int busy, int light, int jobs, string name);
    int unsigned stage_gap = 40;
    int unsigned light_delay = 1500;
    longint unsigned limit;
    longint unsigned stage_at = 0;
    longint unsigned light_at = 0;
    longint unsigned ready_at;
    longint unsigned first_free;
    int busy_id;
    int light_id = -1;
    int sent;
    reset_all();
    base_quantum <= cost_t'(4096);
    repeat (5) @(posedge clk);
    limit = cycle + 200_000;

    submit(busy, OP_RSA_MODEXP, 6000, 1'b0, 0, busy_id);
    sent = 1;
    while ((sent < jobs || light_id < 0 || job_dispatches[light][light_id] == 0)
           && cycle < limit) begin
      if (stage_at == 0 && job_dispatches[busy][busy_id] != 0) begin
        stage_at = job_start_at[busy][busy_id] + longint'(stage_gap);
        if (light_at == 0) begin
          light_at = job_start_at[busy][busy_id] + longint'(light_delay);
        end
      end
      if (sent < jobs && stage_at != 0 && cycle >= stage_at) begin
        submit(busy, OP_RSA_MODEXP, 6000 + 1500 * sent, 1'b0, 0, busy_id);
        sent++;
        stage_at = 0;
      end else if (light_id < 0 && light_at != 0 && cycle >= light_at) begin
        submit(light, OP_RSA_MODEXP, 1000, 1'b1, 0, light_id);
      end else begin
        @(posedge clk);
      end
    end
    if (light_id < 0 || job_dispatches[light][light_id] == 0) begin
      fail($sformatf("%s: light job of partition %0d not dispatched", name, light));
    end else begin
      ready_at   = job_ready_at[light][light_id];
      first_free = 0;
      foreach (done_at[index]) begin
        if (first_free == 0 && done_at[index] >= ready_at) begin
          first_free = done_at[index];
        end
      end
      if (first_free == 0 || first_free > job_start_at[light][light_id]) begin
        fail($sformatf(
             "%s: light job started at %0d before any core freed",
             name,
             job_start_at[light][light_id]
             ));
      end else begin
        $display("tb_sched: %s light job of partition %0d started %0d cycles after a core freed",
                 name, light, job_start_at[light][light_id] - first_free);
        if (job_start_at[light][light_id] - first_free > 200) begin
          fail($sformatf(
               "%s: light job started %0d cycles after the first core freed",
               name,
               job_start_at[light][light_id] - first_free
               ));
        end
      end
    end
    wait_idle();
    check_charges(name);
  endtask

  // KEY GENERATOR STUB
  // Sub-job ends as they are reported, and requests as they are handed to a context.
  srg_keygen_pkg::kg_sub_end_t sub_end_log[$];
  int kg_handed[NP][IDS];

  always @(posedge clk) begin
    if (rst_n && sub_end_valid) begin
      sub_end_log.push_back(sub_end);
      if (trace) begin
        $display("%0d: sub-job end %0d status %0h used %0d aborted %0b", cycle, sub_end.part,
                 sub_end.status, sub_end.used, sub_end.aborted);
      end
    end
    if (rst_n && kg_req_valid) begin
      kg_handed[int'(kg_req.part)][int'(kg_req.job_id)]++;
    end
  end

  task automatic open_request(int part, int id, int unsigned length);
    job_state[part][id] = JOB_WAITING;
    job_desc[part][id] = make_job(part, id, OP_RSA_KEYGEN, 0, 1'b0, 0);
    job_length[part][id][0] = length;
    job_length[part][id][1] = 0;
    job_fault[part][id][0] = ST_OK;
    job_fault[part][id][1] = ST_OK;
    job_used[part][id] = 0;
    job_cancelled[part][id] = 1'b0;
    job_reset[part][id] = 1'b0;
    job_dispatches[part][id] = 0;
    outstanding[part]++;
    kg_free[part] <= 1'b0;
  endtask

  task automatic send_sub(int part, int id, opcode_e opcode, int unsigned cost, logic last,
                          logic finish, status_e status, cost_t carried, int words = 0);
    srg_keygen_pkg::kg_sub_t value;
    value = '0;
    value.job = make_job(part, id, opcode, cost, 1'b0, 0);
    value.job.entropy_words = ENTROPY_CNT_W'(words);
    value.last = last;
    value.finish = finish;
    value.status = status;
    value.carried = carried;
    @(negedge clk);
    sub_valid = 1'b1;
    sub = value;
    do begin
      @(posedge clk);
    end while (!sub_ready);
    job_ready_at[part][id] = cycle;
    job_free_in[part][id] = first_free_in();
    #1;
    sub_valid = 1'b0;
  endtask

  task automatic wait_sub_end(int part, output srg_keygen_pkg::kg_sub_end_t report,
                              input int unsigned limit = 100_000);
    int unsigned waited = 0;
    while (waited < limit) begin
      int index = -1;
      foreach (sub_end_log[position]) begin
        if (index < 0 && sub_end_log[position].part == part_id_t'(part)) index = position;
      end
      if (index >= 0) begin
        report = sub_end_log[index];
        sub_end_log.delete(index);
        return;
      end
      @(posedge clk);
      waited++;
    end
    fail($sformatf("no sub-job end for partition %0d", part));
    report = '0;
  endtask

  // Rounds of one request, each offered in the cycle after the end report of the one before, as
  // the key generator offers them, then the last sub-job. The context is free once it has ended.
  logic generation_done;

  task automatic run_generation(int part, int id, int unsigned length, int rounds);
    cost_t carried = '0;
    generation_done = 1'b0;
    for (int round = 0; round <= rounds; round++) begin
      logic last;
      last = round == rounds;
      send_sub(part, id, last ? OP_KG_RSA_PREP : OP_KG_MR_ROUND, length, last, 1'b0, ST_OK,
               carried, 2);
      do begin
        @(negedge clk);
      end while (!(sub_end_valid && sub_end.part == part_id_t'(part)));
      carried += sub_end.used;
    end
    kg_free[part] <= 1'b1;
    generation_done = 1'b1;
  endtask

  // LIGHT-LOAD BOUND
  // A job of a partition in credit must start within the run time left on the first core to free
  // at its hand-off, plus 200 cycles.
  task automatic check_light(string name, int part, int id);
    longint unsigned waited;
    wait_dispatches(part, id, 1);
    if (job_dispatches[part][id] != 0) begin
      waited = job_start_at[part][id] - job_ready_at[part][id];
      $display("tb_sched: %s partition %0d waited %0d cycles, first core free after %0d", name,
               part, waited, job_free_in[part][id]);
      if (waited > longint'(job_free_in[part][id]) + 200) begin
        fail($sformatf(
             "%s: partition %0d waited %0d cycles, first core free after %0d",
             name,
             part,
             waited,
             job_free_in[part][id]
             ));
      end
    end
  endtask

  // LIGHT JOB BESIDE A KEY GENERATION
  // The generating partition's rounds follow each other on one core, and the busy partition holds
  // the other cores until the light job's bound has passed. The light job is handed over at an
  // offset from the dispatch of the third round. On one core, two short jobs of the light
  // partition first leave the ring pointer on it, so the generating partition is ahead of it in
  // ring order.
  task automatic light_beside_generation(int busy, int generating, int light,
                                         int unsigned length, int unsigned offset, string name);
    int id;
    int light_id;
    reset_all();
    base_quantum <= cost_t'(50000);
    sub_end_log.delete();
    @(posedge clk);
    if (NC == 1) begin
      submit(light, OP_RSA_MODEXP, 300, 1'b0, 0, id);
      submit(light, OP_RSA_MODEXP, 300, 1'b0, 0, id);
      wait_idle();
    end
    for (int core = 1; core < NC; core++) begin
      submit(busy, OP_RSA_MODEXP, 16000 + 100 * core, 1'b0, 0, id);
    end

    open_request(generating, 9, length);
    fork
      run_generation(generating, 9, length, 5);
    join_none
    wait_dispatches(generating, 9, 3);
    while (cycle < job_start_at[generating][9] + longint'(offset)) begin
      @(posedge clk);
    end
    submit(light, OP_RSA_MODEXP, 1000, 1'b0, 0, light_id);
    check_light($sformatf("%s offset %0d", name, job_ready_at[light][light_id]
                          - job_start_at[generating][9]), light, light_id);

    wait (generation_done);
    wait_idle();
    check_charges(name);
  endtask

  // FIRST ROUND OF A GENERATION AFTER IDLE
  // The generating partition was idle, so its request is newly backlogged when it arrives, and its
  // first round must meet the light-load bound though the context is busy from the request on.
  // The holder's second job leaves the ring pointer on it, and the backlog partition has two jobs
  // queued behind its running ones.
  task automatic first_round_after_idle(int backlog, int holder, int generating,
                                        int unsigned delay, string name);
    int id;
    int request_id;
    reset_all();
    base_quantum <= cost_t'(50000);
    sub_end_log.delete();
    @(posedge clk);
    for (int core = 0; core < NC; core++) begin
      submit((core < NC / 2) ? backlog : holder, OP_RSA_MODEXP, 8000 + 700 * core, 1'b0, 0, id);
      wait_dispatches((core < NC / 2) ? backlog : holder, id, 1);
    end
    submit(backlog, OP_RSA_MODEXP, 4000, 1'b0, 0, id);
    submit(backlog, OP_RSA_MODEXP, 4000, 1'b0, 0, id);

    submit(generating, OP_RSA_KEYGEN, 0, 1'b0, 0, request_id);
    job_length[generating][request_id][0] = 3000;
    kg_handed[generating][request_id] = 0;
    while (kg_handed[generating][request_id] == 0) begin
      @(negedge clk);
    end
    kg_free[generating] <= 1'b0;
    repeat (delay) @(posedge clk);
    fork
      run_generation(generating, request_id, 3000, 1);
    join_none
    check_light($sformatf("%s delay %0d", name, delay), generating, request_id);

    wait (generation_done);
    wait_idle();
    check_charges(name);
  endtask

  // QUEUE JOB IN THE CYCLE OF A ROUND'S DISPATCH
  // The busy partition holds every core, so the generating partition's round waits for the first
  // to free. A queue job of the generating partition is handed over in the cycle given (from the
  // reset), or 100 cycles after the round's dispatch if none is, and the light job then waits
  // behind both for the core the round holds. On one core a short job first leaves the ring
  // pointer on the busy partition, which is the light one.
  task automatic light_behind_queue_job(int busy, int generating, int light, int target,
                                        output int offset, output int dispatch_at);
    longint unsigned start;
    int id;
    int queue_id;
    int light_id;
    reset_all();
    start = cycle;
    base_quantum <= cost_t'(50000);
    sub_end_log.delete();
    if (NC == 1) begin
      submit(busy, OP_RSA_MODEXP, 300, 1'b0, 0, id);
    end
    submit(busy, OP_RSA_MODEXP, 3000, 1'b0, 0, id);
    for (int core = 1; core < NC; core++) begin
      submit(busy, OP_RSA_MODEXP, 20000 + 100 * core, 1'b0, 0, id);
    end
    wait_dispatches(busy, id, 1);

    open_request(generating, 9, 3000);
    fork
      run_generation(generating, 9, 3000, 1);
    join_none
    if (target >= 0) begin
      while (cycle + 1 < start + longint'(target)) begin
        @(posedge clk);
      end
    end else begin
      wait_dispatches(generating, 9, 1);
      repeat (100) @(posedge clk);
    end
    submit(generating, OP_RSA_MODEXP, 6000, 1'b0, 0, queue_id);
    wait_dispatches(generating, 9, 1);
    offset = int'(job_ready_at[generating][queue_id]) - int'(job_start_at[generating][9]);
    dispatch_at = int'(job_start_at[generating][9] - start);

    while (cycle < job_start_at[generating][9] + 60) begin
      @(posedge clk);
    end
    submit(light, OP_RSA_MODEXP, 1000, 1'b0, 0, light_id);
    check_light($sformatf("light_same_cycle offset %0d", offset), light, light_id);
    wait (generation_done);
    wait_idle();
    check_charges("light_same_cycle");
  endtask

  // The first run finds the round's dispatch, and the others hand the queue job over around it.
  // Every offset from -5 to 5 must have been reached.
  task automatic light_same_cycle_sweep(int busy, int generating, int light);
    logic reached[-5:5] = '{default: 1'b0};
    int offset;
    int dispatch_at;
    light_behind_queue_job(busy, generating, light, -1, offset, dispatch_at);
    for (int wanted = -6; wanted <= 6; wanted++) begin
      int seen;
      light_behind_queue_job(busy, generating, light, dispatch_at + wanted, offset, seen);
      if (offset >= -5 && offset <= 5) begin
        reached[offset] = 1'b1;
      end
    end
    foreach (reached[position]) begin
      if (!reached[position]) begin
        fail($sformatf("light_same_cycle: no queue job at offset %0d from the round's dispatch",
                       position));
      end
    end
  endtask

`ifdef TB_ONE_CORE
  `include "tb_sched_one_core.svh"
`else
  `include "tb_sched_tests.svh"
`endif

  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    reset_all();
`ifdef TB_ONE_CORE
    if (only == "" || only == "one_core") test_one_core();
    if (only == "" || only == "light_staged") test_light_staged();
    if (only == "" || only == "light_generation") test_light_generation();
    if (only == "" || only == "light_same_cycle") test_light_same_cycle();
`else
    if (only == "" || only == "order") test_order();
    if (only == "" || only == "crt_basic") test_crt_basic();
    if (only == "" || only == "second_waits") test_second_waits();
    if (only == "" || only == "entropy_between") test_entropy_between();
    if (only == "" || only == "reset_crt") test_reset_crt();
    if (only == "" || only == "second_cancelled") test_second_cancelled();
    if (only == "" || only == "lock") test_lock();
    if (only == "" || only == "light_load") test_light_load();
    if (only == "" || only == "light_staged") test_light_staged();
    if (only == "" || only == "fairness") test_fairness();
    if (only == "" || only == "fair_public") test_fair_public();
    if (only == "" || only == "subjobs") test_subjobs();
    if (only == "" || only == "light_generation") test_light_generation();
    if (only == "" || only == "light_same_cycle") test_light_same_cycle();
    if (only == "" || only == "idle_bank") test_idle_bank();
    if (only == "" || only == "refund_burst") test_refund_burst();
    if (only == "" || only == "idle_handover") test_idle_handover();
    if (only == "" || only == "idle_weight") test_idle_weight();
    if (only == "fair_staged") test_fair_staged();
`endif
    if (errors == 0) begin
      $display("sched: %0d passed, 0 failed", tests_passed);
    end else begin
      $display("sched: %0d passed, %0d failed", tests_passed, tests_failed);
      $fatal(1, "tb_sched: %0d errors", errors);
    end
    $finish;
  end

endmodule
