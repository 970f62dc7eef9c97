// AXI read side of the queue manager: request arbitration, read IDs and data routing.
module srg_qmgr_read
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input window_t [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,
    input logic    [CFG.num_partitions-1:0]                      part_reset_i,

    // REQUESTS
    input  logic      desc_valid_i,
    output logic      desc_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // A descriptor read has no staging address.
    input  read_cmd_t desc_cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      opnd_valid_i,
    output logic      opnd_ready_o,
    input  read_cmd_t opnd_cmd_i,

    // ROUTED DATA
    output read_beat_t                          beat_o,
    output read_done_t                          done_o,
    output logic       [CFG.num_partitions-1:0] part_busy_o,

    // AXI READ CHANNELS
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i
);

  localparam int unsigned PartW = clog2_min1(CFG.num_partitions);

  typedef struct packed {
    logic            valid;
    logic            desc;
    part_id_t        part;
    job_idx_t        job;
    stage_ram_addr_t stage_addr;
    logic [2:0]      word;
    logic            error;
  } tracker_t;

  tracker_t  [READ_IDS-1:0] tracker_q;

  logic                     ar_valid_q;
  axi_id_t                  ar_id_q;
  axi_addr_t                ar_addr_q;
  logic      [         7:0] ar_len_q;
  logic                     prefer_desc_q;
  logic                     ready_q;

  // ID ALLOCATION
  logic                     opnd_id_free;
  axi_id_t                  opnd_id;

  always_comb begin
    opnd_id_free = 1'b0;
    opnd_id = axi_id_t'(OPND_ID_BASE);
    for (int i = READ_IDS - 1; i >= OPND_ID_BASE; i--) begin
      if (!tracker_q[i].valid) begin
        opnd_id_free = 1'b1;
        opnd_id = axi_id_t'(i);
      end
    end
  end

  // ARBITRATION
  logic ar_load;
  logic grant_desc;
  logic grant_opnd;

  assign ar_load = ready_q && (!ar_valid_q || m_axi_arready_i);
  assign grant_desc = ar_load && desc_valid_i && (prefer_desc_q || !(opnd_valid_i && opnd_id_free));
  assign grant_opnd = ar_load && opnd_valid_i && opnd_id_free && !grant_desc;
  assign desc_ready_o = grant_desc;
  assign opnd_ready_o = grant_opnd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      prefer_desc_q <= 1'b1;
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (ar_load) begin
        ar_valid_q <= grant_desc || grant_opnd;
        if (grant_desc) begin
          ar_id_q <= axi_id_t'(desc_cmd_i.part);
          ar_addr_q <= desc_cmd_i.addr;
          ar_len_q <= desc_cmd_i.len;
          prefer_desc_q <= 1'b0;
        end else if (grant_opnd) begin
          ar_id_q <= opnd_id;
          ar_addr_q <= opnd_cmd_i.addr;
          ar_len_q <= opnd_cmd_i.len;
          prefer_desc_q <= 1'b1;
        end
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_rready_o = ready_q;

  // READ DATA
  logic     r_fire;
  tracker_t r_entry;
  logic     r_error;

  assign r_fire  = m_axi_rvalid_i && ready_q;
  assign r_entry = tracker_q[m_axi_rid_i];
  assign r_error = (m_axi_rresp_i != AXI_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_q <= '0;
      beat_o <= '0;
      done_o <= '0;
    end else begin
      beat_o.valid <= 1'b0;
      done_o.valid <= 1'b0;

      if (grant_desc) begin
        tracker_q[desc_cmd_i.part] <= '{
            valid: 1'b1,
            desc: 1'b1,
            part: desc_cmd_i.part,
            job: desc_cmd_i.job,
            stage_addr: '0,
            word: '0,
            error: 1'b0
        };
      end
      if (grant_opnd) begin
        tracker_q[opnd_id] <= '{
            valid: 1'b1,
            desc: 1'b0,
            part: opnd_cmd_i.part,
            job: opnd_cmd_i.job,
            stage_addr: opnd_cmd_i.stage_addr,
            word: '0,
            error: 1'b0
        };
      end

      // Beats after an error and beats of a partition in reset are dropped.
      if (r_fire) begin
        tracker_q[m_axi_rid_i].stage_addr <= r_entry.stage_addr + 1'b1;
        tracker_q[m_axi_rid_i].word <= r_entry.word + 1'b1;
        tracker_q[m_axi_rid_i].error <= r_entry.error || r_error;
        if (m_axi_rlast_i) begin
          tracker_q[m_axi_rid_i].valid <= 1'b0;
        end
        beat_o <= '{
            valid: !r_error && !r_entry.error && !part_reset_i[PartW'(r_entry.part)],
            desc: r_entry.desc,
            part: r_entry.part,
            word: r_entry.word,
            stage_addr: r_entry.stage_addr,
            data: m_axi_rdata_i
        };
        done_o <= '{
            valid: m_axi_rlast_i && !part_reset_i[PartW'(r_entry.part)],
            desc: r_entry.desc,
            part: r_entry.part,
            job: r_entry.job,
            error: r_error || r_entry.error
        };
      end
    end
  end

  // PARTITION ACTIVITY
  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < READ_IDS; i++) begin
      if (tracker_q[i].valid) begin
        part_busy_o[PartW'(tracker_q[i].part)] = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [4:0] outstanding;

  always_comb begin
    outstanding = '0;
    for (int i = 0; i < READ_IDS; i++) begin
      outstanding = outstanding + 5'(tracker_q[i].valid);
    end
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ));

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= 5'(READ_IDS));

  a_desc_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_desc |-> !tracker_q[desc_cmd_i.part].valid);

  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> r_entry.valid);

  a_desc_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && r_entry.desc |-> m_axi_rlast_i == (r_entry.word == 3'(DESC_WORDS - 1)));

  // every issued burst lies in a read window of its partition and inside one 4 KiB page
  logic      ar_window_ok;
  axi_addr_t ar_last;

  assign ar_last = m_axi_araddr_o + ((axi_addr_t'(m_axi_arlen_o) + 1'b1) << 3) - 1'b1;

  srg_qmgr_window #(
      .NUM_WINDOWS(CFG.num_windows)
  ) u_check_window (
      .windows_i(windows_i[tracker_q[m_axi_arid_o].part]),
      .first_i  (m_axi_araddr_o),
      .last_i   (ar_last),
      .write_i  (1'b0),
      .allowed_o(ar_window_ok)
  );

  a_ar_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> ar_window_ok);

  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> ar_last[AXI_ADDR_W-1:12] == m_axi_araddr_o[AXI_ADDR_W-1:12]);

  a_no_request_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(grant_desc && part_reset_i[PartW'(desc_cmd_i.part)])
        && !(grant_opnd && part_reset_i[PartW'(opnd_cmd_i.part)]));
`endif

endmodule
