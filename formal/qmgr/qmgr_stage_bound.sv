// Stage proof of staging: allocation, operand issue and the finish of every staged job within bounds.
module qmgr_stage_bound
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                            clk_i,
    input logic                            rec_valid_i,
    input part_id_t                        rec_part_i,
    input job_idx_t                        rec_job_i,
    input job_rec_t                        rec_i,
    input logic       [1:0][JOB_SLOTS-1:0] pend_i,        // an entry becomes pending
    input logic       [1:0][JOB_SLOTS-1:0] free_i,
    input logic                            opnd_ready_i,
    input read_beat_t                      beat_i,
    input read_done_t                      done_i
);

  localparam int unsigned NumParts = 2;
  localparam int unsigned NumWindows = 4;
  localparam srg_cfg_t CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: NumParts,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: NumWindows
  };
  localparam int unsigned Tracked = 2;

`ifndef PATIENCE
  `define PATIENCE 2
`endif
  localparam int unsigned Patience = `PATIENCE;

  // Read-side bounds (qmgr_read_bound): an operand burst waits fewer than BoundOperand cycles for
  // its grant, and a job's bursts are reported done at most BoundBurst cycles after its last grant.
  localparam int unsigned BeatsMax = (READ_IDS - OPND_ID_BASE) * MAX_BURST_BEATS
      + NumParts * DESC_WORDS;
  localparam int unsigned BoundBurst = (Patience + 1) * (BeatsMax + 1) + 2;
  localparam int unsigned BoundOperand = BoundBurst + 2 * (Patience + 1) + 2;

  // An operand of at most 192 words crosses at most one 4 KiB page, so a job issues at most
  // ceil(w0 / 16) + ceil(w1 / 16) + ceil(w2 / 16) + 3 <= 17 bursts.
  localparam int unsigned BurstsMax = 17;
  localparam int unsigned BoundIssue = 6 + BurstsMax * BoundOperand;
  localparam int unsigned BoundFinish = BoundIssue + BoundBurst + 1;
  localparam int unsigned BoundAlloc = 2 * BoundIssue + 3;

  typedef logic [15:0] age_t;

  // RESET
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = started;

  // MANAGEMENT SETTINGS
  window_t [NumParts-1:0][NumWindows-1:0] windows;

  always_ff @(posedge clk_i) windows <= windows;

  // DEVICE
  logic        [NumParts-1:0][JOB_SLOTS-1:0] pending_q;
  job_ref_t                                  alloc;
  logic        [NumParts-1:0][JOB_SLOTS-1:0] finished;
  status_e     [NumParts-1:0][JOB_SLOTS-1:0] status;
  stage_addr_t [NumParts-1:0][JOB_SLOTS-1:0] base;
  logic        [NumParts-1:0]                busy;
  logic                                      opnd_valid;
  read_cmd_t                                 opnd_cmd;
  stage_rsp_t  [         0:0]                stage_rsp;
  stage_rsp_t                                shared_rsp;

  srg_qmgr_stage #(
      .CFG(CFG)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .windows_i    (windows),
      .part_reset_i ('0),
      .rec_valid_i  (rec_valid_i),
      .rec_part_i   (rec_part_i),
      .rec_job_i    (rec_job_i),
      .rec_i        (rec_i),
      .pending_i    (pending_q),
      .free_i       (free_i),
      .alloc_o      (alloc),
      .finished_o   (finished),
      .status_o     (status),
      .base_o       (base),
      .busy_o       (busy),
      .opnd_valid_o (opnd_valid),
      .opnd_ready_i (opnd_ready_i),
      .opnd_cmd_o   (opnd_cmd),
      .beat_i       (beat_i),
      .done_i       (done_i),
      .frame_phase_i('0),
      .stage_req_i  ('0),
      .stage_rsp_o  (stage_rsp),
      .shared_rsp_o (shared_rsp)
  );

  // JOB TABLE
  // An entry is validated, then pending until staging takes it, then staged until it is freed.
  // The validator writes a job's operand words when the job leaves JOB_CHECK, at most 192 words,
  // each range 8-byte aligned.
  logic [NumParts-1:0][JOB_SLOTS-1:0] checked_q;  // validated, not yet allocated
  logic [NumParts-1:0][JOB_SLOTS-1:0] staged_q;  // allocated, not yet freed
  logic [NumParts-1:0][JOB_SLOTS-1:0] written_q;  // operand record written once at least

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      checked_q <= '0;
      staged_q  <= '0;
      written_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (pend_i[p][j]) pending_q[p][j] <= 1'b1;
          if (free_i[p][j]) staged_q[p][j] <= 1'b0;
          if (alloc.valid && alloc.part == part_id_t'(p) && alloc.job == job_idx_t'(j)) begin
            pending_q[p][j] <= 1'b0;
            checked_q[p][j] <= 1'b0;
            staged_q[p][j]  <= 1'b1;
          end
        end
      end
      if (rec_valid_i) begin
        checked_q[rec_part_i[0]][rec_job_i] <= 1'b1;
        written_q[rec_part_i[0]][rec_job_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rec_valid_i) begin
      assume (rec_part_i < NumParts && rec_job_i < Tracked);
      assume (!pending_q[rec_part_i[0]][rec_job_i] && !staged_q[rec_part_i[0]][rec_job_i]);
      assume (10'(rec_i.src0_words) + 10'(rec_i.src1_words) + 10'(rec_i.src2_words)
          <= 10'(STAGE_WORDS));
      assume ((rec_i.src0_words == '0 || rec_i.src0[2:0] == '0)
          && (rec_i.src1_words == '0 || rec_i.src1[2:0] == '0)
          && (rec_i.src2_words == '0 || rec_i.src2[2:0] == '0));
    end
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (pend_i[p][j]) assume (checked_q[p][j] && j < Tracked);
        if (free_i[p][j]) begin
          assume (staged_q[p][j] && finished[p][j]);
          assume (dut.state_q == 2'd0 || dut.part_q != part_id_t'(p) || dut.job_q != job_idx_t'(j));
        end
      end
    end
  end

  // READ SIDE
  // Grants only what is asked, within BoundOperand cycles, and reports a job's bursts done only
  // while it has some granted, all of them within BoundBurst cycles of its last grant.
  logic [NumParts-1:0][Tracked-1:0][4:0] owed_q;
  age_t [NumParts-1:0][Tracked-1:0]      since_q;
  age_t                                  opnd_wait_q;
  logic                                  grant;

  assign grant = opnd_valid && opnd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      since_q <= '0;
      opnd_wait_q <= '0;
    end else begin
      opnd_wait_q <= (opnd_valid && !opnd_ready_i) ? opnd_wait_q + 1'b1 : '0;
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < Tracked; j++) begin
          logic inc;
          logic dec;
          inc = grant && opnd_cmd.part == part_id_t'(p) && opnd_cmd.job == job_idx_t'(j);
          dec = done_i.valid && !done_i.desc && done_i.part == part_id_t'(p)
              && done_i.job == job_idx_t'(j);
          owed_q[p][j] <= owed_q[p][j] + 5'(inc) - 5'(dec);
          if (inc) since_q[p][j] <= '0;
          else if (since_q[p][j] != '1) since_q[p][j] <= since_q[p][j] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (opnd_ready_i) assume (opnd_valid);
    assume (opnd_wait_q < age_t'(BoundOperand));
    if (done_i.valid && !done_i.desc) begin
      assume (done_i.part < NumParts && done_i.job < Tracked);
      assume (owed_q[done_i.part[0]][done_i.job[0]] != '0);
    end
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < Tracked; j++) begin
        assume (owed_q[p][j] == '0 || since_q[p][j] <= age_t'(BoundBurst));
      end
    end
  end

  // An operand request holds, unchanged, until it is granted.
  logic      opnd_hold_q;
  read_cmd_t opnd_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_hold_q <= 1'b0;
      opnd_cmd_q  <= '0;
    end else begin
      opnd_hold_q <= opnd_valid && !opnd_ready_i;
      opnd_cmd_q  <= opnd_cmd;
    end
  end

  always_comb begin
    if (rst_ni && opnd_hold_q) begin
      operand_request_held : assert (opnd_valid && opnd_cmd == opnd_cmd_q);
    end
  end

  // AGES
  age_t issue_age_q;  // cycles since the issuer took its job
  age_t [NumParts-1:0][Tracked-1:0] staged_age_q;  // cycles since allocation, until finished
  age_t [NumParts-1:0] eligible_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_age_q <= '0;
      staged_age_q <= '0;
      eligible_age_q <= '0;
    end else begin
      issue_age_q <= (dut.start || dut.state_q == 2'd0 || issue_age_q == '1) ? '0
          : issue_age_q + 1'b1;
      for (int p = 0; p < NumParts; p++) begin
        eligible_age_q[p] <= (dut.eligible[p] && !(alloc.valid && alloc.part == part_id_t'(p))
            && eligible_age_q[p] != '1) ? eligible_age_q[p] + 1'b1 : '0;
        for (int j = 0; j < Tracked; j++) begin
          if (alloc.valid && alloc.part == part_id_t'(p) && alloc.job == job_idx_t'(j)) begin
            staged_age_q[p][j] <= '0;
          end else if (staged_age_q[p][j] != '1) begin
            staged_age_q[p][j] <= staged_age_q[p][j] + 1'b1;
          end
        end
      end
    end
  end

  // REMAINING BURSTS
  // Bursts still to issue for an operand of w words at address a: ceil(w / 16), and one more
  // when the range crosses a 4 KiB page.
  function automatic logic [4:0] bursts_left(axi_addr_t addr, words_t words);
    logic [12:0] end_byte;
    end_byte = 13'(addr[11:0]) + (13'(words) << 3);
    return 5'((9'(words) + 9'd15) >> 4) + 5'(words != '0 && end_byte > 13'(PAGE_BYTES));
  endfunction

  logic [4:0] left;

  always_comb begin
    left = '0;
    for (int s = 0; s < 3; s++) begin
      if (2'(s) >= dut.src_q) begin
        left = left + bursts_left(dut.src_addr_q[s], dut.src_words_q[s]);
      end
    end
  end

  // PROPERTIES
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    for (genvar j = 0; j < Tracked; j++) begin : g_job
      always_comb begin
        if (rst_ni) begin
          finished_in_bound :
          assert (!staged_q[p][j] || finished[p][j] || staged_age_q[p][j] < age_t'(BoundFinish));
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        allocated_in_bound : assert (!dut.eligible[p] || eligible_age_q[p] < age_t'(BoundAlloc));
        room_when_empty : assert (dut.held_q[p] != '0 || dut.used_q[p] == '0);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      issued_in_bound : assert (dut.state_q == 2'd0 || issue_age_q < age_t'(BoundIssue));
      operand_request_legal :
      assert (!opnd_valid || (opnd_cmd.part < NumParts
          && opnd_cmd.job < Tracked && opnd_cmd.len < 8'(MAX_BURST_BEATS)));
    end
  end

  // A job that staged operand data and finished without a fault.
  logic [NumParts-1:0][Tracked-1:0] data_staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_staged_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < Tracked; j++) begin
          if (alloc.valid && alloc.part == part_id_t'(p) && alloc.job == job_idx_t'(j)) begin
            data_staged_q[p][j] <= 1'b0;
          end else if (done_i.valid && !done_i.desc && !done_i.error && done_i.part == part_id_t'(p)
                       && done_i.job == job_idx_t'(j)) begin
            data_staged_q[p][j] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      operands_staged :
      cover (staged_q[0][0] && finished[0][0] && status[0][0] == ST_OK
          && data_staged_q[0][0] && dut.issued_q[0][0]);
    end
  end

  // INDUCTION INVARIANTS
  age_t issue_due;

  always_comb begin
    issue_due = age_t'(left) * age_t'(BoundOperand) + age_t'(3 - dut.src_q) + age_t'(2);
  end

  always_comb begin
    if (rst_ni) begin
      issuer_legal :
      assert (dut.state_q != 2'd3 && dut.src_q <= 2'd2 && dut.part_q < NumParts
          && dut.job_q < Tracked && dut.rr_q < NumParts);
      issuer_staged :
      assert (dut.state_q == 2'd0 || (staged_q[dut.part_q[0]][dut.job_q]
          && dut.rr_q == dut.part_q));
      load_at_start : assert (dut.state_q != 2'd1 || issue_age_q == '0);
      issue_in_time :
      assert (dut.state_q != 2'd2
          || age_t'(issue_age_q) + age_t'(issue_due) <= age_t'(BoundIssue) + age_t'(opnd_wait_q));
      wait_only_valid : assert (opnd_wait_q == '0 || opnd_valid);
      issuer_written : assert (dut.state_q == 2'd0 || written_q[dut.part_q[0]][dut.job_q]);
      source_words :
      assert (dut.state_q != 2'd2 || (10'(dut.src_words_q[0])
          + 10'(dut.src_words_q[1]) + 10'(dut.src_words_q[2]) <= 10'(STAGE_WORDS)
          && dut.src_words_q[3] == '0 && (dut.src_words_q[0] == '0 || dut.src_addr_q[0][2:0] == '0)
          && (dut.src_words_q[1] == '0 || dut.src_addr_q[1][2:0] == '0)
          && (dut.src_words_q[2] == '0 || dut.src_addr_q[2][2:0] == '0)));
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_part_invariant
    for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_job_invariant
      localparam int unsigned Entry = p * JOB_SLOTS + j;
      logic on_issuer;

      assign on_issuer = dut.state_q != 2'd0 && dut.part_q == part_id_t'(p)
          && dut.job_q == job_idx_t'(j);

      always_comb begin
        if (rst_ni) begin
          record_fits :
          assert (!written_q[p][j]
              || (10'(dut.u_opnd_ram.g_memory.memory[Entry][23:16])
              + 10'(dut.u_opnd_ram.g_memory.memory[Entry][15:8])
              + 10'(dut.u_opnd_ram.g_memory.memory[Entry][7:0]) <= 10'(STAGE_WORDS)
              && (dut.u_opnd_ram.g_memory.memory[Entry][7:0] == '0
              || dut.u_opnd_ram.g_memory.memory[Entry][26:24] == '0)
              && (dut.u_opnd_ram.g_memory.memory[Entry][15:8] == '0
              || dut.u_opnd_ram.g_memory.memory[Entry][66:64] == '0)
              && (dut.u_opnd_ram.g_memory.memory[Entry][23:16] == '0
              || dut.u_opnd_ram.g_memory.memory[Entry][106:104] == '0)));
          if (j >= Tracked) begin
            spare_free :
            assert (!pending_q[p][j] && !staged_q[p][j] && !checked_q[p][j]
                && !written_q[p][j] && !dut.held_q[p][j]);
          end else begin
            checked_written : assert ((!checked_q[p][j] && !staged_q[p][j]) || written_q[p][j]);
            pending_checked : assert (!pending_q[p][j] || checked_q[p][j]);
            checked_unstaged : assert (!checked_q[p][j] || !staged_q[p][j]);
            held_staged : assert (!dut.held_q[p][j] || staged_q[p][j]);
            owed_matches : assert (!staged_q[p][j] || dut.outstanding_q[p][j] == owed_q[p][j]);
            owed_staged : assert (staged_q[p][j] || owed_q[p][j] == '0);
            issuing_not_issued :
            assert (!on_issuer || (!dut.issued_q[p][j] && staged_age_q[p][j] == issue_age_q));
            unissued_on_issuer : assert (!staged_q[p][j] || dut.issued_q[p][j] || on_issuer);
            issued_age :
            assert (!staged_q[p][j] || !dut.issued_q[p][j] || owed_q[p][j] == '0
                || staged_age_q[p][j] <= since_q[p][j] + age_t'(BoundIssue));
            issue_owed :
            assert (!on_issuer || since_q[p][j] <= staged_age_q[p][j] || owed_q[p][j] == '0);
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        eligible_busy_own :
        assert (!dut.eligible[p] || dut.state_q == 2'd0
            || dut.part_q != part_id_t'(p) || eligible_age_q[p] <= issue_age_q + 1'b1);
        eligible_busy_other :
        assert (!dut.eligible[p] || dut.state_q == 2'd0
            || dut.part_q == part_id_t'(p)
            || eligible_age_q[p] <= issue_age_q + age_t'(BoundIssue + 2));
        eligible_idle :
        assert (!dut.eligible[p] || dut.state_q != 2'd0
            || eligible_age_q[p] <= age_t'(dut.rr_q == part_id_t'(p) ? BoundIssue + 1
            : 2 * BoundIssue + 2));
      end
    end
  end

endmodule
