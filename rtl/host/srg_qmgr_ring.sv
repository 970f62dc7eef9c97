// Ring indices, pauses, record diversion and ring events of every partition.
module srg_qmgr_ring
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input ring_cfg_t [CFG.num_partitions-1:0]              ring_cfg_i,
    input logic      [CFG.num_partitions-1:0]              resume_i,
    input logic      [CFG.num_partitions-1:0]              part_reset_i,
    input logic      [CFG.num_partitions-1:0][QUOTA_W-1:0] ovf_count_i,

    // job events, of which the ring needs the partitions and statuses only
    // verilator lint_off UNUSEDSIGNAL
    input job_move_t check_done_i,
    input logic [CFG.num_partitions-1:0][JOB_SLOTS-1:0] staging_i,  // jobs in JOB_READ
    input logic [CFG.num_partitions-1:0][JOB_SLOTS-1:0] stage_finished_i,
    input status_e [CFG.num_partitions-1:0][JOB_SLOTS-1:0] stage_status_i,
    input retire_t retire_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [CFG.num_partitions-1:0] cpl_busy_i,
    input logic [CFG.num_partitions-1:0] busy_i,  // any block holds work

    output ring_idx_t   [CFG.num_partitions-1:0] sq_head_o,
    output ring_idx_t   [CFG.num_partitions-1:0] cq_tail_o,
    output logic        [CFG.num_partitions-1:0] paused_o,
    output logic        [CFG.num_partitions-1:0] divert_o,
    output ring_state_t [CFG.num_partitions-1:0] ring_state_o,
    output ring_event_t [CFG.num_partitions-1:0] ring_event_o,
    output logic        [CFG.num_partitions-1:0] part_idle_o
);

  localparam int unsigned NumParts = CFG.num_partitions;

  typedef logic [NumParts-1:0] part_vec_t;

  ring_idx_t   [NumParts-1:0]                sq_head_q;
  ring_idx_t   [NumParts-1:0]                cq_tail_q;
  part_vec_t                                 paused_q;
  status_e     [NumParts-1:0]                pause_code_q;
  part_vec_t                                 divert_q;
  ring_event_t [NumParts-1:0]                event_q;
  part_vec_t                                 idle_q;

  // PAUSE REQUESTS
  // A job that failed at validation or staging has paused the ring already. Its record must not
  // pause it again, because the host may have resumed before the record was written.
  part_vec_t                                 new_pause;
  status_e     [NumParts-1:0]                new_pause_code;
  logic        [NumParts-1:0][JOB_SLOTS-1:0] stage_pause;
  logic                                      check_pause;
  logic        [NumParts-1:0][JOB_SLOTS-1:0] paused_job_q;  // failure has paused the ring

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      for (int j = 0; j < JOB_SLOTS; j++) begin
        stage_pause[p][j] = staging_i[p][j] && stage_finished_i[p][j] &&
            status_pauses(stage_status_i[p][j]);
      end
    end
  end

  assign check_pause = check_done_i.valid && status_pauses(check_done_i.status);

  always_comb begin
    new_pause = '0;
    new_pause_code = '0;
    for (int p = NumParts - 1; p >= 0; p--) begin
      for (int j = JOB_SLOTS - 1; j >= 0; j--) begin
        if (stage_pause[p][j]) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = stage_status_i[p][j];
        end
      end
      if (retire_i.valid && retire_i.part == part_id_t'(p) && retire_i.kind != RETIRE_DROP) begin
        if (status_pauses(retire_i.status) && !paused_job_q[p][retire_i.job]) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = retire_i.status;
        end
        // a record diverted after a resume pauses the ring again
        if (retire_i.kind == RETIRE_OVERFLOW) begin
          new_pause[p] = 1'b1;
          new_pause_code[p] = retire_i.failed ? retire_i.cause : ST_WRITE_ERROR;
        end
      end
      if (check_pause && check_done_i.part == part_id_t'(p)) begin
        new_pause[p] = 1'b1;
        new_pause_code[p] = check_done_i.status;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_job_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (retire_i.valid && retire_i.part == part_id_t'(p) && retire_i.job == job_idx_t'(j)) begin
            paused_job_q[p][j] <= 1'b0;
          end
          if (stage_pause[p][j] || (check_pause && check_done_i.part == part_id_t'(p)
              && check_done_i.job == job_idx_t'(j))) begin
            paused_job_q[p][j] <= 1'b1;
          end
        end
        if (part_reset_i[p]) paused_job_q[p] <= '0;
      end
    end
  end

  // RING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q <= '0;
      cq_tail_q <= '0;
      paused_q <= '0;
      pause_code_q <= '0;
      divert_q <= '0;
      event_q <= '0;
      idle_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        ring_idx_t sq_mask;
        ring_idx_t cq_mask;
        logic ring_retire;
        logic overflow_retire;
        sq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].sq_log2) - 13'd1);
        cq_mask = ring_idx_t'((13'd1 << ring_cfg_i[p].cq_log2) - 13'd1);
        ring_retire = retire_i.valid && retire_i.part == part_id_t'(p)
            && retire_i.kind == RETIRE_RING;
        overflow_retire = retire_i.valid && retire_i.part == part_id_t'(p)
            && retire_i.kind == RETIRE_OVERFLOW;

        if (check_done_i.valid && check_done_i.part == part_id_t'(p)) begin
          sq_head_q[p] <= (sq_head_q[p] + 1'b1) & sq_mask;
        end
        if (ring_retire) begin
          cq_tail_q[p] <= (cq_tail_q[p] + 1'b1) & cq_mask;
        end

        // a pause raised in the cycle of a resume wins
        if (new_pause[p]) begin
          paused_q[p] <= 1'b1;
          if (!paused_q[p] || resume_i[p]) pause_code_q[p] <= new_pause_code[p];
        end else if (resume_i[p] && paused_q[p]) begin
          paused_q[p] <= 1'b0;
        end

        if (overflow_retire) begin
          divert_q[p] <= 1'b1;
        end else if (!paused_q[p] && ovf_count_i[p] == '0 && !cpl_busy_i[p]) begin
          divert_q[p] <= 1'b0;
        end

        event_q[p] <= '{
            completion: ring_retire,
            pause: new_pause[p] && (!paused_q[p] || resume_i[p]),
            overflow: overflow_retire
        };

        idle_q[p] <= part_reset_i[p] && !busy_i[p];

        if (part_reset_i[p]) begin
          sq_head_q[p] <= '0;
          cq_tail_q[p] <= '0;
          paused_q[p] <= 1'b0;
          pause_code_q[p] <= ST_OK;
          divert_q[p] <= 1'b0;
          event_q[p] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      ring_state_o[p] = '{
          sq_head: sq_head_q[p],
          cq_tail: cq_tail_q[p],
          paused: paused_q[p],
          pause_code: pause_code_q[p]
      };
    end
  end

  assign sq_head_o    = sq_head_q;
  assign cq_tail_o    = cq_tail_q;
  assign paused_o     = paused_q;
  assign divert_o     = divert_q;
  assign ring_event_o = event_q;
  assign part_idle_o  = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar p = 0; p < NumParts; p++) begin : g_part_assert
    a_pause_code_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni || part_reset_i[p])
      paused_q[p] && !resume_i[p] |=> paused_q[p] && $stable(
        pause_code_q[p]
    ));

    a_idle_only_in_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q[p] |-> $past(part_reset_i[p]));
  end
`endif

endmodule
