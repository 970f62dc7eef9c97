`timescale 1ns / 1ps

module tb_gate;

  import srg_pkg::*;

  localparam srg_cfg_t CFG = SRG_LAYOUT_CFG;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned RESET_CYCLES = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [39:0] REGION = 40'h1_0000_0000;  // window 0 of partition 0
  localparam logic [39:0] REGION_LIMIT = REGION + 40'hF_FFFF;
  localparam logic [39:0] SQ_BASE = REGION;
  localparam logic [39:0] CQ_BASE = REGION + 40'h1000;
  localparam logic [39:0] SRC_BASE = REGION + 40'h1_0000;
  localparam logic [39:0] DST_BASE = REGION + 40'h2_0000;
  localparam host_word_t DST_FILL = 64'hF11F_F11F_0000_0000;

  // CLOCK AND WATCHDOG
  // The testbench drives inputs at the falling edge and samples outputs 1 ns later, so gate
  // models without delays never race it at the rising edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("gate: watchdog after %0d cycles", cycle);
      $fatal(1, "gate: FAIL (watchdog)");
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("gate: ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_equal(string name, logic [511:0] seen, logic [511:0] expected);
    if (seen !== expected) fail($sformatf("%s is %0h, expected %0h", name, seen, expected));
    else checks++;
  endfunction

  // DUT
  logic                    apb_psel = 1'b0;
  logic                    apb_penable = 1'b0;
  logic                    apb_pwrite = 1'b0;
  logic [  APB_ADDR_W-1:0] apb_paddr = '0;
  logic [  REG_DATA_W-1:0] apb_pwdata = '0;
  logic [             3:0] apb_pstrb = '0;
  logic                    apb_pready;
  logic [  REG_DATA_W-1:0] apb_prdata;
  logic                    apb_pslverr;

  logic                    axil_awvalid = 1'b0;
  logic                    axil_awready;
  logic [ PAGE_ADDR_W-1:0] axil_awaddr = '0;
  logic                    axil_wvalid = 1'b0;
  logic                    axil_wready;
  logic [  REG_DATA_W-1:0] axil_wdata = '0;
  logic [             3:0] axil_wstrb = '0;
  logic                    axil_bvalid;
  logic                    axil_bready = 1'b0;
  logic [             1:0] axil_bresp;
  logic                    axil_arvalid = 1'b0;
  logic                    axil_arready;
  logic [ PAGE_ADDR_W-1:0] axil_araddr = '0;
  logic                    axil_rvalid;
  logic                    axil_rready = 1'b0;
  logic [  REG_DATA_W-1:0] axil_rdata;
  logic [             1:0] axil_rresp;

  logic                    m_awvalid;
  logic                    m_awready = 1'b0;
  logic [    AXI_ID_W-1:0] m_awid;
  logic [  AXI_ADDR_W-1:0] m_awaddr;
  logic [             7:0] m_awlen;
  logic [             2:0] m_awsize;
  logic [             1:0] m_awburst;
  logic [             3:0] m_awcache;
  logic [             2:0] m_awprot;
  logic                    m_wvalid;
  logic                    m_wready = 1'b0;
  logic [  AXI_DATA_W-1:0] m_wdata;
  logic [             7:0] m_wstrb;
  logic                    m_wlast;
  logic                    m_bvalid = 1'b0;
  logic                    m_bready;
  logic [    AXI_ID_W-1:0] m_bid = '0;
  logic [             1:0] m_bresp = '0;
  logic                    m_arvalid;
  logic                    m_arready = 1'b0;
  logic [    AXI_ID_W-1:0] m_arid;
  logic [  AXI_ADDR_W-1:0] m_araddr;
  logic [             7:0] m_arlen;
  logic [             2:0] m_arsize;
  logic [             1:0] m_arburst;
  logic [             3:0] m_arcache;
  logic [             2:0] m_arprot;
  logic                    m_rvalid = 1'b0;
  logic                    m_rready;
  logic [    AXI_ID_W-1:0] m_rid = '0;
  logic [  AXI_DATA_W-1:0] m_rdata = '0;
  logic [             1:0] m_rresp = '0;
  logic                    m_rlast = 1'b0;

  logic                    entropy_valid = 1'b0;
  logic                    entropy_ready;
  host_word_t              entropy_data = '0;
  logic [          NP-1:0] irq;
  logic                    alarm;

  srg_top
`ifndef GATE_NETLIST
  #(
      .CFG(CFG)
  )
`endif
  u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .apb_psel_i           (apb_psel),
      .apb_penable_i        (apb_penable),
      .apb_pwrite_i         (apb_pwrite),
      .apb_paddr_i          (apb_paddr),
      .apb_pwdata_i         (apb_pwdata),
      .apb_pstrb_i          (apb_pstrb),
      .apb_pprot_i          (3'b000),
      .apb_pready_o         (apb_pready),
      .apb_prdata_o         (apb_prdata),
      .apb_pslverr_o        (apb_pslverr),
      .s_axil_awvalid_i     (axil_awvalid),
      .s_axil_awready_o     (axil_awready),
      .s_axil_awaddr_i      (axil_awaddr),
      .s_axil_awprot_i      (3'b000),
      .s_axil_wvalid_i      (axil_wvalid),
      .s_axil_wready_o      (axil_wready),
      .s_axil_wdata_i       (axil_wdata),
      .s_axil_wstrb_i       (axil_wstrb),
      .s_axil_bvalid_o      (axil_bvalid),
      .s_axil_bready_i      (axil_bready),
      .s_axil_bresp_o       (axil_bresp),
      .s_axil_arvalid_i     (axil_arvalid),
      .s_axil_arready_o     (axil_arready),
      .s_axil_araddr_i      (axil_araddr),
      .s_axil_arprot_i      (3'b000),
      .s_axil_rvalid_o      (axil_rvalid),
      .s_axil_rready_i      (axil_rready),
      .s_axil_rdata_o       (axil_rdata),
      .s_axil_rresp_o       (axil_rresp),
      .m_axi_awvalid_o      (m_awvalid),
      .m_axi_awready_i      (m_awready),
      .m_axi_awid_o         (m_awid),
      .m_axi_awaddr_o       (m_awaddr),
      .m_axi_awlen_o        (m_awlen),
      .m_axi_awsize_o       (m_awsize),
      .m_axi_awburst_o      (m_awburst),
      .m_axi_awcache_o      (m_awcache),
      .m_axi_awprot_o       (m_awprot),
      .m_axi_wvalid_o       (m_wvalid),
      .m_axi_wready_i       (m_wready),
      .m_axi_wdata_o        (m_wdata),
      .m_axi_wstrb_o        (m_wstrb),
      .m_axi_wlast_o        (m_wlast),
      .m_axi_bvalid_i       (m_bvalid),
      .m_axi_bready_o       (m_bready),
      .m_axi_bid_i          (m_bid),
      .m_axi_bresp_i        (m_bresp),
      .m_axi_arvalid_o      (m_arvalid),
      .m_axi_arready_i      (m_arready),
      .m_axi_arid_o         (m_arid),
      .m_axi_araddr_o       (m_araddr),
      .m_axi_arlen_o        (m_arlen),
      .m_axi_arsize_o       (m_arsize),
      .m_axi_arburst_o      (m_arburst),
      .m_axi_arcache_o      (m_arcache),
      .m_axi_arprot_o       (m_arprot),
      .m_axi_rvalid_i       (m_rvalid),
      .m_axi_rready_o       (m_rready),
      .m_axi_rid_i          (m_rid),
      .m_axi_rdata_i        (m_rdata),
      .m_axi_rresp_i        (m_rresp),
      .m_axi_rlast_i        (m_rlast),
      .entropy_valid_i      (entropy_valid),
      .entropy_ready_o      (entropy_ready),
      .entropy_data_i       (entropy_data),
      .entropy_health_fail_i(1'b0),
      .irq_o                (irq),
      .alarm_o              (alarm)
  );

  // OUTPUT CHECKS
  // Handshake and interrupt outputs must be known on every cycle and low during reset, and a
  // data output must be known while its valid is high.
  logic [15:0] controls;
  assign controls = {
    apb_pready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    entropy_ready,
    irq,
    alarm
  };

  int unknown_reports = 0;

  function automatic void known(string name, logic [511:0] value, bit condition = 1'b1);
    if (condition && $isunknown(value) && unknown_reports < 10) begin
      unknown_reports++;
      fail($sformatf("%s holds an unknown bit (%0h)", name, value));
    end
  endfunction

  bit reset_checked = 1'b0;

  always @(negedge clk) begin
    #1;
    known("a handshake or interrupt output", 512'(controls));
    if (!rst_n && controls !== '0) fail($sformatf("outputs %04h active in reset", controls));
    if (!rst_n) reset_checked = 1'b1;
    if (rst_n) begin
      known("PRDATA", 512'({apb_prdata, apb_pslverr}), apb_psel && apb_penable && apb_pready);
      known("BRESP of the page port", 512'(axil_bresp), axil_bvalid);
      known("RDATA of the page port", 512'({axil_rdata, axil_rresp}), axil_rvalid);
      known("AW of the manager", 512'({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst}), m_awvalid);
      known("W of the manager", 512'({m_wdata, m_wstrb, m_wlast}), m_wvalid);
      known("AR of the manager", 512'({m_arid, m_araddr, m_arlen, m_arsize, m_arburst}),
            m_arvalid);
    end
  end

  // APB4 MASTER
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (apb_pready !== 1'b1 && waits < 100) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (apb_pready !== 1'b1) fail($sformatf("APB %03h: no PREADY", addr));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr) fail($sformatf("APB write %03h: PSLVERR", addr));
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    bit slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("APB read %03h: PSLVERR", addr));
    expect_equal(name, 512'(data), 512'(expected));
  endtask

  // AXI4-LITE MASTER
  task automatic page_write(int p, logic [11:0] offset, logic [31:0] data);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int waits = 0;
    @(negedge clk);
    axil_awvalid = 1'b1;
    axil_awaddr = 15'(p * 4096) + 15'(offset);
    axil_wvalid = 1'b1;
    axil_wdata = data;
    axil_wstrb = 4'hF;
    axil_bready = 1'b1;
    #1;
    while (!(address_done && data_done && axil_bvalid === 1'b1) && waits < 100) begin
      if (axil_awvalid && axil_awready === 1'b1) address_done = 1'b1;
      if (axil_wvalid && axil_wready === 1'b1) data_done = 1'b1;
      @(negedge clk);
      if (address_done) axil_awvalid = 1'b0;
      if (data_done) axil_wvalid = 1'b0;
      #1;
      waits++;
    end
    if (waits >= 100) fail($sformatf("page %0d write %03h: no response", p, offset));
    else if (axil_bresp !== 2'b00)
      fail($sformatf("page %0d write %03h: response %0d", p, offset, axil_bresp));
    @(negedge clk);
    axil_bready = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
  endtask

  task automatic page_read(int p, logic [11:0] offset, output logic [31:0] data);
    int waits = 0;
    @(negedge clk);
    axil_arvalid = 1'b1;
    axil_araddr = 15'(p * 4096) + 15'(offset);
    axil_rready = 1'b0;
    #1;
    while (axil_arready !== 1'b1 && waits < 100) begin
      @(negedge clk);
      #1;
      waits++;
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_rready = 1'b1;
    #1;
    while (axil_rvalid !== 1'b1 && waits < 100) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (waits >= 100) fail($sformatf("page %0d read %03h: no response", p, offset));
    else if (axil_rresp !== 2'b00)
      fail($sformatf("page %0d read %03h: response %0d", p, offset, axil_rresp));
    data = axil_rdata;
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  task automatic page_expect(int p, logic [11:0] offset, logic [31:0] expected, string name);
    logic [31:0] data;
    page_read(p, offset, data);
    expect_equal($sformatf("page %0d %s", p, name), 512'(data), 512'(expected));
  endtask

  // HOST MEMORY
  // Every burst is answered at once with an OKAY response, and reads of unwritten words give 0.
  host_word_t memory[bit [36:0]];

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [39:0]         addr;
    int                  beats;
  } burst_t;

  typedef struct {
    host_word_t data;
    logic [7:0] strobe;
  } beat_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  beat_t  beat_queue[$];
  logic [AXI_ID_W-1:0] response_queue[$];
  int read_beat = 0;
  int bursts_read = 0;
  int bursts_written = 0;

  function automatic host_word_t memory_read(logic [39:0] addr);
    return memory.exists(addr[39:3]) ? memory[addr[39:3]] : '0;
  endfunction

  function automatic void memory_write(logic [39:0] addr, host_word_t data, logic [7:0] strobe);
    host_word_t word = memory_read(addr);
    for (int i = 0; i < 8; i++) if (strobe[i]) word[8*i+:8] = data[8*i+:8];
    memory[addr[39:3]] = word;
  endfunction

  always @(negedge clk) begin
    m_arready = rst_n;
    m_awready = rst_n;
    m_wready  = rst_n;
    m_rvalid  = read_queue.size() != 0;
    if (m_rvalid) begin
      m_rid   = read_queue[0].id;
      m_rdata = memory_read(read_queue[0].addr + 40'(8 * read_beat));
      m_rlast = read_beat == read_queue[0].beats - 1;
    end
    m_bvalid = response_queue.size() != 0;
    if (m_bvalid) m_bid = response_queue[0];
    #1;

    if (m_arvalid === 1'b1 && m_arready) begin
      read_queue.push_back('{id: m_arid, addr: m_araddr, beats: int'(m_arlen) + 1});
      bursts_read++;
    end
    if (m_rvalid && m_rready === 1'b1) begin
      if (read_beat == read_queue[0].beats - 1) begin
        void'(read_queue.pop_front());
        read_beat = 0;
      end else read_beat++;
    end
    if (m_awvalid === 1'b1 && m_awready)
      write_queue.push_back('{id: m_awid, addr: m_awaddr, beats: int'(m_awlen) + 1});
    if (m_wvalid === 1'b1 && m_wready) beat_queue.push_back('{data: m_wdata, strobe: m_wstrb});
    if (write_queue.size() != 0 && beat_queue.size() >= write_queue[0].beats) begin
      burst_t burst;
      burst = write_queue.pop_front();
      for (int i = 0; i < burst.beats; i++) begin
        beat_t beat;
        beat = beat_queue.pop_front();
        memory_write(burst.addr + 40'(8 * i), beat.data, beat.strobe);
      end
      response_queue.push_back(burst.id);
      bursts_written++;
    end
    if (m_bvalid && m_bready === 1'b1) void'(response_queue.pop_front());
  end

  // ENTROPY SOURCE
  // A word is held until it is taken.
  bit entropy_taken = 1'b0;

  always @(negedge clk) begin
    if (entropy_taken || !entropy_valid) begin
      entropy_valid = rst_n;
      entropy_data  = {$urandom, $urandom};
    end
    #1;
    entropy_taken = entropy_valid && entropy_ready === 1'b1;
  end

  // CASE
  int bits;
  int exp_bits;
  logic [511:0] base;
  logic [511:0] exponent;
  logic [511:0] modulus;
  logic [511:0] expected_result;

  task automatic load_case(string path);
    int stream = $fopen(path, "r");
    if (stream == 0) $fatal(1, "gate: cannot open %s", path);
    if ($fscanf(stream, "%d %d\n%h\n%h\n%h\n%h", bits, exp_bits, base, exponent, modulus,
                expected_result) != 6)
      $fatal(1, "gate: %s is not a case file", path);
    $fclose(stream);
  endtask

  function automatic void place(logic [39:0] addr, logic [511:0] value, int words);
    for (int i = 0; i < words; i++) memory[addr[39:3]+37'(i)] = value[64*i+:64];
  endfunction

  // REGISTERS AFTER RESET
  task automatic check_reset_values();
    logic [31:0] build_value;
    logic [31:0] data;
    bit slverr;
    build_value = 32'(CFG.num_cores) | (32'(CFG.num_pe) << 4) | (32'(NP) << 8) |
        (32'(CFG.max_operand_bits / 1024) << 12);
    apb_expect(REG_ID, SRG_ID_VALUE, "ID");
    apb_access(1'b0, REG_BUILD, '0, data, slverr);
    expect_equal("BUILD", 512'(data[15:0]), 512'(build_value[15:0]));
    apb_expect(REG_CTRL, 0, "CTRL");
    apb_expect(REG_STATUS, 0, "STATUS");
    apb_expect(REG_ALARM_CAUSE, 0, "ALARM_CAUSE");
    apb_expect(REG_BASE_QUANTUM, 4096, "BASE_QUANTUM");
    for (int p = 0; p < int'(NP); p++) begin
      apb_expect(REG_WEIGHT_BASE + 12'(4 * p), 1, "WEIGHT");
      apb_expect(REG_QUOTA_BASE + 12'(4 * p), 8, "QUOTA");
      page_expect(p, PG_SQ_HEAD, 0, "SQ_HEAD");
      page_expect(p, PG_CQ_TAIL, 0, "CQ_TAIL");
      page_expect(p, PG_STATUS, 0, "STATUS");
    end
    apb_expect(REG_KEY_OWNER_BASE, 0, "KEY_OWNER[0]");

    apb_write(REG_BASE_QUANTUM, 32'h0001_2345);
    apb_expect(REG_BASE_QUANTUM, 32'h0001_2345, "BASE_QUANTUM written");
    apb_write(REG_BASE_QUANTUM, 4096);
    apb_access(1'b0, 12'h034, '0, data, slverr);
    expect_equal("PSLVERR of an unmapped address", 512'(slverr), 512'(1));
  endtask

  // ONE JOB
  // A public RSA_MODEXP on partition 0, whose result comes from the case file.
  task automatic run_modexp();
    int words = bits / 64;
    host_word_t descriptor[8];
    host_word_t record0;
    logic [31:0] tail;
    logic [511:0] result;
    longint unsigned start;
    int tag = 32'h00C0_FFEE;

    apb_write(REG_WINDOW_BASE + 12'h0, REGION[31:0]);
    apb_write(REG_WINDOW_BASE + 12'h4, 32'(REGION[39:32]));
    apb_write(REG_WINDOW_BASE + 12'h8, REGION_LIMIT[31:0]);
    apb_write(REG_WINDOW_BASE + 12'hC, 32'(REGION_LIMIT[39:32]) | (32'b11 << 16));
    apb_write(REG_QUOTA_BASE, 2);
    page_write(0, PG_SQ_BASE_LO, SQ_BASE[31:0]);
    page_write(0, PG_SQ_BASE_HI, 32'(SQ_BASE[39:32]));
    page_write(0, PG_SQ_SIZE, 4);
    page_write(0, PG_CQ_BASE_LO, CQ_BASE[31:0]);
    page_write(0, PG_CQ_BASE_HI, 32'(CQ_BASE[39:32]));
    page_write(0, PG_CQ_SIZE, 4);
    page_write(0, PG_IRQ_ENABLE, 32'h7);
    page_write(0, PG_CTRL, 32'h1);

    place(SRC_BASE, base, words);
    place(SRC_BASE + 40'h1000, exponent, (exp_bits + 63) / 64);
    place(SRC_BASE + 40'h2000, modulus, words);
    for (int i = 0; i < words; i++) memory[DST_BASE[39:3]+37'(i)] = DST_FILL | 64'(i);
    descriptor[0] = 64'(OP_RSA_MODEXP) | (64'h01 << 8) | (64'(bits) << 32);
    descriptor[1] = 64'(unsigned'(tag)) | (64'(exp_bits) << 32);
    descriptor[2] = 64'(SRC_BASE);
    descriptor[3] = 64'(SRC_BASE + 40'h1000);
    descriptor[4] = 64'(SRC_BASE + 40'h2000);
    descriptor[5] = 64'(DST_BASE);
    descriptor[6] = '0;
    descriptor[7] = '0;
    foreach (descriptor[i]) memory[SQ_BASE[39:3]+37'(i)] = descriptor[i];
    start = cycle;
    page_write(0, PG_SQ_TAIL, 1);

    do begin
      repeat (200) @(negedge clk);
      page_read(0, PG_CQ_TAIL, tail);
    end while (tail[11:0] == 0 && cycle - start < WATCHDOG_CYCLES - 10_000);
    $display("gate: completion after %0d cycles", cycle - start);
    expect_equal("CQ_TAIL after the job", 512'(tail[11:0]), 512'(1));
    record0 = memory_read(CQ_BASE);
    expect_equal("record tag", 512'(record0[31:0]), 512'(tag));
    expect_equal("record status", 512'(record0[39:32]), 512'(ST_OK));
    expect_equal("record opcode", 512'(record0[47:40]), 512'(OP_RSA_MODEXP));
    $display("gate: record %016h %016h", record0, memory_read(CQ_BASE + 8));
    for (int i = 0; i < words; i++) result[64*i+:64] = memory_read(DST_BASE + 40'(8 * i));
    expect_equal("modexp result", result, expected_result);
    page_expect(0, PG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
    if (irq[0] !== 1'b1) fail("irq_o[0] low with the completion bit set");
    else checks++;
    if (alarm !== 1'b0) fail("alarm_o raised");
    else checks++;
  endtask

  // MAIN
  initial begin
    string case_path;
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "gate: no +case= given");
    load_case(case_path);

    // Reset falls before the first clock edge, as at power-up, with every register unknown.
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (!reset_checked) fail("reset was never sampled");

    check_reset_values();
    run_modexp();
    $display("gate: %0d bursts read, %0d written", bursts_read, bursts_written);
    if (errors == 0 && checks > 0) $display("gate: %0d passed, 0 failed", checks);
    else begin
      $display("gate: %0d passed, %0d failed", checks, errors + (checks == 0));
      $error("gate: FAIL");
    end
    $finish;
  end

endmodule
