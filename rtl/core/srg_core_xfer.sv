// Transfer engine between the core registers and the ports outside the core.
module srg_core_xfer
  import srg_pkg::*;
  import srg_core_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG,
    parameter int unsigned CORE_ID = 0,
    parameter type xfer_req_t = srg_core_pkg::xfer_req_t,
    parameter type xfer_rsp_t = srg_core_pkg::xfer_rsp_t,
    parameter type stage_req_t = srg_pkg::stage_req_t,
    parameter type stage_rsp_t = srg_pkg::stage_rsp_t,
    parameter type key_req_t = srg_pkg::key_req_t,
    parameter type key_rsp_t = srg_pkg::key_rsp_t,
    parameter type out_addr_t = logic [out_addr_w(CFG)-1:0],
    parameter type ho_addr_t = logic [ho_addr_w(CFG)-1:0]
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,          // zero the data registers, idle only
    input  frame_phase_t                 frame_i,
    // JOB
    input  part_id_t                     part_i,
    input  slot_id_t                     key_slot_i,
    input  stage_addr_t                  stage_base_i,
    // REQUEST
    input  logic                         req_valid_i,
    output logic                         req_ready_o,
    input  xfer_req_t                    req_i,
    output xfer_rsp_t                    rsp_o,
    output xfer_req_t                    active_o,
    // CORE RAM (word index within the target)
    output ram_rd_t                      ram_rd_o,
    input  digit_t                       ram_rdata_i,
    output ram_wr_t                      ram_wr_o,
    // ENTROPY BUFFER (data the cycle after)
    output logic                         entropy_rd_o,
    output logic         [ENTROPY_W-1:0] entropy_index_o,
    input  host_word_t                   entropy_word_i,
    // SHARED PORTS
    output stage_req_t                   stage_req_o,
    input  stage_rsp_t                   stage_rsp_i,
    output key_req_t                     key_req_o,
    input  key_rsp_t                     key_rsp_i,
    // GUARD
    output logic                         out_wr_o,
    output out_addr_t                    out_addr_o,
    output host_word_t                   out_data_o,
    output logic                         ho_wr_o,
    output logic                         ho_rd_o,
    output ho_addr_t                     ho_addr_o,
    output host_word_t                   ho_wdata_o,
    input  host_word_t                   ho_rdata_i
);

  typedef logic [XFER_TICK_W-1:0] tick_t;
  typedef logic [9:0] host_index_t;

  // frame phases one and four cycles ahead of the core's own
  localparam frame_phase_t PHASE_AHEAD_1 = frame_phase_t'((CORE_ID + FRAME_LEN - 1) % FRAME_LEN);
  localparam frame_phase_t PHASE_AHEAD_4 = frame_phase_t'((CORE_ID + FRAME_LEN - 4) % FRAME_LEN);

  // REQUEST
  xfer_req_t op_q;
  logic      busy_q;
  tick_t     tick_q;
  tick_t     last_tick_q;
  logic      accept;
  logic      done;
  logic      frame_in;
  logic      frame_out;
  logic      local_out;
  logic      local_in;
  words_t    host_words;

  assign req_ready_o = !busy_q;
  assign accept = req_valid_i && req_ready_o;
  assign done = busy_q && (tick_q == last_tick_q);
  assign active_o = op_q;
  assign host_words = op_q.m >> 1;

  assign frame_in = op_q.op inside {XFER_STAGE_IN, XFER_KEY_IN};
  assign frame_out = op_q.op == XFER_KEY_OUT;
  assign local_out = op_q.op inside {XFER_OUT, XFER_HO_OUT};
  assign local_in = op_q.op inside {XFER_HO_IN, XFER_ENTROPY_IN};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      op_q        <= '0;
      tick_q      <= '0;
      last_tick_q <= '0;
    end else begin
      if (accept) begin
        busy_q      <= 1'b1;
        op_q        <= req_i;
        tick_q      <= tick_t'(1);
        last_tick_q <= tick_t'(xfer_cycles(req_i.op, int'(req_i.m)) - 1);
      end else if (busy_q) begin
        tick_q <= tick_q + tick_t'(1);
        if (done) begin
          busy_q <= 1'b0;
        end
      end
      if (clear_i) begin
        op_q <= '0;
      end
    end
  end

  // HOST WORD COUNTERS
  // One count of 64-bit words per direction. The staging address wraps at the end of the
  // partition's ring.
  words_t                       issued_q;
  host_index_t                  host_index_q;
  stage_addr_t                  stage_addr_q;
  logic                         issue_frame;  // a frame request goes out next cycle
  logic                         read_pair_q;  // key write-back: low word read this cycle
  logic                         frame_slot_ahead;
  logic        [STAGE_ADDR_W:0] stage_first;

  assign stage_first = {1'b0, stage_base_i} + (STAGE_ADDR_W + 1)'(req_i.offset);
  assign frame_slot_ahead = frame_i == (frame_out ? PHASE_AHEAD_4 : PHASE_AHEAD_1);
  assign issue_frame = busy_q && (frame_in || frame_out) && frame_slot_ahead
      && (issued_q != host_words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      host_index_q <= '0;
      stage_addr_q <= '0;
      read_pair_q  <= 1'b0;
    end else if (accept) begin
      issued_q <= '0;
      host_index_q <= req_i.offset;
      stage_addr_q <= (stage_first >= (STAGE_ADDR_W + 1)'(STAGE_WORDS))
          ? stage_addr_t'(stage_first - (STAGE_ADDR_W + 1)'(STAGE_WORDS))
          : stage_addr_t'(stage_first);
      read_pair_q <= 1'b0;
    end else begin
      read_pair_q <= issue_frame && frame_out;
      if (issue_frame) begin
        issued_q <= issued_q + words_t'(1);
        host_index_q <= host_index_q + host_index_t'(1);
        stage_addr_q <= (stage_addr_q == stage_addr_t'(STAGE_WORDS - 1))
            ? '0 : stage_addr_q + stage_addr_t'(1);
      end
    end
  end

  // STAGING AND KEY REQUESTS
  // Requests are registered so that they are valid exactly on the core's own frame phase.
  stage_req_t stage_req_q;
  key_req_t   key_req_q;
  logic       read_high_q;  // key write-back: high word read this cycle
  logic       load_key_q;  // key write-back: high word returns this cycle
  logic       pair_low_valid_q;
  digit_t     pair_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_req_q <= '0;
      key_req_q <= '0;
      read_high_q <= 1'b0;
      load_key_q <= 1'b0;
      pair_low_valid_q <= 1'b0;
      pair_low_q <= '0;
    end else if (clear_i) begin
      stage_req_q <= '0;
      key_req_q <= '0;
      read_high_q <= 1'b0;
      load_key_q <= 1'b0;
      pair_low_valid_q <= 1'b0;
      pair_low_q <= '0;
    end else begin
      stage_req_q.valid <= 1'b0;
      key_req_q.valid   <= 1'b0;
      read_high_q       <= read_pair_q;
      pair_low_valid_q  <= read_pair_q;
      load_key_q        <= read_high_q;
      if (pair_low_valid_q) begin
        pair_low_q <= ram_rdata_i;
      end

      if (issue_frame && op_q.op == XFER_STAGE_IN) begin
        stage_req_q.valid <= 1'b1;
        stage_req_q.part  <= part_i;
        stage_req_q.addr  <= stage_addr_q;
      end
      if (issue_frame && op_q.op == XFER_KEY_IN) begin
        key_req_q.valid <= 1'b1;
        key_req_q.write <= 1'b0;
        key_req_q.part  <= part_i;
        key_req_q.slot  <= key_slot_i + slot_id_t'(host_index_q >> SLOT_WORD_W);
        key_req_q.word  <= host_index_q[SLOT_WORD_W-1:0];
        key_req_q.wdata <= '0;
      end
      if (issue_frame && frame_out) begin
        key_req_q.part <= part_i;
        key_req_q.slot <= key_slot_i + slot_id_t'(host_index_q >> SLOT_WORD_W);
        key_req_q.word <= host_index_q[SLOT_WORD_W-1:0];
      end
      if (load_key_q) begin
        key_req_q.valid <= 1'b1;
        key_req_q.write <= 1'b1;
        key_req_q.wdata <= {ram_rdata_i, pair_low_q};
      end
    end
  end

  assign stage_req_o = stage_req_q;
  assign key_req_o   = key_req_q;

  // INBOUND FRAME DATA
  // Read data returns at most FRAME_LEN cycles after the request. It is written to the RAM
  // at a fixed distance from the request so that the RAM port use never follows the latency.
  localparam int unsigned IN_DELAY = FRAME_LEN + 1;

  logic       [IN_DELAY-1:0] in_delay_q;
  host_word_t                hold_q;
  digit_t                    high_q;
  logic                      write_high_q;
  words_t                    in_word_q;
  logic                      error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_delay_q   <= '0;
      write_high_q <= 1'b0;
      in_word_q    <= '0;
      error_q      <= 1'b0;
    end else begin
      in_delay_q <= {
        in_delay_q[IN_DELAY-2:0], stage_req_q.valid || (key_req_q.valid && !key_req_q.write)
      };
      write_high_q <= in_delay_q[IN_DELAY-1];
      if (accept) begin
        in_word_q <= '0;
        error_q   <= 1'b0;
      end else begin
        if (in_delay_q[IN_DELAY-1] || write_high_q) begin
          in_word_q <= in_word_q + words_t'(1);
        end
        if (busy_q && key_rsp_i.valid && key_rsp_i.error) begin
          error_q <= 1'b1;
        end
      end
    end
  end

  // LOCAL TRANSFERS
  // Outbound: RAM word tick - 1 is read at each tick from 1 to m, and a 64-bit word leaves
  // after its high half returns. Inbound: source word k is read at tick 2k + 1 and its
  // halves are written at ticks 2k + 3 and 2k + 4.
  logic local_read;
  logic local_data;
  logic data_low;
  logic local_write;
  words_t local_word;
  logic source_rd;
  logic out_wr_q;
  logic ho_wr_q;
  out_addr_t out_addr_q;
  host_word_t out_data_q;
  digit_t low_q;

  assign local_read = busy_q && local_out && (tick_q >= tick_t'(1)) && (tick_q <= tick_t'(op_q.m));
  assign local_data = busy_q && local_out && (tick_q >= tick_t'(2))
      && (tick_q <= tick_t'(op_q.m) + tick_t'(1));
  assign data_low = !tick_q[0];
  assign source_rd = busy_q && local_in && tick_q[0] && (tick_q < tick_t'(op_q.m));
  assign local_write = busy_q && local_in && (tick_q >= tick_t'(3))
      && (tick_q <= tick_t'(op_q.m) + tick_t'(2));
  assign local_word = words_t'(tick_q - tick_t'(3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q   <= 1'b0;
      ho_wr_q    <= 1'b0;
      out_addr_q <= '0;
    end else begin
      out_wr_q <= 1'b0;
      ho_wr_q  <= 1'b0;
      if (local_data && !data_low) begin
        out_wr_q   <= op_q.op == XFER_OUT;
        ho_wr_q    <= op_q.op == XFER_HO_OUT;
        out_addr_q <= out_addr_t'(op_q.offset) + out_addr_t'((tick_q - tick_t'(3)) >> 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      low_q      <= '0;
      out_data_q <= '0;
      hold_q     <= '0;
      high_q     <= '0;
    end else begin
      if (local_data && data_low) begin
        low_q <= ram_rdata_i;
      end
      if (local_data && !data_low) begin
        out_data_q <= {ram_rdata_i, low_q};
      end
      if (busy_q && local_in && (tick_q >= tick_t'(2)) && (tick_q <= tick_t'(op_q.m)) && !tick_q[0]) begin
        hold_q <= (op_q.op == XFER_HO_IN) ? ho_rdata_i : entropy_word_i;
      end else if (busy_q && op_q.op == XFER_STAGE_IN && stage_rsp_i.valid) begin
        hold_q <= stage_rsp_i.rdata;
      end else if (busy_q && op_q.op == XFER_KEY_IN && key_rsp_i.valid) begin
        hold_q <= key_rsp_i.rdata;
      end
      if (in_delay_q[IN_DELAY-1]) begin
        high_q <= hold_q[2*DIGIT_W-1:DIGIT_W];
      end
    end
  end

  // source index and the outbound word addresses
  localparam int unsigned SourceW = (ho_addr_w(CFG) > ENTROPY_W) ? ho_addr_w(CFG) : ENTROPY_W;

  logic [SourceW-1:0] source_word;

  assign source_word = SourceW'(tick_q >> 1);

  assign entropy_rd_o = source_rd && (op_q.op == XFER_ENTROPY_IN);
  assign entropy_index_o = ENTROPY_W'(op_q.offset) + ENTROPY_W'(source_word);
  assign ho_rd_o = source_rd && (op_q.op == XFER_HO_IN);
  assign ho_wr_o = ho_wr_q;
  assign ho_addr_o = ho_wr_q ? ho_addr_t'(out_addr_q)
      : ho_addr_t'(op_q.offset) + ho_addr_t'(source_word);
  assign ho_wdata_o = out_data_q;
  assign out_wr_o = out_wr_q;
  assign out_addr_o = out_addr_q;
  assign out_data_o = out_data_q;

  // CORE RAM PORTS
  always_comb begin
    ram_rd_o = '0;
    ram_wr_o = '0;
    if (local_read) begin
      ram_rd_o.en   = 1'b1;
      ram_rd_o.addr = ram_addr_t'(tick_q - tick_t'(1));
    end
    if (read_pair_q || read_high_q) begin
      ram_rd_o.en   = 1'b1;
      ram_rd_o.addr = ram_addr_t'({issued_q - words_t'(1), read_high_q});
    end
    if (local_write) begin
      ram_wr_o.en   = 1'b1;
      ram_wr_o.addr = ram_addr_t'(local_word);
      ram_wr_o.data = local_word[0] ? hold_q[2*DIGIT_W-1:DIGIT_W] : hold_q[DIGIT_W-1:0];
    end
    if (in_delay_q[IN_DELAY-1]) begin
      ram_wr_o.en   = 1'b1;
      ram_wr_o.addr = ram_addr_t'(in_word_q);
      ram_wr_o.data = hold_q[DIGIT_W-1:0];
    end
    if (write_high_q) begin
      ram_wr_o.en   = 1'b1;
      ram_wr_o.addr = ram_addr_t'(in_word_q);
      ram_wr_o.data = high_q;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.done = done;
    rsp_o.error = done && error_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_req_o.valid || key_req_o.valid |-> frame_i == frame_phase_t'(CORE_ID));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.m != '0 && !req_i.m[0] && int'(req_i.m) <= max_words(
      CFG
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.op == XFER_STAGE_IN |-> int'(req_i.offset) < STAGE_WORDS);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.op == XFER_ENTROPY_IN
      |-> int'(req_i.offset) + (int'(req_i.m) >> 1) <= ENTROPY_WORDS);

  // the last frame word is written by the done cycle at the latest
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && (frame_in || frame_out) |-> issued_q == host_words && !(|in_delay_q)
      && !read_high_q && !load_key_q && !key_req_q.valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && frame_in |-> in_word_q + words_t'(write_high_q) == op_q.m);

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_q);
`endif

endmodule
