// Window and write-order proof on the exactly-once harness, with four windows per partition.
module qmgr_order_formal
  import srg_pkg::*;
  import srg_qmgr_pkg::*;
(
    input logic                           clk_i,
    input logic          [           1:0] resume_i,
    input logic          [           1:0] part_reset_i,
    input logic          [           1:0] ovf_pop_i,
    input ring_idx_t     [           1:0] sq_tail_i,
    input ring_idx_t     [           1:0] cq_head_i,
    input key_lookup_t                    key_lookup_i,
    input logic                           key_zero_ready_i,
    input key_zero_rsp_t                  key_zero_rsp_i,
    input logic                           job_ready_i,
    input logic                           result_valid_i,
    input result_t                        result_i,
    input host_word_t                     slot_read_data_i,
    input logic                           m_axi_awready_i,
    input logic                           m_axi_wready_i,
    input logic                           m_axi_bvalid_i,
    input logic          [           1:0] m_axi_bresp_i,
    input logic                           m_axi_arready_i,
    input logic                           m_axi_rvalid_i,
    input logic          [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic          [AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic          [           1:0] m_axi_rresp_i,
    input logic                           m_axi_rlast_i,
    input host_word_t                     host_word_i,
    input logic          [           1:0] key_quiet_i
);

  qmgr_formal u_harness (
      .clk_i(clk_i),
      .resume_i(resume_i),
      .part_reset_i(part_reset_i),
      .ovf_pop_i(ovf_pop_i),
      .sq_tail_i(sq_tail_i),
      .cq_head_i(cq_head_i),
      .key_lookup_i(key_lookup_i),
      .key_zero_ready_i(key_zero_ready_i),
      .key_zero_rsp_i(key_zero_rsp_i),
      .job_ready_i(job_ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .slot_read_data_i(slot_read_data_i),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .host_word_i(host_word_i),
      .key_quiet_i(key_quiet_i)
  );

  localparam int unsigned NumParts = 2;
  localparam int unsigned NumWindows = 4;

  // PROBES
  logic                                                            rst_ni;
  logic                                                            active;
  window_t                          [NumParts-1:0][NumWindows-1:0] windows;
  job_state_e                       [NumParts-1:0][ JOB_SLOTS-1:0] slot_state;
  logic                                                            arvalid;
  axi_addr_t                                                       araddr;
  logic                             [         7:0]                 arlen;
  logic                                                            awvalid;
  logic                                                            aw_fire;
  axi_addr_t                                                       awaddr;
  logic                             [         7:0]                 awlen;
  logic                             [         5:0]                 aw_count;
  logic                             [         5:0]                 b_count;
  logic                             [         3:0]                 entry_valid;
  part_id_t                         [         3:0]                 entry_part;
  srg_qmgr_writer_pkg::writer_cmd_t [         1:0]                 command;
  logic                             [         1:0]                 command_count;
  logic                             [         1:0]                 engine_state;
  srg_qmgr_writer_pkg::writer_cmd_t                                engine_command;
  logic                                                            fetch_valid;
  part_id_t                                                        fetch_part;
  logic                             [         1:0]                 stage_state;
  part_id_t                                                        stage_part;
  logic                             [         2:0]                 response_count;
  logic                             [         5:0]                 wlast_count;
  logic                                                            wvalid;
  logic                             [         2:0]                 skid_count;
  logic                                                            beat_fetched;
  logic                             [         8:0]                 read_beats;
  logic                             [         8:0]                 sent_beats;
  logic                                                            last_loaded;

  assign rst_ni = u_harness.rst_ni;
  assign active = u_harness.active;
  assign windows = u_harness.windows;
  assign slot_state = u_harness.slot_state;
  assign arvalid = u_harness.arvalid;
  assign araddr = u_harness.araddr;
  assign arlen = u_harness.arlen;
  assign awvalid = u_harness.awvalid;
  assign aw_fire = u_harness.aw_fire;
  assign awaddr = u_harness.awaddr;
  assign awlen = u_harness.awlen;
  assign aw_count = u_harness.aw_count_q;
  assign b_count = u_harness.b_count_q;
  assign entry_valid = u_harness.entry_valid;
  assign entry_part = u_harness.entry_part;
  assign command = u_harness.command;
  assign command_count = u_harness.command_count;
  assign engine_state = u_harness.engine_state;
  assign engine_command = u_harness.engine_command;
  assign fetch_valid = u_harness.dut.u_fetch.fetch_valid_q;
  assign fetch_part = u_harness.dut.u_fetch.fetch_part_q;
  assign stage_state = u_harness.dut.u_stage.state_q;
  assign stage_part = u_harness.dut.u_stage.part_q;
  assign response_count = u_harness.response_count;
  assign wlast_count = u_harness.wlast_count_q;
  assign wvalid = u_harness.wvalid;
  assign skid_count = u_harness.dut.u_writer.u_burst.skid_count_q;
  assign beat_fetched = u_harness.dut.u_writer.u_burst.fetch_q;
  assign read_beats = u_harness.dut.u_writer.u_burst.read_beat_q;
  assign sent_beats = u_harness.dut.u_writer.u_burst.sent_beat_q;
  assign last_loaded = u_harness.dut.u_writer.u_burst.w_last_q;

  function automatic logic inside_window(part_id_t part, axi_addr_t first, logic [7:0] len,
                                         logic write);
    axi_addr_t last;
    logic      allowed;
    last = first + ((axi_addr_t'(len) + 1'b1) << 3) - 1'b1;
    allowed = 1'b0;
    for (int w = 0; w < NumWindows; w++) begin
      if (first >= windows[part[0]][w].base && last <= windows[part[0]][w].limit
          && last >= first
          && (write ? windows[part[0]][w].write : windows[part[0]][w].read)) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  // PROPERTIES
  // The record is the burst that the writer's command marks as one, so a data burst that the
  // host aims at the completion ring is not taken for a record.
  always_comb begin
    if (rst_ni) begin
      ar_in_window : assert (!arvalid || inside_window(part_id_t'(active), araddr, arlen, 1'b0));
      aw_in_window : assert (!awvalid || inside_window(part_id_t'(active), awaddr, awlen, 1'b1));
      record_after_data : assert (!(aw_fire && engine_command.cpl) || b_count == aw_count);
    end
  end

  // INVARIANTS
  // Only the active partition holds jobs, and every queued write command was checked against
  // its windows when it was pushed. At quota one the writer holds one entry, and its record is
  // queued only once every data burst has its response. A burst's data beats go out between its
  // address and its last beat, and its response comes after them.
  for (genvar j = 0; j < JOB_SLOTS; j++) begin : g_slot
    always_comb begin
      if (rst_ni) begin
        idle_partition_free : assert (slot_state[!active][j] == JOB_FREE);
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_entry
    always_comb begin
      if (rst_ni) begin
        entry_on_active : assert (!entry_valid[i] || entry_part[i] == part_id_t'(active));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      fetch_on_active : assert (!fetch_valid || fetch_part == part_id_t'(active));
      stage_on_active : assert (stage_state == 2'd0 || stage_part == part_id_t'(active));
      command_in_window :
      assert ((command_count < 2'd1 || inside_window(
          part_id_t'(active), command[0].addr, command[0].len, 1'b1
      )) && (command_count < 2'd2 || inside_window(
          part_id_t'(active), command[1].addr, command[1].len, 1'b1
      )));
      one_entry : assert ($countones(entry_valid) <= 1);
      beats_in_data_phase :
      assert (engine_state == 2'd2 ? aw_count == wlast_count + 1'b1
                                   : (aw_count == wlast_count && !wvalid && skid_count == '0
                                      && !beat_fetched));
      responses_after_beats : assert (6'(wlast_count - b_count) <= 6'd4);
      record_queued_alone :
      assert ((command_count < 2'd1 || !command[0].cpl
               || (engine_state == 2'd0 && response_count == '0))
              && (command_count < 2'd2 || !command[1].cpl));
      record_address_alone :
      assert (!(engine_state == 2'd1 && engine_command.cpl) || response_count == '0);
      beats_counted :
      assert ((engine_state != 2'd1 || (read_beats == '0 && sent_beats == '0))
              && (engine_state != 2'd2
              || (read_beats <= 9'(engine_command.len) + 9'd1
                  && skid_count <= 3'd4
                  && 10'(read_beats) == 10'(sent_beats) + 10'(skid_count) + 10'(beat_fetched)
                  && (wvalid ? (sent_beats != '0 && last_loaded
                                == (sent_beats == 9'(engine_command.len) + 9'd1))
                             : sent_beats < 9'(engine_command.len) + 9'd1))));
      engine_in_window :
      assert (engine_state == 2'd0 || inside_window(
          part_id_t'(active), engine_command.addr, engine_command.len, 1'b1
      ));
    end
  end

endmodule
