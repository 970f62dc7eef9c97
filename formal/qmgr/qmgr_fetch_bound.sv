// Stage proof of the descriptor fetch: a descriptor read is held, unchanged, until it is granted.
module qmgr_fetch_bound
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                                     clk_i,
    input logic      [1:0]                          paused_i,
    input ring_idx_t [1:0]                          sq_head_i,
    input ring_idx_t [1:0]                          cq_tail_i,
    input ring_idx_t [1:0]                          sq_tail_i,
    input ring_idx_t [1:0]                          cq_head_i,
    input logic      [1:0][            QUOTA_W-1:0] ovf_count_i,
    input logic      [1:0][$clog2(JOB_SLOTS+1)-1:0] inflight_i,
    input logic      [1:0]                          desc_busy_i,
    input logic      [1:0][          JOB_SLOTS-1:0] free_i,
    input logic                                     desc_ready_i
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

  // RESET
  logic started = 1'b0;  // formal only: the first cycle is in reset
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = started;

  // MANAGEMENT SETTINGS
  window_t   [NumParts-1:0][NumWindows-1:0] windows;
  logic      [NumParts-1:0]                 enable;
  axi_addr_t [NumParts-1:0]                 sq_base;
  axi_addr_t [NumParts-1:0]                 cq_base;
  logic      [NumParts-1:0][           3:0] sq_log2;
  logic      [NumParts-1:0][           3:0] cq_log2;
  logic      [NumParts-1:0][   QUOTA_W-1:0] quota;
  part_cfg_t [NumParts-1:0]                 part_cfg;
  ring_cfg_t [NumParts-1:0]                 ring_cfg;

  always_ff @(posedge clk_i) begin
    windows <= windows;
    enable  <= enable;
    sq_base <= sq_base;
    cq_base <= cq_base;
    sq_log2 <= sq_log2;
    cq_log2 <= cq_log2;
    quota   <= quota;
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p] = '{weight: 8'd1, quota: quota[p]};
      ring_cfg[p] = '{
          enable: enable[p],
          sq_base: sq_base[p],
          sq_log2: sq_log2[p],
          sq_tail: sq_tail_i[p],
          cq_base: cq_base[p],
          cq_log2: cq_log2[p],
          cq_head: cq_head_i[p]
      };
      assume (sq_log2[p] >= 1 && sq_log2[p] <= 2);
      assume (cq_log2[p] >= 1 && cq_log2[p] <= 2);
      assume (quota[p] >= 1 && quota[p] <= 2);
    end
  end

  // DEVICE
  job_ref_t  take;
  logic      fetch_valid;
  part_id_t  fetch_part;
  job_idx_t  fetch_job;
  logic      desc_valid;
  read_cmd_t desc_cmd;
  logic      desc_window_fail;

  srg_qmgr_fetch #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .windows_i         (windows),
      .part_cfg_i        (part_cfg),
      .ring_cfg_i        (ring_cfg),
      .part_reset_i      ('0),
      .ovf_count_i       (ovf_count_i),
      .paused_i          (paused_i),
      .sq_head_i         (sq_head_i),
      .cq_tail_i         (cq_tail_i),
      .inflight_i        (inflight_i),
      .desc_busy_i       (desc_busy_i),
      .free_i            (free_i),
      .take_o            (take),
      .fetch_valid_o     (fetch_valid),
      .fetch_part_o      (fetch_part),
      .fetch_job_o       (fetch_job),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready_i),
      .desc_cmd_o        (desc_cmd),
      .desc_window_fail_o(desc_window_fail)
  );

  // JOB TABLE
  // The occupied count is the number of entries that are not free. The read side grants only a
  // request. A partition's SQ_HEAD moves only at a verdict on one of
  // its jobs, and none of its jobs is before its verdict while it fetches.
  logic      [NumParts-1:0] fetching_q;
  ring_idx_t [NumParts-1:0] sq_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q <= '0;
      sq_head_q  <= '0;
    end else begin
      sq_head_q <= sq_head_i;
      for (int p = 0; p < NumParts; p++)
      fetching_q[p] <= fetch_valid && fetch_part == part_id_t'(p);
    end
  end

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [3:0] taken;
      taken = '0;
      for (int j = 0; j < JOB_SLOTS; j++) taken = taken + 4'(!free_i[p][j]);
      assume (4'(inflight_i[p]) == taken);
    end
    if (desc_ready_i) assume (desc_valid);
    for (int p = 0; p < NumParts; p++) begin
      if (fetching_q[p]) assume (sq_head_i[p] == sq_head_q[p]);
    end
  end

  // PROPERTIES
  logic      hold_q;
  read_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      cmd_q  <= '0;
    end else begin
      hold_q <= desc_valid && !desc_ready_i;
      cmd_q  <= desc_cmd;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (hold_q) begin
        descriptor_request_held : assert (desc_valid && desc_cmd == cmd_q);
      end
      descriptor_request_legal :
      assert (!desc_valid || (desc_cmd.part < NumParts
          && desc_cmd.len == 8'(DESC_WORDS - 1) && desc_cmd.job == fetch_job
          && desc_cmd.part == fetch_part));
      take_legal :
      assert (!take.valid || (take.part < NumParts && !desc_busy_i[take.part[0]]
          && 5'(inflight_i[take.part[0]]) + 5'(ovf_count_i[take.part[0]])
          < 5'(quota[take.part[0]]) && free_i[take.part[0]][take.job]));
      fetch_known : assert (!fetch_valid || fetch_part < NumParts);
    end
  end

endmodule
