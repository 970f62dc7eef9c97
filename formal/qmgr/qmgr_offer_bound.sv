// Stage proof of the hand-off to the scheduler: a staged job is taken and handed over within a bound.
module qmgr_offer_bound
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rec_valid_i,
    input part_id_t                         rec_part_i,
    input job_idx_t                         rec_job_i,
    input job_rec_t                         rec_i,
    input stage_addr_t [1:0][JOB_SLOTS-1:0] stage_base_i,
    input logic        [1:0][JOB_SLOTS-1:0] arrive_i,      // an entry finishes staging
    input logic                             job_ready_i
);

  localparam int unsigned NumParts = 2;
  localparam srg_cfg_t CFG = '{
      num_cores: 1,
      num_pe: 8,
      num_partitions: NumParts,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: 4
  };
  localparam int unsigned Tracked = 2;  // entries that a quota of two can fill

`ifndef PATIENCE
  `define PATIENCE 2
`endif
  localparam int unsigned Patience = `PATIENCE;
  localparam int unsigned Return = 9;  // table moves from JOB_RUN back to JOB_READY
  localparam int unsigned BoundTake = `BOUND_TAKE;
  localparam int unsigned BoundHand = 3 + Patience;

  typedef logic [7:0] age_t;

  // RESET
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = started;

  // JOB TABLE
  // An entry is ready until the hand-off takes it, and it comes back no sooner than the table can
  // move it through the states from JOB_RUN to JOB_READY.
  logic     [NumParts-1:0][JOB_SLOTS-1:0] ready_q;
  age_t     [NumParts-1:0][JOB_SLOTS-1:0] away_q;
  job_ref_t                               take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      away_q  <= '1;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (away_q[p][j] != '1) away_q[p][j] <= away_q[p][j] + 1'b1;
          if (arrive_i[p][j]) ready_q[p][j] <= 1'b1;
          if (take.valid && take.part == part_id_t'(p) && take.job == job_idx_t'(j)) begin
            ready_q[p][j] <= 1'b0;
            away_q[p][j]  <= '0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        if (arrive_i[p][j]) begin
          assume (!ready_q[p][j] && j < Tracked && away_q[p][j] >= age_t'(Return - 1));
        end
      end
    end
    if (rec_valid_i) assume (rec_part_i < NumParts && rec_job_i < Tracked);
  end

  // DEVICE
  logic [NumParts-1:0] busy;
  logic                job_valid;
  job_t                job;

  srg_qmgr_offer #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .part_reset_i('0),
      .rec_valid_i (rec_valid_i),
      .rec_part_i  (rec_part_i),
      .rec_job_i   (rec_job_i),
      .rec_i       (rec_i),
      .stage_base_i(stage_base_i),
      .ready_i     (ready_q),
      .take_o      (take),
      .busy_o      (busy),
      .job_valid_o (job_valid),
      .job_ready_i (job_ready_i),
      .job_o       (job)
  );

  // SCHEDULER
  // A job offered for Patience cycles is taken in the next.
  age_t job_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_wait_q <= '0;
    else job_wait_q <= (job_valid && !job_ready_i) ? job_wait_q + 1'b1 : '0;
  end

  always_comb begin
    if (job_wait_q >= age_t'(Patience)) assume (job_ready_i);
  end

  // AGES
  // A ready entry's wait for the take, and a taken entry's wait for the scheduler.
  age_t [NumParts-1:0][Tracked-1:0] wait_q;
  logic [NumParts-1:0][Tracked-1:0] owed_q;  // taken, not yet with the scheduler
  age_t [NumParts-1:0][Tracked-1:0] hand_q;
  logic                             job_fire;

  assign job_fire = job_valid && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      owed_q <= '0;
      hand_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < Tracked; j++) begin
          wait_q[p][j] <= (ready_q[p][j] && !(take.valid && take.part == part_id_t'(p)
              && take.job == job_idx_t'(j)) && wait_q[p][j] != '1) ? wait_q[p][j] + 1'b1 : '0;
          if (owed_q[p][j] && hand_q[p][j] != '1) hand_q[p][j] <= hand_q[p][j] + 1'b1;
          if (job_fire && job.part == part_id_t'(p) && job.job_id == 4'(j)) owed_q[p][j] <= 1'b0;
          if (take.valid && take.part == part_id_t'(p) && take.job == job_idx_t'(j)) begin
            owed_q[p][j] <= 1'b1;
            hand_q[p][j] <= '0;
          end
        end
      end
    end
  end

  // PROPERTIES
  for (genvar p = 0; p < NumParts; p++) begin : g_part
    for (genvar j = 0; j < Tracked; j++) begin : g_job
      always_comb begin
        if (rst_ni) begin
          taken_in_bound : assert (!ready_q[p][j] || wait_q[p][j] < age_t'(BoundTake));
          handed_in_bound : assert (!owed_q[p][j] || hand_q[p][j] < age_t'(BoundHand));

          // progress invariants
          owed_or_ready : assert (!(owed_q[p][j] && ready_q[p][j]));
          owed_is_away : assert (!owed_q[p][j] || away_q[p][j] == hand_q[p][j]);
          owed_in_offer :
          assert (!owed_q[p][j] || (dut.offer_load_q && dut.offer_part_q == p
              && dut.offer_job_q == j && hand_q[p][j] == 0) || (dut.job_valid_q
              && dut.job_q.part == p && dut.job_q.job_id == j && hand_q[p][j] >= 1
              && hand_q[p][j] <= job_wait_q + 1));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      offer_loaded_owed :
      assert (!dut.offer_load_q || owed_q[dut.offer_part_q[0]][dut.offer_job_q[0]]);
      offer_valid_owed :
      assert (!dut.job_valid_q || owed_q[dut.job_q.part[0]][dut.job_q.job_id[0]]);
      offer_parts :
      assert (dut.offer_part_q < NumParts && dut.offer_job_q < Tracked
          && dut.job_q.part < NumParts && dut.job_q.job_id < Tracked && dut.ready_rr_q < NumParts);
      offer_one :
      assert (!(dut.offer_load_q && dut.job_valid_q && dut.offer_part_q == dut.job_q.part
          && 4'(dut.offer_job_q) == dut.job_q.job_id));
      spare_free :
      assert (ready_q[0][JOB_SLOTS-1:Tracked] == '0 && ready_q[1][JOB_SLOTS-1:Tracked] == '0);
      job_wait_legal :
      assert (job_wait_q <= age_t'(Patience) && (dut.job_valid_q || job_wait_q == 0));
    end
  end

endmodule
