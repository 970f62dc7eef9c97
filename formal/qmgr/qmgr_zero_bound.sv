// Stage proof of the zeroization queue: a validated KEY_ZEROIZE ends within a bound.
module qmgr_zero_bound
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                          clk_i,
    input logic                          push_valid_i,
    input part_id_t                      push_part_i,
    input job_idx_t                      push_job_i,
    input slot_id_t                      push_slot_i,
    input logic          [KEY_LEN_W-1:0] push_length_i,
    input logic                          key_zero_ready_i,
    input key_zero_rsp_t                 key_zero_rsp_i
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
  localparam int unsigned Tracked = 2;

`ifndef PATIENCE
  `define PATIENCE 2
`endif
  localparam int unsigned Patience = `PATIENCE;
  // A waiting job is offered within BoundOffer cycles of its push and of its last offer, and the
  // key store takes its offer at the latest the third time, so it ends within BoundZero cycles.
  localparam int unsigned BoundOffer = `BOUND_OFFER;
  localparam int unsigned BoundZero = BoundOffer * (Patience + 1) + Patience + 3;

  typedef logic [7:0] age_t;

  // RESET
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = started;

  // DEVICE
  key_zero_req_t                               request;
  job_ref_t                                    done;
  status_e                                     done_status;
  logic          [NumParts-1:0]                busy;
  logic          [NumParts-1:0][JOB_SLOTS-1:0] held;

  srg_qmgr_zero #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_reset_i    ('0),
      .push_valid_i    (push_valid_i),
      .push_part_i     (push_part_i),
      .push_job_i      (push_job_i),
      .push_slot_i     (push_slot_i),
      .push_length_i   (push_length_i),
      .key_zero_req_o  (request),
      .key_zero_ready_i(key_zero_ready_i),
      .key_zero_rsp_i  (key_zero_rsp_i),
      .done_o          (done),
      .done_status_o   (done_status),
      .busy_o          (busy),
      .held_o          (held)
  );

  // JOB TABLE
  // The validator pushes an entry as it leaves JOB_CHECK, so never one that is still zeroizing.
  // It comes back no sooner than the table moves it from JOB_END through JOB_CHECK.
  localparam int unsigned Return = 6;

  logic [NumParts-1:0][JOB_SLOTS-1:0] zeroing_q;
  age_t [NumParts-1:0][JOB_SLOTS-1:0] age_q;
  age_t [NumParts-1:0][JOB_SLOTS-1:0] away_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroing_q <= '0;
      age_q <= '0;
      away_q <= '1;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (zeroing_q[p][j] && age_q[p][j] != '1) age_q[p][j] <= age_q[p][j] + 1'b1;
          if (away_q[p][j] != '1) away_q[p][j] <= away_q[p][j] + 1'b1;
        end
      end
      if (done.valid) begin
        zeroing_q[done.part[0]][done.job] <= 1'b0;
        away_q[done.part[0]][done.job] <= '0;
      end
      if (push_valid_i) begin
        zeroing_q[push_part_i[0]][push_job_i] <= 1'b1;
        age_q[push_part_i[0]][push_job_i] <= '0;
      end
    end
  end

  always_comb begin
    if (push_valid_i) begin
      assume (push_part_i < NumParts && push_job_i < Tracked);
      assume (!zeroing_q[push_part_i[0]][push_job_i]);
      assume (away_q[push_part_i[0]][push_job_i] >= age_t'(Return - 1));
    end
  end

  // KEY STORE
  // Offers that are not taken move on, so the key store takes some offer once offers have waited
  // Patience cycles in a row, and a job's own offer once it has turned it down Patience times.
  // A taken request ends within Patience cycles.
  logic sent_q;
  logic [NumParts-1:0][JOB_SLOTS-1:0][1:0] refused_q;
  age_t ready_wait_q;
  age_t done_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
      refused_q <= '0;
      ready_wait_q <= '0;
      done_wait_q <= '0;
    end else begin
      if (request.valid && !key_zero_ready_i) begin
        refused_q[dut.offer_part_q[0]][dut.offer_job_q] <=
            refused_q[dut.offer_part_q[0]][dut.offer_job_q] + 1'b1;
      end
      if (push_valid_i) refused_q[push_part_i[0]][push_job_i] <= '0;
      if (request.valid && key_zero_ready_i) sent_q <= 1'b1;
      else if (key_zero_rsp_i.done) sent_q <= 1'b0;
      ready_wait_q <= (request.valid && !key_zero_ready_i) ? ready_wait_q + 1'b1 : '0;
      done_wait_q  <= (sent_q && !key_zero_rsp_i.done) ? done_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (key_zero_rsp_i.done) assume (sent_q);
    if (ready_wait_q >= age_t'(Patience)) assume (key_zero_ready_i);
    if (request.valid && refused_q[dut.offer_part_q[0]][dut.offer_job_q] >= 2'(Patience)) begin
      assume (key_zero_ready_i);
    end
    if (done_wait_q >= age_t'(Patience)) assume (key_zero_rsp_i.done);
  end

  // OFFERS
  // Cycles since a waiting job's push or its last offer.
  age_t [NumParts-1:0][Tracked-1:0] since_q;
  logic [NumParts-1:0][Tracked-1:0] running;
  logic [NumParts-1:0][Tracked-1:0] offered;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < Tracked; j++) begin
        running[p][j] = dut.run_q && dut.run_part_q == part_id_t'(p)
            && dut.run_job_q == job_idx_t'(j);
        offered[p][j] = request.valid && dut.offer_part_q == part_id_t'(p)
            && dut.offer_job_q == job_idx_t'(j);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < Tracked; j++) begin
          if (offered[p][j] || (push_valid_i && push_part_i == part_id_t'(p)
              && push_job_i == job_idx_t'(j))) begin
            since_q[p][j] <= '0;
          end else if (zeroing_q[p][j] && !running[p][j] && since_q[p][j] != '1) begin
            since_q[p][j] <= since_q[p][j] + 1'b1;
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
          refusals_legal : assert (refused_q[p][j] <= 2'(Patience));
          offered_in_bound :
          assert (!zeroing_q[p][j] || running[p][j] || since_q[p][j] < age_t'(BoundOffer));
          zeroized_in_bound : assert (!zeroing_q[p][j] || age_q[p][j] < age_t'(BoundZero));

          // progress invariants
          waiting_in_time :
          assert (!zeroing_q[p][j] || running[p][j]
              || 16'(age_q[p][j]) <= 16'(BoundOffer) * 16'(refused_q[p][j])
              + 16'(since_q[p][j]) + 16'd1);
          running_in_time :
          assert (!running[p][j] || 16'(age_q[p][j])
              <= 16'(BoundOffer) * 16'(Patience + 1) + 16'(done_wait_q) + 16'd1);
          waiting_or_running :
          assert (zeroing_q[p][j] == (dut.wait_q[p][j]
              || (dut.run_q && dut.run_part_q == p && dut.run_job_q == j)));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      spare_free :
      assert (zeroing_q[0][JOB_SLOTS-1:Tracked] == '0
          && zeroing_q[1][JOB_SLOTS-1:Tracked] == '0 && dut.wait_q[0][JOB_SLOTS-1:Tracked] == '0
          && dut.wait_q[1][JOB_SLOTS-1:Tracked] == '0);
      no_orphans : assert (dut.orphan_q == '0 && !dut.run_orphan_q);
      running_sent : assert (sent_q == dut.run_q);
      run_not_waiting : assert (!dut.run_q || !dut.wait_q[dut.run_part_q[0]][dut.run_job_q]);
      pointers_legal :
      assert (dut.part_next_q < NumParts && dut.run_part_q < NumParts
          && dut.offer_part_q < NumParts && dut.run_job_q < Tracked);
      waits_legal :
      assert (ready_wait_q <= age_t'(Patience) && done_wait_q <= age_t'(Patience)
          && (dut.run_q || done_wait_q == 0));
    end
  end

endmodule
