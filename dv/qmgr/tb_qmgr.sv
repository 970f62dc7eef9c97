// Queue manager testbench: AXI4 memory, host rings and stub neighbours.
module tb_qmgr
  import srg_pkg::*;
#(
    parameter srg_cfg_t CFG = SRG_DEFAULT_CFG
);

  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned NC = CFG.num_cores;
  // partitions the scenarios use, folded onto the build's partitions
  localparam int PARTS = (NP < 4) ? NP : 4;
  localparam int PA = 0;
  localparam int PB = 1 % PARTS;
  localparam int PC = 2 % PARTS;
  localparam int PD = 3 % PARTS;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STAGE_LATENCY = 2;
  localparam int unsigned FETCH_LATENCY = 2;
  localparam int unsigned RING_LOG2 = 5;
  localparam int unsigned KEY_SLOTS_PER_PART = 32;
  localparam int unsigned RSA512_RECORD = 14;
  // ECC records of each partition, at these slot offsets from its first slot
  localparam int unsigned P256_OFFSET = 8;
  localparam int unsigned P384_OFFSET = 12;
  localparam int unsigned P521_OFFSET = 16;
  localparam int unsigned X25519_OFFSET = 24;

  // MEMORY MAP
  // Partition p owns 1 MiB from (p + 1) << 28. Inside it: submission ring at 0, completion ring
  // at 0x1000, operands from 0x10000, results from 0x80000, a read-error page at 0xF0000 and a
  // write-error page at 0xF1000. 0x200000 lies outside every window.
  localparam logic [39:0] SQ_OFFSET = 40'h0_0000;
  localparam logic [39:0] CQ_OFFSET = 40'h0_1000;
  localparam logic [39:0] OPND_OFFSET = 40'h1_0000;
  localparam logic [39:0] RESULT_OFFSET = 40'h8_0000;
  localparam logic [39:0] READ_ERROR_PAGE = 40'hF_0000;
  localparam logic [39:0] WRITE_ERROR_PAGE = 40'hF_1000;
  localparam logic [39:0] OUTSIDE = 40'h20_0000;
  localparam logic [39:0] WINDOW_SIZE = 40'h10_0000;

  function automatic logic [39:0] region(int p);
    return 40'(p + 1) << 28;
  endfunction

  function automatic int owner_of(logic [39:0] addr);
    return int'(addr >> 28) - 1;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int errors = 0;
  int unsigned cycle = 0;
  bit debug = 1'b0;

  initial debug = $test$plusargs("debug");

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("qmgr: watchdog after %0d cycles", cycle);
      $fatal(1, "qmgr: FAIL");
    end
  end

  task automatic fail(string message);
    errors++;
    $display("qmgr: ERROR at cycle %0d: %s", cycle, message);
  endtask

  // DUT PORTS
  window_t         [NP-1:0][CFG.num_windows-1:0] windows;
  part_cfg_t       [NP-1:0]                      part_cfg;
  ring_cfg_t       [NP-1:0]                      ring_cfg;
  logic            [NP-1:0]                      resume;
  logic            [NP-1:0]                      part_reset;
  logic            [NP-1:0][        QUOTA_W-1:0] ovf_count;
  ring_state_t     [NP-1:0]                      ring_state;
  ring_event_t     [NP-1:0]                      ring_event;
  logic                                          ovf_push_valid;
  logic                                          ovf_push_ready;
  ovf_push_t                                     ovf_push;
  logic            [NP-1:0]                      part_idle;
  logic            [NP-1:0][        QUOTA_W-1:0] part_inflight;
  key_lookup_req_t                               key_lookup_req;
  key_lookup_t                                   key_lookup;
  key_lookup_t                                   key_answer;  // the key store answers two cycles late
  key_use_t                                      key_release;
  key_use_t                                      key_done;
  logic            [CFG.num_key_slots-1:0]       key_quiet;
  key_install_t                                  key_install;
  key_zero_req_t                                 key_zero_req;
  logic                                          key_zero_ready;
  key_zero_rsp_t                                 key_zero_rsp;
  logic                                          job_valid;
  logic                                          job_ready;
  job_t                                          job;
  frame_phase_t                                  frame_phase;
  stage_req_t      [NC-1:0]                      stage_req;
  stage_rsp_t      [NC-1:0]                      stage_rsp;
  logic                                          result_valid;
  logic                                          result_ready;
  result_t                                       result;
  out_req_t                                      slot_read;
  core_id_t                                      slot_read_core;
  logic                                          slot_read_slot;
  host_word_t                                    slot_read_data;
  logic                                          slot_release_valid;
  core_id_t                                      slot_release_core;
  logic                                          slot_release_slot;

  logic                                          awvalid;
  logic                                          awready;
  logic            [   3:0]                      awid;
  logic            [  39:0]                      awaddr;
  logic            [   7:0]                      awlen;
  logic            [   2:0]                      awsize;
  logic            [   1:0]                      awburst;
  logic            [   3:0]                      awcache;
  logic            [   2:0]                      awprot;
  logic                                          wvalid;
  logic                                          wready;
  logic            [  63:0]                      wdata;
  logic            [   7:0]                      wstrb;
  logic                                          wlast;
  logic                                          bvalid;
  logic                                          bready;
  logic            [   3:0]                      bid;
  logic            [   1:0]                      bresp;
  logic                                          arvalid;
  logic                                          arready;
  logic            [   3:0]                      arid;
  logic            [  39:0]                      araddr;
  logic            [   7:0]                      arlen;
  logic            [   2:0]                      arsize;
  logic            [   1:0]                      arburst;
  logic            [   3:0]                      arcache;
  logic            [   2:0]                      arprot;
  logic                                          rvalid;
  logic                                          rready;
  logic            [   3:0]                      rid;
  logic            [  63:0]                      rdata;
  logic            [   1:0]                      rresp;
  logic                                          rlast;

  srg_qmgr #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .windows_i           (windows),
      .part_cfg_i          (part_cfg),
      .ring_cfg_i          (ring_cfg),
      .resume_i            (resume),
      .part_reset_i        (part_reset),
      .ovf_count_i         (ovf_count),
      .ring_state_o        (ring_state),
      .ring_event_o        (ring_event),
      .ovf_push_valid_o    (ovf_push_valid),
      .ovf_push_ready_i    (ovf_push_ready),
      .ovf_push_o          (ovf_push),
      .part_idle_o         (part_idle),
      .part_inflight_o     (part_inflight),
      .key_lookup_o        (key_lookup_req),
      .key_lookup_i        (key_lookup),
      .key_release_o       (key_release),
      .key_done_o          (key_done),
      .key_quiet_i         (key_quiet),
      .key_install_o       (key_install),
      .key_zero_req_o      (key_zero_req),
      .key_zero_ready_i    (key_zero_ready),
      .key_zero_rsp_i      (key_zero_rsp),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .frame_phase_i       (frame_phase),
      .stage_req_i         (stage_req),
      .stage_rsp_o         (stage_rsp),
      .stage_shared_req_i  (stage_req_t'(0)),
      .stage_shared_rsp_o  (),
      .stage_release_i     (stage_release_t'(0)),
      .result_valid_i      (result_valid),
      .result_ready_o      (result_ready),
      .result_i            (result),
      .slot_read_o         (slot_read),
      .slot_read_core_o    (slot_read_core),
      .slot_read_slot_o    (slot_read_slot),
      .slot_read_data_i    (slot_read_data),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_core_o (slot_release_core),
      .slot_release_slot_o (slot_release_slot),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (awready),
      .m_axi_awid_o        (awid),
      .m_axi_awaddr_o      (awaddr),
      .m_axi_awlen_o       (awlen),
      .m_axi_awsize_o      (awsize),
      .m_axi_awburst_o     (awburst),
      .m_axi_awcache_o     (awcache),
      .m_axi_awprot_o      (awprot),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (wready),
      .m_axi_wdata_o       (wdata),
      .m_axi_wstrb_o       (wstrb),
      .m_axi_wlast_o       (wlast),
      .m_axi_bvalid_i      (bvalid),
      .m_axi_bready_o      (bready),
      .m_axi_bid_i         (bid),
      .m_axi_bresp_i       (bresp),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready),
      .m_axi_rid_i         (rid),
      .m_axi_rdata_i       (rdata),
      .m_axi_rresp_i       (rresp),
      .m_axi_rlast_i       (rlast)
  );

  // WINDOW RULE
  // The window proof's environment: one partition's ring enabled, every quota one, and windows
  // and ring settings held. Its invariants are checked while a scenario below keeps that rule.
  logic     window_rule = 1'b0;
  part_id_t window_part = '0;

  srg_qmgr_window_props #(
      .CFG(CFG)
  ) u_window_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rule_i         (window_rule),
      .active_i       (window_part),
      .windows_i      (windows),
      .part_cfg_i     (part_cfg),
      .ring_cfg_i     (ring_cfg),
      .state_q        (dut.state_q),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .fetch_valid    (dut.u_fetch.fetch_valid_q),
      .fetch_part     (dut.u_fetch.fetch_part_q),
      .stage_state    (dut.u_stage.state_q),
      .stage_part     (dut.u_stage.part_q),
      .entry_valid    ({
        dut.u_writer.entry_q[3].valid,
        dut.u_writer.entry_q[2].valid,
        dut.u_writer.entry_q[1].valid,
        dut.u_writer.entry_q[0].valid
      }),
      .entry_part     ({
        dut.u_writer.entry_q[3].part,
        dut.u_writer.entry_q[2].part,
        dut.u_writer.entry_q[1].part,
        dut.u_writer.entry_q[0].part
      }),
      .command        (dut.u_writer.u_burst.cmd_q),
      .command_count  (dut.u_writer.u_burst.cmd_count_q),
      .engine_state   (dut.u_writer.u_burst.engine_q),
      .engine_command (dut.u_writer.u_burst.cur_q),
      .response_count (dut.u_writer.u_burst.bcount_q)
  );

  // FRAME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_phase <= '0;
    else frame_phase <= (frame_phase == 3'(FRAME_LEN - 1)) ? '0 : frame_phase + 1'b1;
  end

  // HOST MEMORY
  logic [63:0] memory          [logic [36:0]];
  bit          read_error_once [logic [39:0]];  // word addresses whose next read fails
  bit          write_error_once[logic [39:0]];  // word addresses whose next write fails

  function automatic logic [63:0] mem_read(logic [39:0] addr);
    if (memory.exists(addr[39:3])) return memory[addr[39:3]];
    return {24'hDEAD00, addr};
  endfunction

  task automatic mem_write(logic [39:0] addr, logic [63:0] data);
    memory[addr[39:3]] = data;
  endtask

  function automatic bit in_page(logic [39:0] addr, logic [39:0] page);
    return (addr[27:12] == page[27:12]);
  endfunction

  // AXI4 MEMORY MODEL
  // Random ready, random latency, bursts of different IDs interleaved, errors by address.
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
    int          sent;
    int unsigned due;
  } read_burst_t;

  typedef struct {
    logic [39:0] addr;
    int          beats;
    int          got;
    bit          error;
  } write_burst_t;

  typedef struct {
    int unsigned due;
    logic [1:0]  resp;
    logic [39:0] addr;
  } bresp_t;

  read_burst_t  reads                     [$];
  write_burst_t writes                    [$];
  bresp_t       bqueue                    [$];
  int           outstanding_reads = 0;
  int           max_outstanding_reads = 0;
  bit           hold_wready = 1'b0;
  int           ready_percent = 70;
  logic  [39:0] watch_base = '1;  // write bursts counted in this range
  logic  [39:0] watch_limit = '0;
  int           watch_bursts = 0;

  // owner partition's windows, checked at every address handshake
  task automatic check_burst(string kind, logic [39:0] addr, logic [7:0] len, bit write);
    logic [39:0] last;
    int p;
    bit ok;
    last = addr + ((40'(len) + 1) << 3) - 1;
    if (addr[39:12] != last[39:12]) fail($sformatf("%s burst at %h crosses 4 KiB", kind, addr));
    if (len > 8'd15) fail($sformatf("%s burst at %h of %0d beats", kind, addr, int'(len) + 1));
    p  = owner_of(addr);
    ok = 1'b0;
    if (p >= 0 && p < NP) begin
      for (int w = 0; w < CFG.num_windows; w++) begin
        if ((write ? windows[p][w].write : windows[p][w].read) && addr >= windows[p][w].base
            && last <= windows[p][w].limit)
          ok = 1'b1;
      end
    end
    if (!ok) fail($sformatf("%s burst at %h outside the windows", kind, addr));
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      reads.delete();
      writes.delete();
      bqueue.delete();
      outstanding_reads = 0;
    end else begin
      if (debug) begin
        if (arvalid && arready) $display("%0d AR %0d %h %0d", cycle, arid, araddr, arlen);
        if (rvalid && rready) $display("%0d R %0d last %0d", cycle, rid, rlast);
        if (awvalid && awready) $display("%0d AW %h %0d", cycle, awaddr, awlen);
        if (wvalid && wready) $display("%0d W %h %h %0d", cycle, wdata, wstrb, wlast);
        if (bvalid && bready) $display("%0d B %0d", cycle, bresp);
      end

      // address channels
      if (arvalid && arready) begin
        check_burst("read", araddr, arlen, 1'b0);
        check_operand_read(araddr, arlen);
        if (arsize != 3'd3 || arburst != 2'b01) fail("read burst not INCR of 8 bytes");
        foreach (reads[i]) if (reads[i].id == arid) fail("read ID reused while outstanding");
        reads.push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1, sent: 0,
                        due: cycle + 2 + ($urandom % 24)});
        outstanding_reads++;
        if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
        if (outstanding_reads > 16) fail("more than 16 reads outstanding");
      end
      if (awvalid && awready) begin
        check_burst("write", awaddr, awlen, 1'b1);
        if (awsize != 3'd3 || awburst != 2'b01) fail("write burst not INCR of 8 bytes");
        writes.push_back('{addr: awaddr, beats: int'(awlen) + 1, got: 0, error: 1'b0});
        note_write_burst(awaddr, awlen);
        if (awaddr >= watch_base && awaddr <= watch_limit) watch_bursts++;
      end
      arready <= ($urandom % 100) < ready_percent;
      awready <= ($urandom % 100) < ready_percent;

      // write data
      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          fail("write data before its address");
        end else begin
          logic [39:0] addr;
          addr = writes[0].addr + 40'(writes[0].got * 8);
          note_write_beat(addr, wdata, wstrb);
          if (wstrb != '0) begin
            logic [63:0] old;
            old = mem_read(addr);
            for (int b = 0; b < 8; b++) if (wstrb[b]) old[8*b+:8] = wdata[8*b+:8];
            mem_write(addr, old);
          end
          if (in_page(addr, WRITE_ERROR_PAGE) || write_error_once.exists(addr)) begin
            writes[0].error = 1'b1;
            write_error_once.delete(addr);
          end
          writes[0].got++;
          if (wlast != (writes[0].got == writes[0].beats)) fail("WLAST misplaced");
          if (writes[0].got == writes[0].beats) begin
            bqueue.push_back('{due: cycle + 1 + ($urandom % 16),
                             resp: writes[0].error ? 2'b10 : 2'b00, addr: writes[0].addr});
            void'(writes.pop_front());
          end
        end
      end
      wready <= !hold_wready && (($urandom % 100) < ready_percent);

      // write responses, in order
      if (bvalid && bready) begin
        note_write_response(bqueue[0].addr, bresp);
        void'(bqueue.pop_front());
        bvalid <= 1'b0;
      end else if (!bvalid && bqueue.size() > 0 && bqueue[0].due <= cycle) begin
        bvalid <= 1'b1;
        bid <= '0;
        bresp <= bqueue[0].resp;
      end

      // read data, a random burst that is due each beat
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].id == rid) begin
            reads[i].sent++;
            if (reads[i].sent == reads[i].beats) begin
              reads.delete(i);
              outstanding_reads--;
            end
            break;
          end
        end
      end else if (!rvalid && reads.size() > 0 && ($urandom % 100) < 80) begin
        int candidates[$];
        candidates.delete();
        foreach (reads[i]) if (reads[i].due <= cycle) candidates.push_back(i);
        if (candidates.size() > 0) begin
          int i;
          logic [39:0] addr;
          i = candidates[$urandom%candidates.size()];
          addr = reads[i].addr + 40'(reads[i].sent * 8);
          rvalid <= 1'b1;
          rid <= reads[i].id;
          rdata <= mem_read(addr);
          rlast <= (reads[i].sent + 1 == reads[i].beats);
          rresp <= 2'b00;
          if (in_page(addr, READ_ERROR_PAGE) || read_error_once.exists(addr)) begin
            rresp <= 2'b10;
            read_error_once.delete(addr);
          end
        end
      end
    end
  end

  // RESULT WRITE TRACKING
  // Result words map to the tag of their job, so a completion record can be checked against
  // the write responses of its own data.
  int unsigned result_owner[logic [36:0]];
  int data_pending[int unsigned];
  int unsigned write_owner[$];  // tag of each write burst in flight, 0 for others
  int reset_part = -1;  // partition under reset
  int unsigned reset_cycle = 0;
  int unsigned reset_zero_offers = 0;  // zeroizations of the reset partition asked of the key store

  always @(posedge clk) begin
    if (reset_part >= 0 && cycle > reset_cycle + 1 && key_zero_req.valid
        && int'(key_zero_req.part) == reset_part) begin
      reset_zero_offers++;
    end
  end
  int reset_beats_nonzero = 0;

  task automatic note_write_burst(logic [39:0] addr, logic [7:0] len);
    int unsigned tag;
    tag = result_owner.exists(addr[39:3]) ? result_owner[addr[39:3]] : 0;
    write_owner.push_back(tag);
    if (tag != 0) begin
      if (!data_pending.exists(tag)) data_pending[tag] = 0;
      data_pending[tag]++;
    end
  endtask

  task automatic note_write_beat(logic [39:0] addr, logic [63:0] data, logic [7:0] strb);
    int p;
    p = owner_of(addr);
    // a completion record, first word
    if (addr >= region(
            p
        ) + CQ_OFFSET && addr < region(
            p
        ) + CQ_OFFSET + 40'h1000 && addr[3] == 1'b0 && strb != '0) begin
      int unsigned tag;
      tag = data[31:0];
      if (data_pending.exists(tag) && data_pending[tag] != 0) begin
        fail($sformatf("record of tag %h written before its data responses", tag));
      end
    end
    if (p == reset_part && cycle > reset_cycle + 2 && strb != '0) reset_beats_nonzero++;
  endtask

  task automatic note_write_response(logic [39:0] addr, logic [1:0] resp);
    int unsigned tag;
    tag = write_owner.pop_front();
    if (tag != 0) data_pending[tag]--;
  endtask

  // RING REGISTERS
  bit               ring_enable [NP];
  logic      [39:0] sq_base     [NP];
  ring_idx_t        doorbell    [NP];
  ring_idx_t        host_cq_head[NP];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      ring_cfg[p] = '{
          enable: ring_enable[p],
          sq_base: sq_base[p],
          sq_log2: 4'(RING_LOG2),
          sq_tail: doorbell[p],
          cq_base: region(p) + CQ_OFFSET,
          cq_log2: 4'(RING_LOG2),
          cq_head: host_cq_head[p]
      };
    end
  end

  // JOBS
  typedef enum {
    K_OK,
    K_BAD_OPCODE,
    K_BAD_FIELD,
    K_BAD_SIZE,
    K_KEY_SLOT,
    K_WINDOW,
    K_READ_ERROR,
    K_WRITE_ERROR,
    K_DST0_WINDOW,      // result buffer outside the windows
    K_DESC_READ_ERROR,
    K_WRONG_CURVE,      // a curve the operation does not take
    K_WRONG_RECORD,     // an owned record of another type
    K_DST1_WINDOW,      // second result buffer outside the windows
    K_DST1_ALIGN,
    K_IMPORT_RANGE,     // an import whose last slot belongs to another partition
    K_CORE_FAIL,        // the core ends the job with a status other than OK
    K_KEY_STATE         // a user of a record that a writer holds
  } kind_e;

  typedef struct {
    int          part;
    int unsigned tag;
    opcode_e     opcode;
    int          size;
    int          exp_bits;
    status_e     status;
    logic [39:0] src[3];
    int          words[3];
    logic [39:0] dst;
    int          dst_words;
    logic [39:0] dst1;
    int          dst1_words;
    curve_e      curve;
    status_e     core_status;  // what the core stub reports
    logic [7:0]  result;
    logic [47:0] charged;
    bit          done;
    bit          lost;         // partition reset, no record expected
  } job_info_t;

  job_info_t          jobs         [int unsigned];
  logic        [39:0] next_opnd    [NP];
  logic        [39:0] next_result  [NP];
  int                 sq_tail      [NP];
  int                 cq_head      [NP];
  int                 submitted    [NP];
  int                 blank_records[NP]           [status_e];  // records expected with tag 0
  int                 seen_blank   [NP]           [status_e];
  int                 records      [NP];
  int unsigned        tag_seq = 1;
  int                 key_uses     [CFG.num_key_slots];  // key store stub's use counts
  int unsigned        record_cycle [int unsigned];  // cycle of each tag's record
  int unsigned        writers_staged = 0;
  bit                 keygen_run   [int unsigned];  // ECC generations handed to a core

  // Every read outside the descriptor rings lies in a source buffer of a job, so no operand is
  // staged longer than its listed length.
  task automatic check_operand_read(logic [39:0] addr, logic [7:0] len);
    logic [39:0] last;
    int p;
    bit found;
    p = owner_of(addr);
    if (p < 0 || p >= NP) return;
    if (addr >= region(p) + SQ_OFFSET && addr < region(p) + SQ_OFFSET + 40'h1000) return;
    last  = addr + ((40'(len) + 1) << 3) - 1;
    found = 1'b0;
    foreach (jobs[t]) begin
      for (int s = 0; s < 3; s++) begin
        if (jobs[t].words[s] != 0 && addr >= jobs[t].src[s]
            && last < jobs[t].src[s] + 40'(jobs[t].words[s] * 8))
          found = 1'b1;
      end
    end
    if (!found)
      fail($sformatf("operand read at %h of %0d beats outside every source", addr, int'(len) + 1));
  endtask

  task automatic expect_blank(int p, status_e status);
    if (blank_records[p].exists(status)) blank_records[p][status]++;
    else blank_records[p][status] = 1;
  endtask

  function automatic int unsigned charge_of(int unsigned tag);
    return tag * 3 + 5;
  endfunction

  function automatic logic [63:0] result_word(int unsigned tag, logic [63:0] input_word, int i);
    return input_word ^ {32'(tag), 32'(i)} ^ 64'hA5A5_0000_5A5A_0000;
  endfunction

  task automatic place_operand(int p, int words, bit cross_page, output logic [39:0] addr);
    if (cross_page) begin
      // start four words before a page end so the reads split
      next_opnd[p] = ((next_opnd[p] + 40'h1000) & ~40'hFFF) - 40'h20;
    end
    addr = next_opnd[p];
    next_opnd[p] += 40'(words * 8 + 8);
  endtask

  // KEY INSTALLS
  // An ECC import that ends well installs its record once its completion has left.
  typedef struct {
    int        part;
    key_kind_e kind;
    int        length;
  } install_t;

  install_t installs_expected [int][$];
  int       installs_seen = 0;

  task automatic expect_install(int p, slot_id_t slot, key_kind_e kind, int length);
    installs_expected[int'(slot)].push_back('{part: p, kind: kind, length: length});
  endtask

  always @(posedge clk) begin
    if (rst_n && key_install.valid) begin
      int slot;
      slot = int'(key_install.slot);
      installs_seen++;
      if (!installs_expected.exists(slot) || installs_expected[slot].size() == 0) begin
        fail($sformatf("install at slot %0d that no import asked for", slot));
      end else begin
        install_t expected;
        expected = installs_expected[slot].pop_front();
        if (int'(key_install.part) != expected.part || key_install.kind != expected.kind
            || int'(key_install.length) != expected.length) begin
          fail($sformatf(
               "install at slot %0d: part %0d %s of %0d slots, expected %0d %s of %0d",
               slot,
               key_install.part,
               key_install.kind.name(),
               key_install.length,
               expected.part,
               expected.kind.name(),
               expected.length
               ));
        end
      end
    end
  end

  // ECC HELPERS
  function automatic bit is_ecc(opcode_e opcode);
    return opcode inside {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT,
                          OP_ECC_KEYGEN};
  endfunction

  function automatic int curve_size(curve_e curve);
    case (curve)
      CURVE_P256: return 256;
      CURVE_P384: return 384;
      CURVE_P521: return 521;
      CURVE_X25519: return 255;
      default: return 0;
    endcase
  endfunction

  function automatic int coordinate_words(curve_e curve);
    return (curve_size(curve) + 63) / 64;
  endfunction

  function automatic int record_offset(curve_e curve);
    case (curve)
      CURVE_P384: return P384_OFFSET;
      CURVE_P521: return P521_OFFSET;
      CURVE_X25519: return X25519_OFFSET;
      default: return P256_OFFSET;
    endcase
  endfunction

  function automatic key_kind_e record_kind(curve_e curve);
    case (curve)
      CURVE_P256: return KEY_KIND_P256;
      CURVE_P384: return KEY_KIND_P384;
      CURVE_P521: return KEY_KIND_P521;
      CURVE_X25519: return KEY_KIND_X25519;
      default: return KEY_KIND_NONE;
    endcase
  endfunction

  function automatic int record_slots(curve_e curve);
    case (curve)
      CURVE_P384: return 4;
      CURVE_P521: return 6;
      default: return 3;
    endcase
  endfunction

  // the spec's entropy table
  function automatic int entropy_of(opcode_e opcode, curve_e curve);
    case (opcode)
      OP_RSA_CRT_SIGN: return 1;
      OP_RSA_IMPORT: return 3;
      OP_ECDSA_SIGN: return curve == CURVE_P256 ? 6 : (curve == CURVE_P384 ? 8 : 11);
      OP_ECDH: return 1;
      OP_X25519: return 4;
      OP_ECC_IMPORT: return curve == CURVE_X25519 ? 4 : 1;
      default: return 0;
    endcase
  endfunction

  // word k of the job's staged inputs, src0 then src1 then src2
  function automatic logic [63:0] staged_word(job_info_t info, int k);
    for (int s = 0; s < 3; s++) begin
      if (k < info.words[s]) return mem_read(info.src[s] + 40'(k * 8));
      k -= info.words[s];
    end
    return '0;
  endfunction

  task automatic place_result(int p, int words, bit cross_page, logic [39:0] before_end,
                              int unsigned tag, output logic [39:0] addr);
    addr = next_result[p];
    if (cross_page) addr = ((addr + 40'h1000) & ~40'hFFF) - before_end;
    next_result[p] = addr + 40'(words * 8 + 8);
    for (int i = 0; i < words; i++) begin
      mem_write(addr + 40'(i * 8), 64'hFEED_FACE_0000_0000 | 64'(i));
      result_owner[37'((addr+40'(i*8))>>3)] = tag;
    end
  endtask

  task automatic build_job(int p, opcode_e opcode, int size, kind_e kind, bit cross_page,
                           output int unsigned tag, input curve_e curve = CURVE_NONE);
    job_info_t info;
    logic [63:0] words[8];
    int slot;
    bit public_flag;
    bit ecc;
    int w;
    tag = {8'(p + 1), 24'(tag_seq)};
    tag_seq++;
    ecc = is_ecc(opcode);
    w = coordinate_words(curve);
    info = '{
        part: p,
        tag: tag,
        opcode: opcode,
        size: ecc ? curve_size(curve) : size,
        exp_bits: 0,
        status: ST_OK,
        src: '{default: '0},
        words: '{default: 0},
        dst: '0,
        dst_words: 0,
        dst1: '0,
        dst1_words: 0,
        curve: curve,
        core_status: ST_OK,
        result: '0,
        charged: '0,
        done: 1'b0,
        lost: 1'b0
    };
    slot = p * KEY_SLOTS_PER_PART;
    public_flag = (opcode == OP_RSA_MODEXP || opcode == OP_RSA_MR_ROUND);
    info.exp_bits = (opcode == OP_RSA_MODEXP) ? size / 2 + 3 : 0;
    // the descriptor's size is ignored by an ECC job
    if (ecc) size = int'(16'(tag * 7));

    case (opcode)
      OP_RSA_MODEXP: begin
        info.words = '{size / 64, (info.exp_bits + 63) / 64, size / 64};
        info.dst_words = size / 64;
      end
      OP_RSA_MR_ROUND: info.words = '{size / 64, size / 64, 0};
      OP_RSA_CRT_SIGN: begin
        info.words = '{size / 64, 0, 0};
        info.dst_words = size / 64;
      end
      OP_ECDSA_SIGN: begin
        info.words = '{w, 0, 0};
        info.dst_words = w;
        info.dst1_words = w;
        slot += record_offset(curve);
      end
      OP_ECDSA_VERIFY: begin
        info.words = '{w, 2 * w, 2 * w};
        slot += 5;
      end
      OP_ECDH: begin
        info.words = '{2 * w, 0, 0};
        info.dst_words = w;
        slot += record_offset(curve);
      end
      OP_X25519: begin
        info.words = '{w, 0, 0};
        info.dst_words = w;
        slot += record_offset(curve);
      end
      OP_ECC_IMPORT: begin
        info.words = '{w, 0, 0};
        slot += KEY_SLOTS_PER_PART - record_slots(curve);
      end
      // A generation's header slot is never one that a running job holds.
      OP_RSA_KEYGEN: begin
        info.words = '{1, 0, 0};
        info.dst_words = size / 64;
        slot += 1;
      end
      OP_ECC_KEYGEN: begin
        info.dst_words = (curve == CURVE_X25519) ? w : 2 * w;
        slot += KEY_SLOTS_PER_PART - record_slots(curve);
      end
      OP_RSA_IMPORT: info.words = '{5 * ((size + 127) / 128) + 1, 0, 0};
      default: info.words = '{0, 0, 0};
    endcase

    for (int s = 0; s < 3; s++) begin
      if (info.words[s] != 0) begin
        place_operand(p, info.words[s], cross_page && s == 0, info.src[s]);
        for (int i = 0; i < info.words[s]; i++) begin
          logic [63:0] value;
          value = {$urandom, $urandom};
          if (s == 0 && i == 0) value = {32'h5EED_0000, 32'(tag)};
          mem_write(info.src[s] + 40'(i * 8), value);
        end
      end
    end
    if (info.dst_words != 0) place_result(p, info.dst_words, cross_page, 40'h18, tag, info.dst);
    if (info.dst1_words != 0) begin
      place_result(p, info.dst1_words, cross_page, 40'h10, tag, info.dst1);
    end

    case (kind)
      K_BAD_OPCODE: begin
        opcode = opcode_e'(8'h3F);
        info.status = ST_BAD_OPCODE;
      end
      K_BAD_FIELD: info.status = ST_BAD_FIELD;
      K_BAD_SIZE: begin
        if (ecc) info.exp_bits = 1;
        else size = size + 32;
        info.status = ST_BAD_SIZE;
      end
      K_KEY_SLOT: begin
        slot = ((p + 1) % NP) * KEY_SLOTS_PER_PART + (ecc ? record_offset(curve) : 0);
        info.status = ST_KEY_SLOT;
      end
      K_WINDOW: begin
        info.src[0] = region(p) + OUTSIDE;
        info.status = ST_WINDOW;
      end
      K_READ_ERROR: begin
        info.src[info.words[1]!=0?1 : 0] = region(p) + READ_ERROR_PAGE;
        info.status = ST_READ_ERROR;
      end
      K_WRITE_ERROR: begin
        info.dst = region(p) + WRITE_ERROR_PAGE;
        info.status = ST_WRITE_ERROR;
      end
      K_DST0_WINDOW: begin
        info.dst = region(p) + OUTSIDE;
        info.status = ST_WINDOW;
      end
      K_WRONG_CURVE: begin
        case (opcode)
          OP_X25519: curve = CURVE_P256;
          OP_ECC_IMPORT: curve = curve_e'(8'h05);
          OP_ECDH, OP_ECC_KEYGEN: curve = CURVE_NONE;
          OP_RSA_KEYGEN: curve = CURVE_P256;
          default: curve = CURVE_X25519;
        endcase
        info.status = ST_BAD_FIELD;
      end
      K_WRONG_RECORD: begin
        slot = p * KEY_SLOTS_PER_PART + (curve == CURVE_P256 ? P384_OFFSET : P256_OFFSET);
        if (opcode == OP_X25519) slot = p * KEY_SLOTS_PER_PART;
        info.status = ST_KEY_SLOT;
      end
      K_DST1_WINDOW: begin
        info.dst1   = region(p) + OUTSIDE;
        info.status = ST_WINDOW;
      end
      K_DST1_ALIGN: begin
        info.dst1   = info.dst1 + 40'd4;
        info.status = ST_BAD_FIELD;
      end
      K_IMPORT_RANGE: begin
        slot = p * KEY_SLOTS_PER_PART + KEY_SLOTS_PER_PART - 2;
        info.status = ST_KEY_SLOT;
      end
      K_KEY_STATE: info.status = ST_KEY_STATE;
      K_CORE_FAIL: begin
        case (opcode)
          OP_ECDSA_SIGN: info.core_status = ST_RETRY;
          OP_X25519: info.core_status = ST_POINT_INVALID;
          OP_ECC_IMPORT: info.core_status = ST_KEY_INVALID;
          default: info.core_status = ST_FAULT;
        endcase
        info.status = info.core_status;
      end
      default: ;
    endcase
    if (kind != K_OK && kind != K_WRITE_ERROR && kind != K_CORE_FAIL) begin
      info.dst_words  = 0;
      info.dst1_words = 0;
    end
    info.opcode = opcode;
    info.curve  = curve;

    // a verify that is valid ends with OK and result 1, an invalid one with SIG_INVALID
    if (opcode == OP_ECDSA_VERIFY && info.status == ST_OK && tag[0] == 1'b0) begin
      info.core_status = ST_SIG_INVALID;
      info.status = ST_SIG_INVALID;
    end
    if (info.status == ST_OK || kind == K_WRITE_ERROR || kind == K_CORE_FAIL
        || info.core_status == ST_SIG_INVALID) begin
      if (opcode == OP_RSA_MR_ROUND || opcode == OP_ECDSA_VERIFY) info.result = 8'(tag & 1);
      if (opcode != OP_KEY_ZEROIZE) info.charged = 48'(charge_of(tag));
    end
    if (opcode == OP_ECC_IMPORT && info.status == ST_OK) begin
      expect_install(p, slot_id_t'(slot), record_kind(curve), record_slots(curve));
    end
    if (opcode == OP_RSA_IMPORT && info.status == ST_OK) begin
      expect_install(p, slot_id_t'(slot), KEY_KIND_RSA, RSA512_RECORD);
    end

    words[0] = {7'd0, slot_id_t'(slot), 16'(size), 8'h00, 8'(curve), 7'd0, public_flag, 8'(opcode)};
    if (kind == K_BAD_FIELD) words[0][31:24] = 8'h01;
    words[1] = {16'd0, 16'(info.exp_bits), 32'(tag)};
    words[2] = {24'd0, info.src[0]};
    words[3] = {24'd0, info.src[1]};
    words[4] = {24'd0, info.src[2]};
    words[5] = {24'd0, info.dst};
    words[6] = {24'd0, info.dst1};
    words[7] = '0;
    for (int i = 0; i < 8; i++) begin
      mem_write(region(p) + SQ_OFFSET + 40'(sq_tail[p] * 64 + i * 8), words[i]);
    end
    if (kind == K_DESC_READ_ERROR) begin
      read_error_once[region(p)+SQ_OFFSET+40'(sq_tail[p]*64+8)] = 1'b1;
      info.lost = 1'b1;
      expect_blank(p, ST_READ_ERROR);
    end
    jobs[tag]  = info;
    sq_tail[p] = (sq_tail[p] + 1) % (1 << RING_LOG2);
    submitted[p]++;
  endtask

  task automatic ring_doorbell(int p);
    doorbell[p] = ring_idx_t'(sq_tail[p]);
  endtask

  task automatic setup_partition(int p);
    ring_enable[p] = 1'b1;
    sq_base[p] = region(p) + SQ_OFFSET;
    doorbell[p] = '0;
    host_cq_head[p] = '0;
    windows[p][0] <= '{
        base: region(p),
        limit: region(p) + WINDOW_SIZE - 1,
        read: 1'b1,
        write: 1'b1
    };
    for (int w = 1; w < CFG.num_windows; w++) begin
      windows[p][w] <= '{base: 40'hFF_FFFF_FFFF, limit: '0, read: 1'b0, write: 1'b0};
    end
    part_cfg[p] <= '{weight: 8'd1, quota: 4'd8};
    sq_tail[p] = 0;
    cq_head[p] = 0;
  endtask

  // OVERFLOW FIFO AND HOST COMPLETION HANDLING
  cpl_t ovf_fifo[NP][$];

  always_comb begin
    for (int p = 0; p < NP; p++) ovf_count[p] = QUOTA_W'(ovf_fifo[p].size());
  end

  // Once a record has gone to the FIFO, later ones follow it until the host has emptied the
  // FIFO and resumed.
  bit diverting[NP];
  int overflow_records = 0;

  always @(posedge clk) begin
    if (rst_n && ovf_push_valid && ovf_push_ready) begin
      if (ovf_fifo[ovf_push.part].size() >= 8) fail("overflow FIFO overrun");
      ovf_fifo[ovf_push.part].push_back(ovf_push.record);
      diverting[ovf_push.part] = 1'b1;
      overflow_records++;
    end
    for (int p = 0; p < NP; p++) begin
      if (rst_n && ring_event[p].completion && diverting[p]) begin
        fail($sformatf("partition %0d wrote a record to its ring before the host resumed", p));
      end
      if (!rst_n || part_reset[p]) diverting[p] = 1'b0;
    end
  end

  task automatic take_record(int p, cpl_t record, string where);
    records[p]++;
    if (record.tag == 0) begin
      if (seen_blank[p].exists(record.status)) seen_blank[p][record.status]++;
      else seen_blank[p][record.status] = 1;
      if (record.opcode != opcode_e'(0) || record.charged != 0) fail("blank record not blank");
      return;
    end
    if (!jobs.exists(record.tag)) begin
      fail($sformatf("%s record with unknown tag %h", where, record.tag));
      return;
    end
    begin
      job_info_t info;
      info = jobs[record.tag];
      if (info.part != p) fail($sformatf("tag %h completed in partition %0d", record.tag, p));
      if (info.done) fail($sformatf("tag %h completed twice", record.tag));
      if (info.lost) fail($sformatf("tag %h completed after its loss", record.tag));
      if (record.status != info.status || record.opcode != info.opcode
          || record.result != info.result || record.charged != info.charged) begin
        fail($sformatf(
             "tag %h record %s/%h/%h/%0d, expected %s/%h/%h/%0d",
             record.tag,
             record.status.name(),
             record.opcode,
             record.result,
             record.charged,
             info.status.name(),
             info.opcode,
             info.result,
             info.charged
             ));
      end
      jobs[record.tag].done = 1'b1;
      record_cycle[record.tag] = cycle;
    end
  endtask

  // The host reads its completion ring and, when paused, empties the overflow FIFO and resumes.
  bit host_active[NP];
  bit auto_resume[NP] = '{default: 1'b1};
  bit resume_request[NP];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        resume[p] <= resume_request[p];
        resume_request[p] = 1'b0;
        if (host_active[p] && !part_reset[p]) begin
          if (ring_state[p].cq_tail != ring_idx_t'(cq_head[p])) begin
            logic [39:0] addr;
            cpl_t record;
            addr   = region(p) + CQ_OFFSET + 40'(cq_head[p] * 16);
            record = {mem_read(addr + 8), mem_read(addr)};
            take_record(p, record, "ring");
            cq_head[p] = (cq_head[p] + 1) % (1 << RING_LOG2);
            host_cq_head[p] = ring_idx_t'(cq_head[p]);
          end else if (ring_state[p].paused) begin
            if (ovf_fifo[p].size() > 0) begin
              take_record(p, ovf_fifo[p].pop_front(), "overflow");
            end else if (auto_resume[p] && ($urandom % 8) == 0) begin
              resume[p] <= 1'b1;
              diverting[p] = 1'b0;
            end
          end
        end
      end
    end
  end

  // KEY STORE STUB
  // Partition p owns slots 32p to 32p+31 and holds a valid 512-bit RSA record at 32p and one
  // ECC record of each curve at the offsets above. Its use counts, writer hold times and
  // zeroization wait are registers, changed by nonblocking assignments as a key store's are, so
  // the queue manager samples the inputs made from them before the edge that changes them.
  int zero_wait_q = 0;
  bit stub_holds = 1'b0;  // a granted write claim holds its record until the writer ends
  bit write_held[int];  // by header slot
  logic [NP-1:0] part_reset_q;
  bit zero_blocked[int];  // partitions whose zeroizations the stub holds back, as records in use
  logic zero_ready_roll;

  assign key_zero_ready = zero_ready_roll && zero_wait_q == 0
      && !(key_zero_req.valid && zero_blocked.exists(int'(key_zero_req.part)));

  function automatic key_kind_e stub_kind(int offset);
    case (offset)
      0: return KEY_KIND_RSA;
      P256_OFFSET: return KEY_KIND_P256;
      P384_OFFSET: return KEY_KIND_P384;
      P521_OFFSET: return KEY_KIND_P521;
      X25519_OFFSET: return KEY_KIND_X25519;
      default: return KEY_KIND_NONE;
    endcase
  endfunction

  function automatic int stub_length(key_kind_e kind);
    case (kind)
      KEY_KIND_RSA: return RSA512_RECORD;
      KEY_KIND_P384: return 4;
      KEY_KIND_P521: return 6;
      KEY_KIND_NONE: return 0;
      default: return 3;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_lookup <= '0;
      key_answer <= '0;
      zero_ready_roll <= 1'b0;
      key_zero_rsp <= '0;
      zero_wait_q <= 0;
      key_uses <= '{default: 0};
      write_held.delete();
      part_reset_q <= '0;
    end else begin
      int use_change[int];  // net change of each slot's count at this edge
      int zero_wait;
      use_change.delete();
      key_lookup <= key_answer;
      key_answer <= '0;
      if (key_lookup_req.valid) begin
        int owner;
        key_kind_e kind;
        bit held;
        owner = int'(key_lookup_req.slot) / KEY_SLOTS_PER_PART;
        kind  = stub_kind(int'(key_lookup_req.slot) % KEY_SLOTS_PER_PART);
        key_answer.owned  <= (owner == int'(key_lookup_req.part));
        key_answer.valid  <= (kind != KEY_KIND_NONE);
        key_answer.kind   <= kind;
        key_answer.length <= KEY_LEN_W'(stub_length(kind));
        // The stub's records are never zeroized, and unless the stub keeps write claims, every
        // owned claim is granted.
        held = write_held.exists(int'(key_lookup_req.slot));
        key_answer.writing <= held;
        unique case (key_lookup_req.claim)
          KEY_CLAIM_USE, KEY_CLAIM_ZERO: begin
            key_answer.granted <= (owner == int'(key_lookup_req.part)) && kind != KEY_KIND_NONE
                && !held;
          end
          KEY_CLAIM_WRITE: begin
            key_answer.granted <= (owner == int'(key_lookup_req.part)) && !held;
            if (stub_holds && owner == int'(key_lookup_req.part) && !held) begin
              write_held[int'(key_lookup_req.slot)] = 1'b1;
            end
          end
          default: key_answer.granted <= 1'b0;
        endcase
        if (key_lookup_req.claim == KEY_CLAIM_USE && owner == int'(key_lookup_req.part)
            && kind != KEY_KIND_NONE && !held) begin
          use_change[int'(key_lookup_req.slot)] = 1;
        end
      end
      if (key_release.valid && key_release.claim == KEY_CLAIM_USE) begin
        use_change[int'(key_release.slot)] = (use_change.exists(int'(key_release.slot)) ?
                                              use_change[int'(key_release.slot)] : 0) - 1;
      end
      if (key_done.valid && key_done.claim == KEY_CLAIM_USE) begin
        use_change[int'(key_done.slot)] = (use_change.exists(int'(key_done.slot)) ?
                                           use_change[int'(key_done.slot)] : 0) - 1;
      end
      foreach (use_change[slot]) key_uses[slot] <= key_uses[slot] + use_change[slot];
      if (key_release.valid && key_release.claim == KEY_CLAIM_WRITE) begin
        write_held.delete(int'(key_release.slot));
      end
      if (key_done.valid && key_done.claim == KEY_CLAIM_WRITE) begin
        write_held.delete(int'(key_done.slot));
      end

      // As the key store does once a partition's reset has ended, the claims of its jobs go.
      for (int p = 0; p < NP; p++) begin
        if (part_reset_q[p] && !part_reset[p]) begin
          for (int slot = p * KEY_SLOTS_PER_PART; slot < (p + 1) * KEY_SLOTS_PER_PART; slot++) begin
            write_held.delete(slot);
            key_uses[slot] <= 0;
          end
        end
      end
      part_reset_q <= part_reset;

      key_zero_rsp   <= '0;
      zero_ready_roll <= ($urandom % 2) == 0;
      zero_wait = zero_wait_q;
      if (key_zero_req.valid && key_zero_ready) begin
        if (key_zero_req.length != KEY_LEN_W'(RSA512_RECORD)) fail("zeroize length");
        zero_wait = 20 + ($urandom % 20);
      end
      if (zero_wait > 0) begin
        zero_wait--;
        if (zero_wait == 0) key_zero_rsp <= '{done: 1'b1, ok: 1'b1, refused: 1'b0};
      end
      zero_wait_q <= zero_wait;
    end
  end

  // RECORD WRITERS
  // After a write claim the stub keeps the record in use for a while, as earlier users would.
  // The writer must not be staged before that ends.
  int unsigned writer_busy[CFG.num_key_slots];  // cycles left
  int          writer_slot[int];  // by partition and job, once validated
  int          claim_slot[int];  // by partition, between the claim and the validation's end
  int unsigned validated_tag[int];  // by partition and job
  bit          writer_hold = 1'b1;  // write claims find earlier users

  always @(posedge clk) begin
    if (!rst_n) begin
      writer_busy <= '{default: 0};
    end else begin
      for (int slot = 0; slot < CFG.num_key_slots; slot++) begin
        if (writer_busy[slot] != 0) writer_busy[slot] <= writer_busy[slot] - 1;
      end
      if (key_lookup_req.valid && key_lookup_req.claim == KEY_CLAIM_WRITE) begin
        claim_slot[int'(key_lookup_req.part)] = int'(key_lookup_req.slot);
        writer_busy[int'(key_lookup_req.slot)] <= writer_hold ? 20 + $urandom_range(200) : 0;
      end
      if (dut.check_done.valid) begin
        validated_tag[int'(dut.check_done.part)*16+int'(dut.check_done.job)] = dut.rec.tag;
      end
      if (dut.check_done.valid && claim_slot.exists(int'(dut.check_done.part))) begin
        if (dut.check_done.next == srg_qmgr_pkg::JOB_STAGE) begin
          writer_slot[int'(dut.check_done.part)*16+int'(dut.check_done.job)] =
              claim_slot[int'(dut.check_done.part)];
        end
        claim_slot.delete(int'(dut.check_done.part));
      end
      for (int p = 0; p < NP; p++) begin
        if (part_reset[p]) begin
          for (int j = 0; j < 16; j++) writer_slot.delete(p * 16 + j);
          claim_slot.delete(p);
        end
      end
      if (dut.stage_alloc.valid) begin
        int key;
        key = int'(dut.stage_alloc.part) * 16 + int'(dut.stage_alloc.job);
        if (writer_slot.exists(key)) begin
          if (!key_quiet[writer_slot[key]]) begin
            fail($sformatf("writer staged while key slot %0d is in use", writer_slot[key]));
          end
          writers_staged++;
          writer_slot.delete(key);
        end
      end
    end
  end

  // STAGING ORDER
  // A partition's jobs are placed in the order they were validated. Only a writer whose record
  // was in use lately may be passed, because it waits for the users and the queue manager tests
  // one waiting writer a cycle.
  typedef struct {
    int  job;
    bit  writer;
    int  slot;
  } to_place_t;

  to_place_t   to_place[NP][$];
  int unsigned slot_busy_cycle[int];  // last cycle each slot was in use
  int unsigned writers_passed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) to_place[p].delete();
      slot_busy_cycle.delete();
    end else begin
      for (int slot = 0; slot < CFG.num_key_slots; slot++) begin
        if (!key_quiet[slot]) slot_busy_cycle[slot] = cycle;
      end
      if (dut.stage_alloc.valid) begin
        int p;
        int found;
        p = int'(dut.stage_alloc.part);
        found = -1;
        foreach (to_place[p][k]) begin
          if (found < 0 && to_place[p][k].job == int'(dut.stage_alloc.job)) found = k;
        end
        if (found < 0) begin
          fail($sformatf("partition %0d placed job %0d that waits for no room", p,
                         dut.stage_alloc.job));
        end else begin
          for (int k = 0; k < found; k++) begin
            if (!to_place[p][k].writer || !slot_busy_cycle.exists(to_place[p][k].slot)
                || cycle - slot_busy_cycle[to_place[p][k].slot] > 10) begin
              fail($sformatf("partition %0d placed job %0d ahead of job %0d validated before it",
                             p, dut.stage_alloc.job, to_place[p][k].job));
            end else begin
              writers_passed++;
            end
          end
          to_place[p].delete(found);
        end
      end
      if (dut.check_done.valid && dut.check_done.next == srg_qmgr_pkg::JOB_STAGE) begin
        to_place[dut.check_done.part].push_back('{job: int'(dut.check_done.job),
                                                  writer: dut.rec.key_write,
                                                  slot: int'(dut.rec.key_slot)});
      end
      for (int p = 0; p < NP; p++) if (part_reset[p]) to_place[p].delete();
    end
  end

  // QUIET INPUT
  // Made from the stub's registers alone, as a key store makes it from its use counts.
  always_comb begin
    for (int slot = 0; slot < CFG.num_key_slots; slot++) begin
      key_quiet[slot] = key_uses[slot] == 0 && writer_busy[slot] == 0;
    end
  end

  // COST REFERENCE
  // The core package's cost functions; a CRT job carries both halves.
  function automatic cost_t expected_cost(opcode_e opcode, size_bits_t size, size_bits_t exp_bits);
    // a generation takes no core itself, its sub-jobs are charged
    if (opcode inside {OP_RSA_KEYGEN, OP_ECC_KEYGEN}) return '0;
    if (opcode == OP_RSA_CRT_SIGN) begin
      return srg_core_pkg::op_cost(CFG, opcode, size, '0, HALF_FIRST) +
          srg_core_pkg::op_cost(CFG, opcode, size, '0, HALF_SECOND);
    end
    return srg_core_pkg::op_cost(CFG, opcode, size, exp_bits, HALF_NONE);
  endfunction

  // every RSA size and window width through a cost unit of its own
  logic                           sweep_rst_n = 1'b1;  // not hit by the reset in mid traffic
  logic                           sweep_valid = 1'b0;
  opcode_e                        sweep_opcode = OP_RSA_MODEXP;
  size_bits_t                     sweep_size = '0;
  size_bits_t                     sweep_exp = '0;
  logic                           sweep_done;
  cost_t                          sweep_cost;
  logic       [ENTROPY_CNT_W-1:0] sweep_entropy;

  srg_qmgr_cost #(
      .CFG(CFG)
  ) u_cost_sweep (
      .clk_i          (clk),
      .rst_ni         (sweep_rst_n),
      .valid_i        (sweep_valid),
      .opcode_i       (sweep_opcode),
      .size_bits_i    (sweep_size),
      .exp_bits_i     (sweep_exp),
      .valid_o        (sweep_done),
      .cost_o         (sweep_cost),
      .entropy_words_o(sweep_entropy)
  );

  task automatic cost_sweep();
    int checked;
    int exps[$];
    opcode_e opcodes[4];
    checked = 0;
    opcodes = '{OP_RSA_MODEXP, OP_RSA_MR_ROUND, OP_RSA_CRT_SIGN, OP_RSA_IMPORT};
    for (int n = 512; n <= int'(CFG.max_operand_bits); n += 64) begin
      foreach (opcodes[o]) begin
        exps = '{2};
        if (opcodes[o] == OP_RSA_MODEXP) begin
          exps = '{2, 6, 7, 34, 35, 64, 65, 121, 122, 368, 369, 1043, 1044, n};
          exps.push_back(2 + ($urandom % (n - 1)));
        end else begin
          exps = '{0};
        end
        foreach (exps[i]) begin
          if (exps[i] > n) continue;
          @(posedge clk);
          #1;
          sweep_valid = 1'b1;
          sweep_opcode = opcodes[o];
          sweep_size = size_bits_t'(n);
          sweep_exp = size_bits_t'(exps[i]);
          @(posedge clk);
          #1;
          sweep_valid = 1'b0;
          @(posedge clk);
          #1;
          if (!sweep_done) fail("cost unit latency");
          if (sweep_cost != expected_cost(opcodes[o], size_bits_t'(n), size_bits_t'(exps[i]))) begin
            fail($sformatf(
                 "%s of %0d bits, exponent %0d: cost %0d, expected %0d",
                 opcodes[o].name(),
                 n,
                 exps[i],
                 sweep_cost,
                 expected_cost(
                     opcodes[o], size_bits_t'(n), size_bits_t'(exps[i])
                 )
                 ));
          end
          checked++;
        end
      end
    end

    // every ECC opcode and curve, with its entropy words
    begin
      opcode_e ecc_opcodes[5];
      curve_e curves[4];
      ecc_opcodes = '{OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT};
      curves = '{CURVE_P256, CURVE_P384, CURVE_P521, CURVE_X25519};
      foreach (ecc_opcodes[o]) begin
        foreach (curves[k]) begin
          cost_t expected;
          if ((ecc_opcodes[o] == OP_X25519) != (curves[k] == CURVE_X25519)
              && ecc_opcodes[o] != OP_ECC_IMPORT)
            continue;
          @(posedge clk);
          #1;
          sweep_valid = 1'b1;
          sweep_opcode = ecc_opcodes[o];
          sweep_size = size_bits_t'(curve_size(curves[k]));
          sweep_exp = '0;
          @(posedge clk);
          #1;
          sweep_valid = 1'b0;
          @(posedge clk);
          #1;
          expected = srg_core_pkg::op_cost(CFG, ecc_opcodes[o], sweep_size, '0, HALF_NONE);
          if (!sweep_done) fail("cost unit latency");
          if (sweep_cost != expected) begin
            fail($sformatf(
                 "%s on %s: cost %0d, expected %0d",
                 ecc_opcodes[o].name(),
                 curves[k].name(),
                 sweep_cost,
                 expected
                 ));
          end
          if (int'(sweep_entropy) != entropy_of(ecc_opcodes[o], curves[k])) begin
            fail($sformatf(
                 "%s on %s: %0d entropy words, expected %0d",
                 ecc_opcodes[o].name(),
                 curves[k].name(),
                 sweep_entropy,
                 entropy_of(
                     ecc_opcodes[o], curves[k]
                 )
                 ));
          end
          checked++;
        end
      end
    end
    $display("qmgr: %0d costs checked against the core package", checked);
  endtask

  // SCHEDULER, CORE AND GUARD STUBS
  // Each core takes a job, reads its inputs on its own frame phase, checks them against the
  // operands in host memory and leaves a result derived from them in one of its two slots.
  job_t dispatch_queue[$];
  int epoch = 0;  // counts global resets, so cores drop work from before one
  int part_epoch[NP];  // counts each partition's resets, so cores drop its work from before one

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) if (part_reset[p]) part_epoch[p]++;
  end
  logic [63:0] slot_words[NC][2][64];
  bit slot_busy[NC][2];
  bit slot_pending_release[NC][2];
  result_t offers[$];
  int jobs_run = 0;
  bit hold_tags[int unsigned];  // results kept back until released
  result_t held_offers[$];

  // STAGING OVERLAP CHECK
  // Every staged job keeps its words from its first staging read until its result is taken.
  typedef struct {
    int base;
    int words;
  } staged_t;

  staged_t staged_live[NP][int];

  task automatic note_staged(int p, int job_id, int base, int words);
    staged_t live[int];
    live = staged_live[p];
    foreach (live[k]) begin
      if (words != 0 && live[k].words != 0 && base < live[k].base + live[k].words
          && live[k].base < base + words) begin
        fail($sformatf(
             "partition %0d staging %0d+%0d overlaps %0d+%0d",
             p,
             base,
             words,
             live[k].base,
             live[k].words
             ));
      end
    end
    staged_live[p][job_id] = '{base: base, words: words};
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) staged_live[p].delete();
    end else begin
      if (result_valid && result_ready) staged_live[result.part].delete(int'(result.job_id));
      for (int p = 0; p < NP; p++) if (part_reset[p]) staged_live[p].delete();
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
      dispatch_queue.delete();
    end else begin
      if (job_valid && job_ready) begin
        if (job.cost != expected_cost(job.opcode, job.size_bits, job.exp_bits)) begin
          fail($sformatf(
               "job cost %0d, expected %0d",
               job.cost,
               expected_cost(
                   job.opcode, job.size_bits, job.exp_bits
               )
               ));
        end
        if (int'(job.entropy_words) != entropy_of(job.opcode, job.curve)) begin
          fail($sformatf(
               "%s job takes %0d entropy words, expected %0d",
               job.opcode.name(),
               job.entropy_words,
               entropy_of(
                   job.opcode, job.curve
               )
               ));
        end
        if (is_ecc(job.opcode) && int'(job.size_bits) != curve_size(job.curve)) begin
          fail($sformatf(
               "%s job of curve %s has size %0d", job.opcode.name(), job.curve.name(), job.size_bits
               ));
        end
        dispatch_queue.push_back(job);
      end
      job_ready <= ($urandom % 100) < 60;
    end
  end

  always @(posedge clk) begin
    slot_read_data <= (slot_read.valid) ? slot_words[slot_read_core][slot_read_slot][slot_read.addr]
                                         : 64'hX;
    if (rst_n && slot_read.valid && !slot_busy[slot_read_core][slot_read_slot]) begin
      fail("read of an output slot that holds nothing");
    end
    if (rst_n && slot_release_valid) begin
      if (!slot_busy[slot_release_core][slot_release_slot]) fail("release of a free slot");
      slot_busy[slot_release_core][slot_release_slot] = 1'b0;
    end
  end

  // result offers to the queue manager, one at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result <= '0;
      offers.delete();
    end else begin
      if (result_valid && result_ready) begin
        result_valid <= 1'b0;
      end else if (!result_valid && offers.size() > 0 && ($urandom % 4) != 0) begin
        result_valid <= 1'b1;
        result <= offers.pop_front();
      end
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_core
    task automatic run_job(job_t j);
      int unsigned tag;
      int total;
      int slot;
      logic [63:0] inputs[$];
      job_info_t info;
      int my_epoch;
      int my_part_epoch;
      my_epoch = epoch;
      my_part_epoch = part_epoch[j.part];

      total = 0;
      tag = 0;

      // An ECC generation stages nothing, so it is named by the tag its job entry was validated
      // with. Generations wait for their records side by side and may leave in any order.
      if (j.opcode == OP_ECC_KEYGEN) begin
        int key;
        key = int'(j.part) * 16 + int'(j.job_id);
        if (!validated_tag.exists(key) || !jobs.exists(validated_tag[key])) begin
          fail("ECC generation with no job waiting");
          return;
        end
        tag  = validated_tag[key];
        info = jobs[tag];
        if (info.opcode != OP_ECC_KEYGEN || keygen_run.exists(tag)) begin
          fail("ECC generation handed over twice or for another job");
          return;
        end
        keygen_run[tag] = 1'b1;
        if (info.curve != j.curve) fail("generation of the wrong curve");
      end

      for (int i = 0; i < 192 && j.opcode != OP_ECC_KEYGEN; i++) begin
        logic [63:0] word;
        // own phase, answer STAGE_LATENCY cycles later
        #1;
        while (frame_phase != frame_phase_t'(c)) begin
          @(posedge clk);
          #1;
        end
        stage_req[c] = '{valid: 1'b1, part: j.part, addr: j.stage_base + stage_addr_t'(i)};
        @(posedge clk);
        #1;
        stage_req[c] = '0;
        repeat (STAGE_LATENCY - 1) @(posedge clk);
        #1;
        if (epoch != my_epoch) return;
        if (!stage_rsp[c].valid) fail("staging answer missing");
        word = stage_rsp[c].rdata;
        inputs.push_back(word);
        if (i == 0) begin
          tag = word[31:0];
          if (!jobs.exists(tag)) begin
            fail($sformatf("staging word 0 %h names no job", word));
            return;
          end
          info  = jobs[tag];
          total = info.words[0] + info.words[1] + info.words[2];
          if (info.part != int'(j.part)) fail("staged job in the wrong partition");
          if (info.opcode != j.opcode || info.size != int'(j.size_bits)) fail("job fields differ");
          note_staged(int'(j.part), int'(j.job_id), int'(j.stage_base), total);
        end
        if (i + 1 >= total) break;
      end

      // compare with host memory
      begin
        int k;
        k = 0;
        for (int s = 0; s < 3; s++) begin
          for (int i = 0; i < info.words[s]; i++) begin
            if (inputs[k] != mem_read(info.src[s] + 40'(i * 8))) begin
              fail($sformatf("tag %h staged word %0d differs", tag, k));
            end
            k++;
          end
        end
      end

      repeat (20 + ($urandom % 60)) @(posedge clk);
      slot = -1;
      while (slot < 0) begin
        if (epoch != my_epoch) return;
        if (!slot_busy[c][0]) slot = 0;
        else if (!slot_busy[c][1]) slot = 1;
        else @(posedge clk);
      end
      if (epoch != my_epoch || part_reset[j.part] || part_epoch[j.part] != my_part_epoch) return;
      slot_busy[c][slot] = 1'b1;
      // an ECDSA signature leaves r and then s in one slot
      for (int i = 0; i < info.dst_words + info.dst1_words; i++) begin
        slot_words[c][slot][i] = result_word(tag, i < inputs.size() ? inputs[i] : '0, i);
      end
      // As the guard does, an ECC job that ends well keeps its slot even with no result words,
      // and a failed one frees it at once.
      begin
        bit has_data;
        result_t offer;
        has_data = (is_ecc(info.opcode) || info.opcode == OP_RSA_KEYGEN) ?
            info.core_status == ST_OK : info.dst_words != 0;
        offer = '{part: j.part, job_id: j.job_id, core: core_id_t'(c), has_data: has_data,
                  slot: slot[0], status: info.core_status, result: result_code_e'(info.result),
                  charged: 48'(charge_of(tag))};
        if (hold_tags.exists(tag)) held_offers.push_back(offer);
        else offers.push_back(offer);
        if (!has_data) slot_busy[c][slot] = 1'b0;
      end
      jobs_run++;
    endtask

    initial begin
      stage_req[c] = '0;
      forever begin
        @(posedge clk);
        if (rst_n && dispatch_queue.size() > 0 && (c == 0 || ($urandom % NC) == 0)) begin
          job_t j;
          j = dispatch_queue.pop_front();
          if (part_reset[j.part]) continue;
          run_job(j);
        end
      end
    end
  end

  // RESET QUIETNESS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awvalid || wvalid || arvalid || rready || bready || job_valid || result_ready
          || ovf_push_valid || key_lookup_req.valid || key_zero_req.valid) begin
        fail("a port is active during reset");
      end
    end
  end

  // FETCH LATENCY PROBE
  int          probe_part = -1;
  int unsigned probe_count = 0;
  int unsigned probe_latency = 0;

  always @(posedge clk) begin
    if (rst_n && probe_part >= 0) begin
      if (arvalid && owner_of(araddr) == probe_part) begin
        probe_latency = probe_count;
        probe_part = -1;
      end
      probe_count++;
    end
  end

  // SCENARIOS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_all_done(int timeout);
    int unsigned start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (jobs[t]) if (!jobs[t].done && !jobs[t].lost) busy = 1'b1;
      for (int p = 0; p < NP; p++) begin
        int expected[status_e];
        expected = blank_records[p];
        foreach (expected[s]) begin
          if (seen_blank[p].exists(s) ? seen_blank[p][s] < expected[s] : 1) busy = 1'b1;
        end
      end
      if (cycle - start > timeout) begin
        foreach (jobs[t]) begin
          if (!jobs[t].done && !jobs[t].lost) begin
            $display("qmgr: tag %h of partition %0d never completed", t, jobs[t].part);
          end
        end
        for (int p = 0; p < NP; p++) begin
          $display({"qmgr: partition %0d paused %0d code %s sq_head %0d tail %0d cq_tail %0d",
                    " inflight %0d ovf %0d"}, p, ring_state[p].paused,
                     ring_state[p].pause_code.name(), ring_state[p].sq_head, ring_cfg[p].sq_tail,
                     ring_state[p].cq_tail, part_inflight[p], ovf_fifo[p].size());
          for (int j = 0; j < 8; j++) $write(" %s", dut.state_q[p][j].name());
          $display("");
        end
        fail("jobs did not complete");
        return;
      end
    end while (busy);
  endtask

  task automatic submit(int p, opcode_e opcode, int size, kind_e kind, bit cross_page = 1'b0);
    int unsigned tag;
    build_job(p, opcode, size, kind, cross_page, tag);
  endtask

  task automatic submit_ecc(int p, opcode_e opcode, curve_e curve, kind_e kind,
                            bit cross_page = 1'b0);
    int unsigned tag;
    build_job(p, opcode, 0, kind, cross_page, tag, curve);
  endtask

  task automatic reset_all_state();
    jobs.delete();
    result_owner.delete();
    data_pending.delete();
    write_owner.delete();
    writer_slot.delete();
    claim_slot.delete();
    validated_tag.delete();
    keygen_run.delete();
    for (int p = 0; p < NP; p++) begin
      ovf_fifo[p].delete();
      blank_records[p].delete();
      seen_blank[p].delete();
      records[p] = 0;
      submitted[p] = 0;
      host_active[p] = 1'b0;
      next_opnd[p] = region(p) + OPND_OFFSET;
      next_result[p] = region(p) + RESULT_OFFSET;
    end
    for (int c = 0; c < NC; c++) begin
      slot_busy[c] = '{0, 0};
    end
  endtask

  task automatic idle_inputs();
    for (int p = 0; p < NP; p++) begin
      ring_enable[p] = 1'b0;
      sq_base[p] = '0;
      doorbell[p] = '0;
      host_cq_head[p] = '0;
      for (int w = 0; w < CFG.num_windows; w++) begin
        windows[p][w] <= '{base: 40'hFF_FFFF_FFFF, limit: '0, read: 1'b0, write: 1'b0};
      end
      part_cfg[p] <= '{weight: 8'd1, quota: 4'd1};
    end
    part_reset <= '0;
  endtask

  initial begin
    void'($urandom(1));
    void'($value$plusargs("ready=%d", ready_percent));
    #1 rst_n = 1'b0;
    sweep_rst_n = 1'b0;
    idle_inputs();
    resume = '0;
    ovf_push_ready = 1'b1;
    reset_all_state();
    wait_cycles(5);
    rst_n <= 1'b1;
    sweep_rst_n <= 1'b1;
    fork
      cost_sweep();
    join_none

    // first cycle after reset: a partition with work already waiting
    setup_partition(0);
    submit(0, OP_RSA_MODEXP, 512, K_OK);
    ring_doorbell(0);
    host_active[0] = 1'b1;
    wait_all_done(20000);
    $display("qmgr: first job after reset done at cycle %0d", cycle);

    // fetch latency from an idle engine
    wait_cycles(50);
    submit(0, OP_RSA_CRT_SIGN, 512, K_OK);
    @(posedge clk);
    #1;
    ring_doorbell(0);
    probe_count = 0;
    probe_part  = 0;
    wait_all_done(20000);
    if (probe_latency > FETCH_LATENCY) begin
      fail($sformatf("descriptor fetch %0d cycles after the doorbell", probe_latency));
    end

    // global reset in mid traffic
    for (int p = 1; p < PARTS; p++) begin
      setup_partition(p);
      host_active[p] = 1'b1;
    end
    wait_cycles(2);
    for (int p = 0; p < PARTS; p++) begin
      for (int k = 0; k < 6; k++) submit(p, OP_RSA_MODEXP, 1024, K_OK);
      ring_doorbell(p);
    end
    wait_cycles(900);
    rst_n <= 1'b0;
    epoch++;
    wait_cycles(3);
    idle_inputs();
    reset_all_state();
    wait_cycles(3);
    rst_n <= 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      setup_partition(p);
      submit(p, OP_RSA_CRT_SIGN, 512, K_OK);
      ring_doorbell(p);
      host_active[p] = 1'b1;
    end
    wait_all_done(40000);
    $display("qmgr: traffic after a reset in mid traffic done at cycle %0d", cycle);

    // mixed traffic with every error kind, pauses and resumes
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < PARTS; p++) begin
        submit(p, OP_RSA_MODEXP, 512, K_OK);
        submit(p, OP_RSA_CRT_SIGN, 512, K_OK, round == 1);
        submit(p, OP_RSA_MR_ROUND, 512, K_OK);
        case ((p + round) % 4)
          0: submit(p, OP_RSA_MODEXP, 512, K_BAD_OPCODE);
          1: submit(p, OP_RSA_MODEXP, 512, K_BAD_FIELD);
          2: submit(p, OP_RSA_MODEXP, 512, K_BAD_SIZE);
          default: submit(p, OP_RSA_CRT_SIGN, 512, K_KEY_SLOT);
        endcase
        submit(p, OP_RSA_MODEXP, 1024, K_OK);
        case ((p + round) % 4)
          0: submit(p, OP_RSA_MODEXP, 512, K_WINDOW);
          1: submit(p, OP_RSA_MR_ROUND, 512, K_READ_ERROR);
          2: submit(p, OP_RSA_CRT_SIGN, 512, K_WRITE_ERROR);
          default: submit(p, OP_RSA_MODEXP, 512, K_DESC_READ_ERROR);
        endcase
        submit(p, OP_RSA_KEYGEN, 512, K_OK);
        submit(p, OP_KEY_ZEROIZE, 0, K_OK);
        submit(p, OP_RSA_CRT_SIGN, 512, K_OK);
        ring_doorbell(p);
      end
      wait_all_done(200000);
      $display("qmgr: mixed round %0d done at cycle %0d", round, cycle);
    end

    // ECC jobs of every opcode and curve with each validation outcome, results of a signature
    // in two buffers, failed core statuses writing nothing
    for (int round = 0; round < 2; round++) begin
      curve_e p_curves[3];
      p_curves = '{CURVE_P256, CURVE_P384, CURVE_P521};
      for (int p = 0; p < PARTS; p++) begin
        curve_e curve;
        curve = p_curves[(p+round)%3];
        submit_ecc(p, OP_ECDSA_SIGN, curve, K_OK, round == 1);
        submit_ecc(p, OP_ECDSA_VERIFY, curve, K_OK);
        submit_ecc(p, OP_ECDSA_VERIFY, curve, K_OK);
        submit_ecc(p, OP_ECDH, curve, K_OK);
        submit_ecc(p, OP_X25519, CURVE_X25519, K_OK);
        submit_ecc(p, OP_ECC_IMPORT, (p + round) % 4 == 3 ? CURVE_X25519 : curve, K_OK);
        case ((p + round) % 4)
          0: begin
            submit_ecc(p, OP_ECDSA_SIGN, curve, K_WRONG_CURVE);
            submit_ecc(p, OP_ECDH, curve, K_WRONG_RECORD);
            submit_ecc(p, OP_ECDSA_SIGN, curve, K_DST1_WINDOW);
          end
          1: begin
            submit_ecc(p, OP_X25519, CURVE_X25519, K_WRONG_CURVE);
            submit_ecc(p, OP_ECDSA_SIGN, curve, K_KEY_SLOT);
            submit_ecc(p, OP_ECDSA_SIGN, curve, K_DST1_ALIGN);
          end
          2: begin
            submit_ecc(p, OP_ECC_IMPORT, curve, K_WRONG_CURVE);
            submit_ecc(p, OP_X25519, CURVE_X25519, K_WRONG_RECORD);
            submit_ecc(p, OP_ECC_IMPORT, curve, K_IMPORT_RANGE);
          end
          default: begin
            submit_ecc(p, OP_ECDH, curve, K_WRONG_CURVE);
            submit_ecc(p, OP_ECDSA_SIGN, curve, K_WRONG_RECORD);
            submit_ecc(p, OP_X25519, CURVE_X25519, K_KEY_SLOT);
          end
        endcase
        case ((p + round) % 3)
          0: submit_ecc(p, OP_ECDSA_VERIFY, curve, K_WINDOW);
          1: submit_ecc(p, OP_ECDH, curve, K_BAD_SIZE);
          default: submit_ecc(p, OP_ECDSA_VERIFY, curve, K_READ_ERROR);
        endcase
        submit_ecc(p, OP_ECDSA_SIGN, curve, K_CORE_FAIL);
        submit_ecc(p, OP_X25519, CURVE_X25519, K_CORE_FAIL);
        submit_ecc(p, OP_ECDH, curve, K_CORE_FAIL);
        submit_ecc(p, OP_ECC_IMPORT, curve, K_CORE_FAIL);
        submit_ecc(p, OP_ECDSA_SIGN, curve, K_WRITE_ERROR);
        submit_ecc(p, OP_ECDSA_SIGN, curve, K_OK);
        ring_doorbell(p);
      end
      wait_all_done(200000);
      $display("qmgr: ECC round %0d done at cycle %0d", round, cycle);
    end
    if (installs_seen == 0) fail("no ECC import installed its record");

    // every ECC opcode against each validation outcome that applies to it
    begin
      opcode_e ecc_opcodes[5];
      ecc_opcodes = '{OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519, OP_ECC_IMPORT};
      for (int p = 0; p < PARTS; p++) begin
        foreach (ecc_opcodes[o]) begin
          opcode_e opcode;
          curve_e  curve;
          opcode = ecc_opcodes[o];
          curve  = (opcode == OP_X25519) ? CURVE_X25519 : curve_e'(8'(1 + (p + o) % 3));
          submit_ecc(p, opcode, curve, K_WRONG_CURVE);
          if (opcode != OP_ECDSA_VERIFY) submit_ecc(p, opcode, curve, K_KEY_SLOT);
          if (opcode != OP_ECDSA_VERIFY && opcode != OP_ECC_IMPORT) begin
            submit_ecc(p, opcode, curve, K_WRONG_RECORD);
          end
        end
        submit_ecc(p, OP_ECDSA_SIGN, CURVE_P521, K_DST1_WINDOW);
        submit_ecc(p, OP_ECDSA_SIGN, CURVE_P384, K_DST1_ALIGN);
        submit_ecc(p, OP_ECC_IMPORT, CURVE_X25519, K_IMPORT_RANGE);
        submit_ecc(p, OP_ECC_IMPORT, CURVE_P521, K_IMPORT_RANGE);
        submit_ecc(p, OP_ECDSA_VERIFY, CURVE_P256, K_OK);
        ring_doorbell(p);
      end
      wait_all_done(200000);
      $display("qmgr: ECC validation outcomes done at cycle %0d", cycle);
    end

    // key generation against every validation outcome, and its results through the writer
    begin
      curve_e keygen_curves[4];
      kind_e  rsa_kinds[10];
      kind_e  ecc_kinds[6];
      keygen_curves = '{CURVE_P256, CURVE_P384, CURVE_P521, CURVE_X25519};
      rsa_kinds = '{K_BAD_FIELD, K_WRONG_CURVE, K_BAD_SIZE, K_KEY_SLOT, K_IMPORT_RANGE, K_WINDOW,
                    K_DST0_WINDOW, K_READ_ERROR, K_WRITE_ERROR, K_CORE_FAIL};
      ecc_kinds = '{K_WRONG_CURVE, K_BAD_SIZE, K_KEY_SLOT, K_IMPORT_RANGE, K_DST0_WINDOW,
                    K_WRITE_ERROR};
      for (int p = 0; p < PARTS; p++) begin
        submit(p, OP_RSA_KEYGEN, 512, K_OK);
        submit(p, OP_RSA_KEYGEN, 1024, K_OK, 1'b1);
        foreach (rsa_kinds[k]) submit(p, OP_RSA_KEYGEN, 512, rsa_kinds[k]);
        foreach (keygen_curves[c]) submit_ecc(p, OP_ECC_KEYGEN, keygen_curves[c], K_OK, c == 1);
        foreach (ecc_kinds[k]) begin
          submit_ecc(p, OP_ECC_KEYGEN, keygen_curves[(p+k)%4], ecc_kinds[k]);
        end
        submit_ecc(p, OP_ECC_KEYGEN, CURVE_X25519, K_CORE_FAIL);
        ring_doorbell(p);
      end
      wait_all_done(200000);
      $display("qmgr: key generation outcomes done at cycle %0d", cycle);
    end

    // full-size job, staging region filled, operand and result bursts split at a page end
    submit(PB, OP_RSA_MODEXP, int'(CFG.max_operand_bits), K_OK, 1'b1);
    submit(PB, OP_RSA_MODEXP, int'(CFG.max_operand_bits), K_OK);
    submit(PC, OP_RSA_MR_ROUND, int'(CFG.max_operand_bits), K_OK, 1'b1);
    ring_doorbell(PB);
    ring_doorbell(PC);
    wait_all_done(100000);
    $display("qmgr: full-size jobs done at cycle %0d", cycle);

    // a completion write that fails while other jobs of the partition are in flight
    begin
      int unsigned first_tag;
      write_error_once[region(PC)+CQ_OFFSET+40'(ring_state[PC].cq_tail*16)] = 1'b1;
      for (int k = 0; k < 5; k++) submit(PC, OP_RSA_CRT_SIGN, 512, K_OK);
      for (int k = 0; k < 3; k++) submit(PD, OP_RSA_MODEXP, 512, K_OK);
      ring_doorbell(PC);
      ring_doorbell(PD);
      first_tag = 0;
      overflow_records = 0;
      auto_resume[PC] = 1'b0;
      wait_cycles(20);
      while (!(ring_state[PC].paused && part_inflight[PC] == '0 && ovf_fifo[PC].size() == 0)) begin
        @(posedge clk);
      end
      $display("qmgr: %0d records went to the overflow FIFO", overflow_records);
      if (overflow_records < 2) fail("records after the failed one missed the FIFO");
      if (ring_state[PC].pause_code != ST_WRITE_ERROR) fail("pause code of a failed record");
      auto_resume[PC] = 1'b1;
      wait_all_done(100000);
      if (ovf_fifo[PC].size() != 0) fail("overflow FIFO not emptied");
      $display("qmgr: failed completion write done at cycle %0d", cycle);
    end

    // descriptor ring outside the windows: blank records, one pause each
    ring_enable[PD] = 1'b0;
    wait_cycles(2);
    sq_base[PD] = region(PD) + OUTSIDE;
    doorbell[PD] = ring_idx_t'((sq_tail[PD] + 2) % (1 << RING_LOG2));
    ring_enable[PD] = 1'b1;
    expect_blank(PD, ST_WINDOW);
    expect_blank(PD, ST_WINDOW);
    sq_tail[PD] = (sq_tail[PD] + 2) % (1 << RING_LOG2);
    wait_all_done(20000);
    ring_enable[PD] = 1'b0;
    wait_cycles(2);
    sq_base[PD] = region(PD) + SQ_OFFSET;
    ring_enable[PD] = 1'b1;
    $display("qmgr: descriptor window violations done at cycle %0d", cycle);

    // partition reset with a result burst held in mid-flight
    begin
      int unsigned victim_tag;
      submit(PB, OP_RSA_MODEXP, int'(CFG.max_operand_bits), K_OK);
      victim_tag = tag_seq - 1;
      ring_doorbell(PB);
      // wait for the victim's first result beat, then hold WREADY low
      forever begin
        @(posedge clk);
        if (writes.size() > 0 && owner_of(
                writes[0].addr
            ) == PB && writes[0].beats > 8 && writes[0].got >= 2)
          break;
      end
      hold_wready = 1'b1;
      wait_cycles(3);
      part_reset[PB] <= 1'b1;
      reset_part = PB;
      reset_cycle = cycle;
      host_active[PB] = 1'b0;
      foreach (jobs[t]) if (jobs[t].part == PB && !jobs[t].done) jobs[t].lost = 1'b1;
      wait_cycles(30);
      if (part_idle[PB]) fail("partition idle while its burst is held");
      hold_wready = 1'b0;
      while (!part_idle[PB]) @(posedge clk);
      for (int c = 0; c < NC; c++) begin
        for (int s = 0; s < 2; s++) if (slot_busy[c][s]) fail("output slot kept after reset");
      end
      part_reset[PB] <= 1'b0;
      reset_part = -1;
      // the beat already on the bus when the reset came keeps its strobes
      if (reset_beats_nonzero > 1) fail("write beats with strobes after the partition reset");
      wait_cycles(2);

      // the same cores now serve another partition and the reset one again
      setup_partition(PB);
      wait_cycles(2);
      for (int k = 0; k < 4; k++) submit(PA, OP_RSA_MODEXP, 1024, K_OK);
      for (int k = 0; k < 2; k++) submit(PB, OP_RSA_CRT_SIGN, 512, K_OK);
      ring_doorbell(PA);
      ring_doorbell(PB);
      host_active[PB] = 1'b1;
      wait_all_done(100000);
      $display("qmgr: partition reset in mid burst done at cycle %0d", cycle);
    end

    // a doorbell while paused is kept and served after the resume; a resume while not paused
    // does nothing
    begin
      int unsigned fetches;
      resume_request[PC] = 1'b1;
      repeat (3) @(posedge clk);
      if (ring_state[PC].paused) fail("resume while not paused changed the state");
      auto_resume[PC] = 1'b0;
      submit(PC, OP_RSA_MODEXP, 512, K_BAD_OPCODE);
      ring_doorbell(PC);
      while (!ring_state[PC].paused) @(posedge clk);
      if (ring_state[PC].pause_code != ST_BAD_OPCODE) fail("pause code");
      submit(PC, OP_RSA_MODEXP, 512, K_OK);
      submit(PC, OP_RSA_MR_ROUND, 512, K_OK);
      ring_doorbell(PC);
      fetches = 0;
      for (int k = 0; k < 300; k++) begin
        @(posedge clk);
        if (arvalid && arready && owner_of(araddr) == PC) fetches++;
      end
      if (fetches != 0) fail("descriptor fetched while paused");
      if (!ring_state[PC].paused) fail("pause lost");
      auto_resume[PC] = 1'b1;
      wait_all_done(20000);
      $display("qmgr: doorbell while paused done at cycle %0d", cycle);
    end

    // validation pauses the ring at once: with its completion record held on the bus, a bad
    // descriptor still pauses the ring and stops the fetch of the one behind it
    begin
      int unsigned fetches;
      auto_resume[PC] = 1'b0;
      hold_wready = 1'b1;
      submit(PC, OP_RSA_MODEXP, 512, K_BAD_OPCODE);
      submit(PC, OP_RSA_MODEXP, 512, K_OK);
      ring_doorbell(PC);
      fetches = 0;
      for (int k = 0; k < 400; k++) begin
        @(posedge clk);
        if (arvalid && arready && owner_of(araddr) == PC) fetches++;
      end
      if (!ring_state[PC].paused) fail("bad descriptor did not pause the ring before its record");
      if (ring_state[PC].pause_code != ST_BAD_OPCODE) fail("pause code before the record");
      if (fetches != 1) fail($sformatf("%0d descriptor reads after a bad descriptor", fetches));

      // resume before the record is written, which must not pause the ring again
      resume_request[PC] = 1'b1;
      wait_cycles(3);
      if (ring_state[PC].paused) fail("resume with the record on the bus");
      hold_wready = 1'b0;
      wait_all_done(20000);
      if (ring_state[PC].paused) fail("the record of a bad descriptor paused the ring again");
      auto_resume[PC] = 1'b1;
      $display("qmgr: pause at validation done at cycle %0d", cycle);
    end

    // a ring with work waits at a quota of two and is fetched again as its jobs complete
    begin
      int unsigned held_cycles;
      int unsigned most_held;
      int unsigned start;
      part_cfg[PA] <= '{weight: 8'd1, quota: 4'd2};
      wait_cycles(2);
      for (int k = 0; k < 6; k++) submit(PA, OP_RSA_MODEXP, 1024, K_OK);
      ring_doorbell(PA);
      held_cycles = 0;
      most_held = 0;
      start = cycle;
      while (ring_state[PA].sq_head != ring_idx_t'(sq_tail[PA]) || part_inflight[PA] != '0) begin
        int unsigned held;
        @(posedge clk);
        held = int'(part_inflight[PA]) + int'(ovf_count[PA]);
        if (held > most_held) most_held = held;
        if (held == 2 && ring_state[PA].sq_head != ring_idx_t'(sq_tail[PA])) held_cycles++;
        if (cycle - start > 100000) begin
          fail("jobs at a quota of 2 did not complete");
          break;
        end
      end
      if (most_held > 2) fail($sformatf("%0d jobs held at a quota of 2", most_held));
      if (held_cycles == 0) fail("ring never waited at its quota");
      wait_all_done(100000);
      part_cfg[PA] <= '{weight: 8'd1, quota: 4'd8};
      wait_cycles(2);
      $display("qmgr: ring waited %0d cycles at its quota, done at cycle %0d", held_cycles, cycle);
    end

    // A long job holds the head of the staging ring while the jobs placed behind it finish and
    // their slots are fetched again, so placements outnumber the job slots.
    begin
      int unsigned held_tag;
      int unsigned later[$];
      int finished;
      int last_change;
      // The generation's record has no users, so it is placed before the verifies behind it.
      writer_hold = 1'b0;
      build_job(PA, OP_RSA_KEYGEN, 512, K_OK, 1'b0, held_tag);
      hold_tags[held_tag] = 1'b1;
      for (int k = 0; k < 24; k++) begin
        int unsigned tag;
        build_job(PA, OP_ECDSA_VERIFY, 0, K_OK, 1'b0, tag, CURVE_P256);
        later.push_back(tag);
      end
      ring_doorbell(PA);
      finished = 0;
      last_change = cycle;
      while (cycle - last_change < 5000) begin
        int count;
        @(posedge clk);
        count = 0;
        foreach (later[k]) if (jobs[later[k]].done) count++;
        if (count != finished) begin
          finished = count;
          last_change = cycle;
        end
      end
      $display("qmgr: %0d jobs finished behind a held ring head", finished);
      if (held_offers.size() != 1) fail("the long job's result was not held");
      // e and nine verifies of 20 words fit in the 192 words, a tenth would overlap e
      if (finished != 9) fail("jobs placed behind the held ring head");
      while (held_offers.size() > 0) offers.push_back(held_offers.pop_front());
      hold_tags.delete();
      writer_hold = 1'b1;
      wait_all_done(100000);
      $display("qmgr: held ring head done at cycle %0d", cycle);
    end

    // Zeroizations whose records stay in use wait beside the others: the partition's later jobs,
    // and another partition's zeroizations, complete meanwhile.
    begin
      int unsigned waiting[$];
      int unsigned others[$];
      int unsigned tag;
      zero_blocked[PA] = 1'b1;
      for (int k = 0; k < 3; k++) begin
        build_job(PA, OP_KEY_ZEROIZE, 0, K_OK, 1'b0, tag);
        waiting.push_back(tag);
      end
      build_job(PA, OP_RSA_MODEXP, 512, K_OK, 1'b0, tag);
      others.push_back(tag);
      for (int p = 0; p < PARTS; p++) begin
        if (p != PA) begin
          build_job(p, OP_KEY_ZEROIZE, 0, K_OK, 1'b0, tag);
          others.push_back(tag);
          build_job(p, OP_KEY_ZEROIZE, 0, K_OK, 1'b0, tag);
          others.push_back(tag);
          build_job(p, OP_RSA_CRT_SIGN, 512, K_OK, 1'b0, tag);
          others.push_back(tag);
          ring_doorbell(p);
        end
      end
      ring_doorbell(PA);
      wait_cycles(6000);
      foreach (others[k]) if (!jobs[others[k]].done) fail("job held behind a waiting zeroization");
      foreach (waiting[k]) if (jobs[waiting[k]].done) fail("zeroization of a record in use ended");

      // the waiting zeroizations outlive a partition reset and run with no completion, and the
      // partition works again after it
      part_reset[PA] <= 1'b1;
      reset_part = PA;
      reset_cycle = cycle;
      host_active[PA] = 1'b0;
      foreach (jobs[t]) if (jobs[t].part == PA && !jobs[t].done) jobs[t].lost = 1'b1;
      wait_cycles(2);
      while (!part_idle[PA]) @(posedge clk);
      part_reset[PA] <= 1'b0;
      reset_part = -1;
      wait_cycles(2);
      zero_blocked.delete();
      setup_partition(PA);
      wait_cycles(2);
      submit(PA, OP_KEY_ZEROIZE, 0, K_OK);
      submit(PA, OP_RSA_MODEXP, 512, K_OK);
      ring_doorbell(PA);
      host_active[PA] = 1'b1;
      wait_all_done(20000);
      $display("qmgr: zeroizations beside a waiting one done at cycle %0d", cycle);
    end

    // A partition reset while its KEY_ZEROIZE waits for the record's users. The claim has cleared
    // the record's valid bit, so no later KEY_ZEROIZE can name it, and the zeroization must still
    // reach the key store.
    begin
      int unsigned tag;
      zero_blocked[PB] = 1'b1;
      build_job(PB, OP_KEY_ZEROIZE, 0, K_OK, 1'b0, tag);
      ring_doorbell(PB);
      while (dut.u_zero.wait_q[PB] == '0) @(posedge clk);
      wait_cycles(20);
      part_reset[PB] <= 1'b1;
      reset_part = PB;
      reset_cycle = cycle;
      reset_zero_offers = 0;
      host_active[PB] = 1'b0;
      foreach (jobs[t]) if (jobs[t].part == PB && !jobs[t].done) jobs[t].lost = 1'b1;
      wait_cycles(200);
      zero_blocked.delete();
      for (int k = 0; k < 2000 && !part_idle[PB]; k++) @(posedge clk);
      if (!part_idle[PB]) fail("partition not idle after the reset");
      setup_partition(PB);
      wait_cycles(2);
      part_reset[PB] <= 1'b0;
      wait_cycles(200);
      reset_part = -1;
      if (reset_zero_offers == 0) fail("claimed zeroization dropped by the partition reset");
      host_active[PB] = 1'b1;
      wait_cycles(2);
      $display("qmgr: reset beside a waiting zeroization done at cycle %0d", cycle);
    end

    // A partition reset in the cycle the key store tests a signature's header lookup. The
    // validator is idle when the answer comes, and gives the granted claim back in that cycle.
    begin
      int unsigned tag;
      bit given_back = 1'b0;
      build_job(PB, OP_RSA_CRT_SIGN, 512, K_OK, 1'b0, tag);
      ring_doorbell(PB);
      for (int k = 0; k < 2000 && dut.u_validate.state_q != 3'd3; k++) @(negedge clk);
      if (dut.u_validate.state_q != 3'd3) fail("signature never reached its header lookup");
      @(posedge clk);
      part_reset[PB] <= 1'b1;
      reset_part = PB;
      reset_cycle = cycle;
      host_active[PB] = 1'b0;
      foreach (jobs[t]) if (jobs[t].part == PB && !jobs[t].done) jobs[t].lost = 1'b1;
      @(negedge clk);
      if (dut.u_validate.state_q != 3'd4) begin
        fail("reset not seen while the key store tests the lookup");
      end
      for (int k = 0; k < 3; k++) begin
        @(negedge clk);
        if (key_release.valid && key_release.claim == KEY_CLAIM_USE) given_back = 1'b1;
      end
      if (!given_back) fail("claim granted beside a partition reset not given back");
      for (int k = 0; k < 2000 && !part_idle[PB]; k++) @(posedge clk);
      if (!part_idle[PB]) fail("partition not idle after the reset");
      setup_partition(PB);
      wait_cycles(2);
      part_reset[PB] <= 1'b0;
      reset_part = -1;
      wait_cycles(2);
      host_active[PB] = 1'b1;
      $display("qmgr: reset beside a header lookup done at cycle %0d", cycle);
    end

    // An import waits for a signature held on its record. The partition's later jobs are fetched,
    // validated, staged and complete meanwhile, and a signature validated after the import finds
    // the record being written. Then a long job holds the staging region while later jobs fill
    // it, and the import, free once the signature ends, is placed ahead of them.
    begin
      int unsigned user_tag;
      int unsigned import_tag;
      int unsigned long_tag;
      int unsigned tag;
      int unsigned later[$];
      int unsigned start;
      int left;
      writer_hold = 1'b0;
      stub_holds  = 1'b1;
      build_job(PA, OP_RSA_CRT_SIGN, 512, K_OK, 1'b0, user_tag);
      hold_tags[user_tag] = 1'b1;
      build_job(PA, OP_RSA_MR_ROUND, 512, K_OK, 1'b0, long_tag);
      hold_tags[long_tag] = 1'b1;
      // These two free their entries early, so jobs that pass the import take entries below its
      // own.
      for (int k = 0; k < 2; k++) begin
        build_job(PA, OP_RSA_MR_ROUND, 512, K_OK, 1'b0, tag);
        later.push_back(tag);
      end
      build_job(PA, OP_RSA_IMPORT, 512, K_OK, 1'b0, import_tag);
      for (int k = 0; k < 9; k++) begin
        case (k % 3)
          0: build_job(PA, OP_RSA_MODEXP, 512, K_OK, 1'b0, tag);
          1: build_job(PA, OP_RSA_MR_ROUND, 512, K_OK, 1'b0, tag);
          default: build_job(PA, OP_RSA_CRT_SIGN, 512, K_KEY_STATE, 1'b0, tag);
        endcase
        later.push_back(tag);
      end
      writers_passed = 0;
      ring_doorbell(PA);
      start = cycle;
      do begin
        @(posedge clk);
        left = 0;
        foreach (later[k]) if (!jobs[later[k]].done) left++;
      end while (left != 0 && cycle - start < 30000);
      if (left != 0) fail($sformatf("%0d jobs held behind a waiting import", left));
      if (jobs[import_tag].done || jobs[user_tag].done) fail("the import or its user ended early");
      if (dut.writer_wait_q[PA] == '0) fail("the import does not wait for its record");
      if (!write_held.exists(PA * KEY_SLOTS_PER_PART)) fail("the import's claim was given back");
      if (writers_passed == 0) fail("no job was placed ahead of the waiting import");

      // Later jobs fill the staging region, which is freed in placement order, so the last ones
      // wait for room behind the held jobs. The signature ends and frees the import, which then
      // waits for room beside them and is placed first once the long job ends.
      for (int k = 0; k < 5; k++) build_job(PA, OP_RSA_MODEXP, 512, K_OK, 1'b0, tag);
      ring_doorbell(PA);
      wait_cycles(3000);
      begin
        result_t kept[$];
        foreach (held_offers[k]) begin
          if (int'(held_offers[k].charged) == charge_of(user_tag)) offers.push_back(held_offers[k]);
          else kept.push_back(held_offers[k]);
        end
        held_offers = kept;
      end
      start = cycle;
      while (dut.writer_wait_q[PA] != '0 && cycle - start < 5000) @(posedge clk);
      if (dut.writer_wait_q[PA] != '0) fail("the import still waits after its user ended");
      wait_cycles(200);
      if (jobs[import_tag].done) fail("the import was placed while the long job held the room");
      while (held_offers.size() > 0) offers.push_back(held_offers.pop_front());
      hold_tags.delete();
      wait_all_done(20000);
      if (record_cycle[import_tag] <= record_cycle[user_tag]) fail("import ended before its user");
      if (write_held.size() != 0) fail("a write claim outlived its import");
      stub_holds  = 1'b0;
      writer_hold = 1'b1;
      $display("qmgr: later jobs beside a waiting import done at cycle %0d", cycle);
    end

    // A partition reset while its import waits and later jobs of the partition are staged and
    // run. Every job of the partition ends once with no record, the import's entry and wait are
    // gone, and another partition's jobs complete undisturbed.
    begin
      int unsigned user_tag;
      int unsigned import_tag;
      int unsigned tag;
      int unsigned start;
      int unsigned free_import;
      bit staged_beside;
      writer_hold = 1'b0;
      stub_holds  = 1'b1;
      build_job(PB, OP_RSA_CRT_SIGN, 512, K_OK, 1'b0, user_tag);
      hold_tags[user_tag] = 1'b1;
      build_job(PB, OP_RSA_IMPORT, 512, K_OK, 1'b0, import_tag);
      // a second import, of a free record and in a higher job entry, is not held behind the first
      build_job(PB, OP_ECC_IMPORT, 0, K_OK, 1'b0, free_import, CURVE_P256);
      for (int k = 0; k < 6; k++) build_job(PC, OP_RSA_MODEXP, 1024, K_OK, 1'b0, tag);
      ring_doorbell(PB);
      start = cycle;
      while (!jobs[free_import].done && cycle - start < 20000) @(posedge clk);
      if (!jobs[free_import].done) fail("an import of a free record waits behind another import");

      // the reset comes once a later job of the partition is staged or on a core
      for (int k = 0; k < 4; k++) build_job(PB, OP_RSA_MODEXP, 1024, K_OK, 1'b0, tag);
      ring_doorbell(PB);
      ring_doorbell(PC);
      start = cycle;
      do begin
        @(posedge clk);
        staged_beside = 1'b0;
        for (int j = 0; j < 8; j++) begin
          int key;
          key = PB * 16 + j;
          if (dut.state_q[PB][j] inside {srg_qmgr_pkg::JOB_READ, srg_qmgr_pkg::JOB_READY,
                                         srg_qmgr_pkg::JOB_RUN}
              && validated_tag.exists(key) && validated_tag[key] != user_tag) begin
            staged_beside = 1'b1;
          end
        end
      end while (!(staged_beside && dut.writer_wait_q[PB] != '0) && cycle - start < 20000);
      if (!staged_beside || dut.writer_wait_q[PB] == '0) begin
        fail("no later job beside the waiting import");
      end
      wait_cycles(10);

      part_reset[PB] <= 1'b1;
      reset_part = PB;
      reset_cycle = cycle;
      host_active[PB] = 1'b0;
      foreach (jobs[t]) if (jobs[t].part == PB && !jobs[t].done) jobs[t].lost = 1'b1;
      installs_expected.delete(PB * KEY_SLOTS_PER_PART);
      begin
        result_t kept[$];
        // as the guard does for a reset partition, results never handed over free their slots
        foreach (held_offers[k]) begin
          if (int'(held_offers[k].part) != PB) kept.push_back(held_offers[k]);
          else if (held_offers[k].has_data) begin
            slot_busy[held_offers[k].core][held_offers[k].slot] = 1'b0;
          end
        end
        held_offers = kept;
      end
      wait_cycles(2);
      while (!part_idle[PB]) begin
        @(posedge clk);
        if (key_done.valid && int'(key_done.slot) / KEY_SLOTS_PER_PART == PB) begin
          fail("a job of the reset partition gave its claim back");
        end
      end
      if (dut.writer_wait_q[PB] != '0) fail("the import still waits after the reset");
      if (part_inflight[PB] != '0) fail("job entries kept after the reset");
      // the register file holds a reset for longer than the queue manager alone needs
      wait_cycles(4);
      part_reset[PB] <= 1'b0;
      reset_part = -1;
      wait_cycles(2);
      hold_tags.delete();
      if (write_held.size() != 0) fail("the reset partition's write claim was kept");

      // the partition imports over the same record again and signs with it, and the other
      // partition is done
      setup_partition(PB);
      wait_cycles(2);
      build_job(PB, OP_RSA_IMPORT, 512, K_OK, 1'b0, import_tag);
      ring_doorbell(PB);
      host_active[PB] = 1'b1;
      wait_all_done(40000);
      build_job(PB, OP_RSA_CRT_SIGN, 512, K_OK, 1'b0, tag);
      ring_doorbell(PB);
      wait_all_done(20000);
      stub_holds  = 1'b0;
      writer_hold = 1'b1;
      $display("qmgr: partition reset beside a waiting import done at cycle %0d", cycle);
    end

    // A window narrowed by management after validation: the result write fails its window check
    // in the writer, the job completes with WINDOW and its charge, the ring pauses, and the
    // buffer keeps its old contents.
    begin
      int unsigned moved_tag;
      int unsigned start;
      wait_all_done(20000);
      auto_resume[PC] = 1'b0;
      while (ring_state[PC].paused) @(posedge clk);
      build_job(PC, OP_RSA_MODEXP, int'(CFG.max_operand_bits), K_OK, 1'b0, moved_tag);
      jobs[moved_tag].status = ST_WINDOW;
      hold_tags[moved_tag] = 1'b1;
      watch_base = jobs[moved_tag].dst;
      watch_limit = jobs[moved_tag].dst + 40'(jobs[moved_tag].dst_words * 8) - 1;
      watch_bursts = 0;
      ring_doorbell(PC);
      start = cycle;
      while (held_offers.size() == 0 && cycle - start < 20000) @(posedge clk);
      if (held_offers.size() != 1) fail("the job's result was not held at the core");
      if (ring_state[PC].paused) fail("ring paused before the window moved");

      // the window now ends below the results, rings and operands stay inside it
      windows[PC][0] <= '{
          base: region(PC),
          limit: region(PC) + RESULT_OFFSET - 1,
          read: 1'b1,
          write: 1'b1
      };
      wait_cycles(2);
      while (held_offers.size() > 0) offers.push_back(held_offers.pop_front());
      hold_tags.delete();
      start = cycle;
      while (!jobs[moved_tag].done && cycle - start < 20000) @(posedge clk);
      if (!jobs[moved_tag].done) fail("the job of the moved window never completed");
      wait_cycles(4);
      if (!ring_state[PC].paused) fail("ring not paused by the moved window");
      else if (ring_state[PC].pause_code != ST_WINDOW) begin
        fail($sformatf("pause code %s after the moved window", ring_state[PC].pause_code.name()));
      end
      if (watch_bursts != 0) fail($sformatf("%0d result bursts after the window moved",
                                            watch_bursts));

      // the window back, and the ring works again
      windows[PC][0] <= '{
          base: region(PC),
          limit: region(PC) + WINDOW_SIZE - 1,
          read: 1'b1,
          write: 1'b1
      };
      wait_cycles(2);
      auto_resume[PC] = 1'b1;
      submit(PC, OP_RSA_MODEXP, 512, K_OK);
      ring_doorbell(PC);
      wait_all_done(20000);
      watch_base  = '1;
      watch_limit = '0;
      $display("qmgr: window moved after validation done at cycle %0d", cycle);
    end

    // One partition at a quota of one, every other ring disabled and the windows held, as the
    // window proof's environment keeps them. A mix of jobs and errors runs under its invariants,
    // while work waits on a disabled ring until the rule ends.
    begin
      bit enabled[NP];
      part_cfg_t settings[NP];
      bit busy;
      int unsigned start;
      ring_idx_t waiting_head;
      wait_all_done(20000);
      for (int p = 0; p < NP; p++) begin
        enabled[p] = ring_enable[p];
        settings[p] = part_cfg[p];
        if (p != PA) ring_enable[p] = 1'b0;
        part_cfg[p] <= '{weight: 8'd1, quota: 4'd1};
      end
      start = cycle;
      do begin
        @(posedge clk);
        busy = 1'b0;
        for (int p = 0; p < NP; p++) begin
          if (part_inflight[p] != '0 || ovf_count[p] != '0) busy = 1'b1;
          for (int j = 0; j < 8; j++) if (dut.state_q[p][j] != srg_qmgr_pkg::JOB_FREE) busy = 1'b1;
        end
      end while (busy && cycle - start < 20000);
      if (busy) fail("partitions still busy before the window rule");
      wait_cycles(4);
      window_part = part_id_t'(PA);
      window_rule = 1'b1;
      waiting_head = ring_state[PB].sq_head;
      submit(PB, OP_RSA_MODEXP, 512, K_OK);
      submit(PB, OP_RSA_CRT_SIGN, 512, K_OK);
      ring_doorbell(PB);
      for (int round = 0; round < 2; round++) begin
        submit(PA, OP_RSA_MODEXP, 512, K_OK);
        submit(PA, OP_RSA_CRT_SIGN, 512, K_OK, round == 1);
        submit(PA, OP_RSA_MR_ROUND, 512, K_OK);
        submit(PA, OP_RSA_MODEXP, 512, K_WINDOW);
        submit(PA, OP_RSA_MODEXP, 1024, K_OK);
        submit(PA, OP_RSA_MR_ROUND, 512, K_READ_ERROR);
        submit(PA, OP_RSA_CRT_SIGN, 512, K_WRITE_ERROR);
        submit(PA, OP_RSA_MODEXP, 512, K_BAD_OPCODE);
        submit(PA, OP_KEY_ZEROIZE, 0, K_OK);
        submit_ecc(PA, OP_ECDSA_SIGN, CURVE_P256, K_OK, round == 1);
        submit_ecc(PA, OP_ECDSA_VERIFY, CURVE_P256, K_OK);
        submit(PA, OP_RSA_MODEXP, int'(CFG.max_operand_bits), K_OK, round == 0);
        ring_doorbell(PA);
        start = cycle;
        do begin
          @(posedge clk);
          busy = 1'b0;
          foreach (jobs[t]) if (jobs[t].part == PA && !jobs[t].done && !jobs[t].lost) busy = 1'b1;
        end while (busy && cycle - start < 100000);
        if (busy) fail("jobs under the window rule did not complete");
      end
      if (ring_state[PB].sq_head != waiting_head) fail("a disabled ring was fetched");
      window_rule = 1'b0;
      for (int p = 0; p < NP; p++) begin
        ring_enable[p] = enabled[p];
        part_cfg[p] <= settings[p];
      end
      wait_all_done(20000);
      $display("qmgr: window rule held to cycle %0d, %0d reads, %0d writes, %0d records checked",
               cycle, u_window_props.reads_checked, u_window_props.writes_checked,
               u_window_props.records_checked);
    end

    // FINAL CHECKS
    wait_cycles(200);
    foreach (jobs[t]) begin
      job_info_t info;
      info = jobs[t];
      if (info.lost) continue;
      for (int i = 0; i < info.dst_words + info.dst1_words; i++) begin
        logic [63:0] expected;
        logic [39:0] addr;
        addr = (i < info.dst_words) ? info.dst + 40'(i * 8)
                                    : info.dst1 + 40'((i - info.dst_words) * 8);
        if (info.status == ST_OK) expected = result_word(t, staged_word(info, i), i);
        else if (info.status == ST_WRITE_ERROR) continue;
        else expected = 64'hFEED_FACE_0000_0000 | 64'(i < info.dst_words ? i : i - info.dst_words);
        if (mem_read(addr) != expected) begin
          fail($sformatf(
               "tag %h %s result word %0d is %h, expected %h",
               t,
               info.status.name(),
               i,
               mem_read(
                   addr
               ),
               expected
               ));
        end
      end
    end
    foreach (installs_expected[s]) begin
      if (installs_expected[s].size() != 0) fail($sformatf("no install at slot %0d", s));
    end
    foreach (key_uses[s]) if (key_uses[s] != 0) fail($sformatf("key slot %0d use count", s));
    for (int p = 0; p < NP; p++) begin
      if (part_inflight[p] != '0) fail($sformatf("partition %0d still has jobs", p));
    end
    if (max_outstanding_reads < 2) fail("reads never overlapped");
    if (writers_staged == 0) fail("no import or generation was staged");
    $display("qmgr: %0d jobs run on cores, up to %0d reads outstanding", jobs_run,
             max_outstanding_reads);
    if (errors == 0) $display("qmgr: PASS");
    else $error("qmgr: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
