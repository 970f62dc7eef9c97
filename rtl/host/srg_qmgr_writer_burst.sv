// Write burst engine of the result writer: command queue, AXI write channels and responses.
module srg_qmgr_writer_burst
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
  import srg_qmgr_writer_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter type cmd_t = srg_qmgr_writer_pkg::writer_cmd_t,
    parameter type out_req_t = srg_pkg::out_req_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i, // the writer is out of reset

    input window_t [CFG.num_partitions-1:0][CFG.num_windows-1:0] windows_i,  // for the burst check
    input logic [CFG.num_partitions-1:0] part_reset_i,

    // COMMANDS
    input  logic push_i,
    input  cmd_t push_cmd_i,
    output logic room_o,

    // RECORD OF THE CURRENT COMMAND
    output writer_idx_t record_idx_o,
    input  cpl_t        record_i,

    // ENTRY UPDATES
    output logic        drop_o,         // queued command of a partition in reset
    output logic        drop_cpl_o,
    output writer_idx_t drop_idx_o,
    output logic        answer_o,       // write response
    output logic        answer_cpl_o,
    output writer_idx_t answer_idx_o,
    output logic        answer_error_o,

    // OUTPUT SLOTS
    output out_req_t   slot_read_o,
    output core_id_t   slot_read_core_o,
    output logic       slot_read_slot_o,
    input  host_word_t slot_read_data_i,

    // AXI WRITE CHANNELS
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i
);

  localparam int unsigned PartW = clog2_min1(CFG.num_partitions);
  localparam int unsigned BDepth = 4;
  localparam int unsigned SkidDepth = 4;

  typedef struct packed {
    logic        cpl;
    writer_idx_t idx;
  } bref_t;

  typedef enum logic [1:0] {
    E_IDLE,
    E_ADDR,
    E_DATA
  } engine_e;

  // COMMAND QUEUE
  cmd_t [1:0] cmd_q;
  logic [1:0] cmd_count_q;
  logic       cmd_pop;

  assign room_o = (cmd_count_q < 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      cmd_count_q <= '0;
    end else begin
      logic [1:0] count;
      count = cmd_count_q;
      if (cmd_pop) begin
        cmd_q[0] <= cmd_q[1];
        count = count - 1'b1;
      end
      if (push_i) begin
        cmd_q[count[0]] <= push_cmd_i;
        count = count + 1'b1;
      end
      cmd_count_q <= count;
    end
  end

  // BURST ENGINE
  engine_e                       engine_q;
  cmd_t                          cur_q;
  bref_t      [      BDepth-1:0] bfifo_q;
  logic       [             2:0] bcount_q;
  logic       [             1:0] bhead_q;
  logic                          aw_valid_q;
  logic       [             8:0] read_beat_q;  // beats fetched for the current burst
  logic       [             8:0] sent_beat_q;  // beats loaded into the W register
  logic                          fetch_q;  // a beat was fetched last cycle
  logic                          fetch_cpl_word_q;
  host_word_t [   SkidDepth-1:0] skid_q;
  logic       [             1:0] skid_head_q;
  logic       [             2:0] skid_count_q;
  logic                          w_valid_q;
  host_word_t                    w_data_q;
  logic       [AXI_DATA_W/8-1:0] w_strb_q;
  logic                          w_last_q;
  logic                          head_dropped;

  cmd_t                          head_cmd;
  logic                          engine_start;
  logic                          engine_drop;
  logic                          aw_fire;
  logic                          w_fire;
  logic                          b_fire;
  logic                          fetch;
  logic                          w_load;
  logic       [             8:0] burst_beats;
  host_word_t                    fetched_word;
  bref_t                         b_head;

  assign head_cmd = cmd_q[0];
  // A queued record of a partition in reset is dropped like its result bursts.
  assign head_dropped = part_reset_i[PartW'(head_cmd.part)];
  assign engine_start = (engine_q == E_IDLE) && (cmd_count_q != '0) && !head_dropped
      && (bcount_q < 3'(BDepth));
  assign engine_drop = (engine_q == E_IDLE) && (cmd_count_q != '0) && head_dropped;
  assign cmd_pop = engine_start || engine_drop;
  assign aw_fire = aw_valid_q && m_axi_awready_i;
  assign w_fire = w_valid_q && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && ready_i;
  assign burst_beats = 9'(cur_q.len) + 9'd1;
  assign b_head = bfifo_q[bhead_q];

  assign fetch = (engine_q == E_DATA) && (read_beat_q < burst_beats)
      && (skid_count_q + 3'(fetch_q) < 3'(SkidDepth));
  assign fetched_word = fetch_cpl_word_q ? record_i[2*HOST_WORD_W-1:HOST_WORD_W]
                                        : (cur_q.cpl ? record_i[HOST_WORD_W-1:0]
                                                     : slot_read_data_i);
  assign w_load = (skid_count_q != '0) && (!w_valid_q || m_axi_wready_i);

  assign slot_read_o = '{valid: fetch && !cur_q.cpl, addr: cur_q.slot_word + 7'(read_beat_q)};
  assign slot_read_core_o = cur_q.core;
  assign slot_read_slot_o = cur_q.slot;
  assign record_idx_o = cur_q.idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= E_IDLE;
      cur_q <= '0;
      aw_valid_q <= 1'b0;
      read_beat_q <= '0;
      sent_beat_q <= '0;
      fetch_q <= 1'b0;
      fetch_cpl_word_q <= 1'b0;
      skid_q <= '0;
      skid_head_q <= '0;
      skid_count_q <= '0;
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
    end else begin
      unique case (engine_q)
        E_IDLE: begin
          if (engine_start) begin
            cur_q <= head_cmd;
            aw_valid_q <= 1'b1;
            read_beat_q <= '0;
            sent_beat_q <= '0;
            engine_q <= E_ADDR;
          end
        end
        E_ADDR: begin
          if (aw_fire) begin
            aw_valid_q <= 1'b0;
            engine_q   <= E_DATA;
          end
        end
        E_DATA: begin
          if (w_fire && w_last_q) engine_q <= E_IDLE;
        end
        default: engine_q <= E_IDLE;
      endcase

      // beat fetch, one cycle to the skid buffer
      fetch_q <= fetch;
      fetch_cpl_word_q <= fetch && cur_q.cpl && (read_beat_q != '0);
      if (fetch) read_beat_q <= read_beat_q + 1'b1;

      begin
        logic [2:0] count;
        count = skid_count_q;
        if (w_load) begin
          skid_head_q <= skid_head_q + 1'b1;
          count = count - 1'b1;
        end
        if (fetch_q) begin
          skid_q[skid_head_q+2'(skid_count_q)] <= fetched_word;
          count = count + 1'b1;
        end
        skid_count_q <= count;
      end

      // A partition reset turns the remaining beats of its burst into empty beats.
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_data_q <= part_reset_i[PartW'(cur_q.part)] ? '0 : skid_q[skid_head_q];
        w_strb_q <= part_reset_i[PartW'(cur_q.part)] ? '0 : '1;
        w_last_q <= (sent_beat_q + 1'b1 == burst_beats);
        sent_beat_q <= sent_beat_q + 1'b1;
      end else if (w_fire) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awaddr_o  = cur_q.addr;
  assign m_axi_awlen_o   = cur_q.len;
  assign m_axi_wvalid_o  = w_valid_q;
  assign m_axi_wdata_o   = w_data_q;
  assign m_axi_wstrb_o   = w_strb_q;
  assign m_axi_wlast_o   = w_last_q;
  assign m_axi_bready_o  = ready_i;

  // WRITE RESPONSES
  // Answered in issue order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bfifo_q  <= '0;
      bcount_q <= '0;
      bhead_q  <= '0;
    end else begin
      logic [2:0] count;
      count = bcount_q;
      if (aw_fire) begin
        bfifo_q[2'(bhead_q+2'(bcount_q))] <= '{cpl: cur_q.cpl, idx: cur_q.idx};
        count = count + 1'b1;
      end
      if (b_fire) begin
        bhead_q <= bhead_q + 1'b1;
        count = count - 1'b1;
      end
      bcount_q <= count;
    end
  end

  assign drop_o = engine_drop;
  assign drop_cpl_o = head_cmd.cpl;
  assign drop_idx_o = head_cmd.idx;
  assign answer_o = b_fire;
  assign answer_cpl_o = b_head.cpl;
  assign answer_idx_o = b_head.idx;
  assign answer_error_o = m_axi_bresp_i != AXI_RESP_OKAY;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  ));

  // every issued burst lies in a write window of its partition and inside one 4 KiB page
  logic      aw_window_ok;
  axi_addr_t aw_last;

  assign aw_last = m_axi_awaddr_o + ((axi_addr_t'(m_axi_awlen_o) + 1'b1) << 3) - 1'b1;

  srg_qmgr_window #(
      .NUM_WINDOWS(CFG.num_windows)
  ) u_check_window (
      .windows_i(windows_i[cur_q.part]),
      .first_i  (m_axi_awaddr_o),
      .last_i   (aw_last),
      .write_i  (1'b1),
      .allowed_o(aw_window_ok)
  );

  a_aw_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> aw_window_ok);

  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> aw_last[AXI_ADDR_W-1:12] == m_axi_awaddr_o[AXI_ADDR_W-1:12]);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> bcount_q != '0);

  a_no_overflow_of_skid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_q |-> skid_count_q < 3'(SkidDepth) || w_load);

  a_cmd_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o);
`endif

endmodule
