`timescale 1ns / 1ps

module tb_top;

  import srg_pkg::*;

`ifdef TB_BUILD_CFG
  localparam srg_cfg_t CFG = `TB_BUILD_CFG;
`elsif TB_DEFAULT_CFG
  localparam srg_cfg_t CFG = SRG_DEFAULT_CFG;
`elsif TB_ONE_CORE_CFG
  localparam srg_cfg_t CFG = SRG_LAYOUT_CFG;
`else
  localparam srg_cfg_t CFG = '{
      num_cores: 2,
      num_pe: 8,
      num_partitions: 4,
      max_operand_bits: 2048,
      num_key_slots: 512,
      num_windows: 4
  };
`endif

  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned SQ_LOG2 = 6;
  localparam int unsigned CQ_LOG2 = 6;
  localparam int unsigned MAX_WORDS = 64;  // host words of the largest operand
  localparam int unsigned SLOTS_PER_PART = 64;

  // MEMORY MAP
  // Partition p owns 1 MiB at (p + 1) << 32, covered by its window 0. Error pages answer every
  // beat with an error response. Everything from 0x10_0000 up lies outside the windows.
  localparam logic [39:0] SQ_OFFSET = 40'h0_0000;
  localparam logic [39:0] CQ_OFFSET = 40'h0_1000;
  localparam logic [39:0] HEAP_OFFSET = 40'h1_0000;
  localparam logic [39:0] HEAP_END = 40'hD_0000;
  localparam logic [39:0] READ_SLVERR_PAGE = 40'hE_0000;
  localparam logic [39:0] READ_DECERR_PAGE = 40'hE_1000;
  localparam logic [39:0] WRITE_SLVERR_PAGE = 40'hF_0000;
  localparam logic [39:0] WRITE_DECERR_PAGE = 40'hF_1000;
  localparam logic [39:0] REGION_SIZE = 40'h10_0000;
  localparam logic [39:0] OUTSIDE = 40'h20_0000;

  function automatic logic [39:0] region(int p);
    return 40'(p + 1) << 32;
  endfunction

  // MODEL
  import "DPI-C" function void tlm_init(int parts, int cores, int pe, int bits);
  import "DPI-C" function void tlm_mem_write(longint unsigned addr, longint unsigned data);
  import "DPI-C" function void tlm_set_window(int part, int window, longint unsigned base,
                                              longint unsigned limit, int read, int write);
  import "DPI-C" function void tlm_add_error(longint unsigned first, longint unsigned last,
                                             int is_write);
  import "DPI-C" function void tlm_set_owner(int slot, int owner, int assigned);
  import "DPI-C" function void tlm_set_entropy_fail(int fail);
  import "DPI-C" function void tlm_set_import_computes_n(int on);
  import "DPI-C" function int tlm_submit(int part, longint unsigned desc_addr);
  import "DPI-C" function int tlm_complete(int part, longint unsigned word0,
                                           longint unsigned word1, int core_runs);
  import "DPI-C" function longint unsigned tlm_expected_charge(int part, int tag);
  import "DPI-C" function string tlm_message();
  import "DPI-C" function int tlm_expected_status(int part, int tag);
  import "DPI-C" function int tlm_result_words(int part, int tag);
  import "DPI-C" function longint unsigned tlm_result_word(int part, int tag, int index);
  import "DPI-C" function void tlm_completion_write_failed(int part);
  import "DPI-C" function void tlm_resume(int part);
  import "DPI-C" function int tlm_paused(int part);
  import "DPI-C" function int tlm_pause_code(int part);
  import "DPI-C" function void tlm_part_reset(int part);
  import "DPI-C" function int tlm_kept_zeroize_slots();
  import "DPI-C" function int tlm_kept_zeroize_count();
  import "DPI-C" function void tlm_kept_zeroize_done();
  import "DPI-C" function int tlm_pending(int part);
  import "DPI-C" function int tlm_record_valid(int slot);
  import "DPI-C" function int tlm_product_cycles(int m);
  import "DPI-C" function int tlm_scrub_cycles();
  import "DPI-C" function int tlm_key_out_cycles(int w);

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 8_000_000;
  int errors = 0;
  int checks = 0;
  bit verbose;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $display("top: watchdog after %0d cycles", cycle);
      $fatal(1, "top: FAIL (watchdog)");
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("top: ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void pass_check();
    checks++;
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
  logic                    m_awready;
  logic [    AXI_ID_W-1:0] m_awid;
  logic [  AXI_ADDR_W-1:0] m_awaddr;
  logic [             7:0] m_awlen;
  logic [             2:0] m_awsize;
  logic [             1:0] m_awburst;
  logic [             3:0] m_awcache;
  logic [             2:0] m_awprot;
  logic                    m_wvalid;
  logic                    m_wready;
  logic [  AXI_DATA_W-1:0] m_wdata;
  logic [             7:0] m_wstrb;
  logic                    m_wlast;
  logic                    m_bvalid;
  logic                    m_bready;
  logic [    AXI_ID_W-1:0] m_bid;
  logic [             1:0] m_bresp;
  logic                    m_arvalid;
  logic                    m_arready;
  logic [    AXI_ID_W-1:0] m_arid;
  logic [  AXI_ADDR_W-1:0] m_araddr;
  logic [             7:0] m_arlen;
  logic [             2:0] m_arsize;
  logic [             1:0] m_arburst;
  logic [             3:0] m_arcache;
  logic [             2:0] m_arprot;
  logic                    m_rvalid;
  logic                    m_rready;
  logic [    AXI_ID_W-1:0] m_rid;
  logic [  AXI_DATA_W-1:0] m_rdata;
  logic [             1:0] m_rresp;
  logic                    m_rlast;

  logic                    entropy_valid;
  logic                    entropy_ready;
  host_word_t              entropy_data;
  logic                    entropy_health_fail = 1'b0;
  logic [          NP-1:0] irq;
  logic                    alarm;

  srg_top #(
      .CFG(CFG)
  ) u_dut (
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
      .entropy_health_fail_i(entropy_health_fail),
      .irq_o                (irq),
      .alarm_o              (alarm)
  );

  // PARTITION STATE
  logic [39:0] sq_base[NP];
  logic [39:0] cq_base[NP];
  bit          cq_enabled[NP];
  bit          in_part_reset[NP];
  bit          presented_at_reset[NP];  // a W beat of the partition was on the bus at its reset
  int          sq_tail[NP];
  int          cq_head[NP];
  int          records_seen[NP];
  int          failed_records[NP];
  logic [39:0] heap_next[NP];
  int          next_tag[NP];
  bit          part_active[NP];
  int          quota_of[NP];
  int          fetched[NP];  // descriptors read
  int          drained[NP];  // records read from the overflow FIFO
  int          cq_log2[NP];
  bit          consume_hold[NP];  // leave CQ_HEAD where it is

  // result buffer of each job, by {partition, tag}
  logic [39:0] job_dst[bit [39:0]];
  int          job_dst_words[bit [39:0]];
  host_word_t  dst_fill = 64'hF11F_F11F_0000_0000;
  bit          keygen_smoke_on = 1'b0;  // records go to keygen_smoke_records
  host_word_t  keygen_smoke_records[$];

  bit          reset_check_on = 1'b1;
  bit          import_computes_n;  // the import blob holds no d and N

  `include "tb_top_memory.svh"
  `include "tb_top_host.svh"
  `include "tb_top_observe.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_review.svh"
  `include "tb_top_perf.svh"
  `include "tb_top_ecc_tests.svh"
  `include "tb_top_keygen_smoke.svh"
  `include "tb_top_keygen_tests.svh"
  `include "tb_top_fault.svh"
  `include "tb_top_key_records.svh"
  `include "tb_top_reset_stages.svh"
  `include "tb_top_writer_wait.svh"
  `include "tb_top_review_cases.svh"
  `include "tb_top_light_fetch.svh"
  `include "tb_top_reset_pair.svh"
`ifndef TB_NO_LONG_TESTS
  `include "tb_top_review_gaps.svh"
  `include "tb_top_verify_fault.svh"
  `include "tb_top_fair_private.svh"
  `include "tb_top_fair_public.svh"
  `include "tb_top_light_generation.svh"
`endif

  // ENTROPY SOURCE
  // Words come from $urandom, which follows the run's seed. A word is held until it is taken.
  logic entropy_source_on = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      entropy_valid <= 1'b0;
      entropy_data  <= '0;
    end else if ((!entropy_valid || entropy_ready) && entropy_script.size() != 0) begin
      entropy_valid <= 1'b1;
      entropy_data  <= entropy_script.pop_front();
    end else if (!entropy_valid || entropy_ready) begin
      entropy_valid <= entropy_source_on && ($urandom_range(0, 3) != 0);
      entropy_data  <= {$urandom, $urandom};
    end
  end

  task automatic health_failure();
    @(posedge clk);
    entropy_health_fail <= 1'b1;
    @(posedge clk);
    entropy_health_fail <= 1'b0;
    tlm_set_entropy_fail(1);
  endtask

  // RESET PORT CHECK
  // While reset is low every valid and ready output, the interrupts and the alarm stay low.
  always @(posedge clk) begin
    if (!rst_n && reset_check_on) begin
      if (apb_pready || axil_awready || axil_wready || axil_bvalid || axil_arready ||
          axil_rvalid || m_awvalid || m_wvalid || m_bready || m_arvalid || m_rready ||
          entropy_ready || (|irq) || alarm)
        fail("an output port is active while rst_ni is low");
    end
  end

  // ALARM
  // No test here feeds a bad key or a failing check, so the alarm must stay low.
  bit alarm_reported = 1'b0;

  always @(posedge clk) begin
    if (rst_n && alarm && !alarm_reported) begin
      alarm_reported = 1'b1;
      fail("alarm_o raised");
    end
  end

  // MAIN
  string test_name;

  initial begin
    verbose = $test$plusargs("verbose");
    counters_on = $test$plusargs("charge_counters");
    import_computes_n = $test$plusargs("import_computes_n");
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    tlm_init(NP, CFG.num_cores, CFG.num_pe, CFG.max_operand_bits);
    tlm_set_import_computes_n(int'(import_computes_n));
    $display("top: test %s, %0d cores, %0d partitions, %0d bits", test_name, CFG.num_cores, NP,
             CFG.max_operand_bits);
    apply_reset(20);

    // Each test runs in a fork of its own, so that Verilator makes a function of it alone. One
    // function that holds every test with its tasks inlined is too large to compile.
    // TB_NO_LONG_TESTS leaves out the performance, ECC and key-generation tests, whose fork alone
    // is most of the C++ that Verilator writes.
    case (test_name)
      "smoke":
      fork
        test_smoke();
      join
      "modexp":
      fork
        test_modexp_one();
      join
      "public":
      fork
        test_public();
      join
      "crt":
      fork
        test_crt();
      join
      "malformed":
      fork
        test_malformed();
      join
      "unsupported":
      fork
        test_unsupported();
      join
      "cq_fail":
      fork
        test_cq_fail();
      join
      "global_reset":
      fork
        test_global_reset();
      join
      "part_reset":
      fork
        test_part_reset(1'b0);
      join
      "part_reset_crt":
      fork
        test_part_reset(1'b1);
      join
      "entropy":
      fork
        test_entropy();
      join
      "random":
      fork
        test_random();
      join
      "cq_full":
      fork
        test_cq_full();
      join
      "key_isolation":
      fork
        test_key_isolation();
      join
      "crt_all":
      fork
        test_crt_all();
      join
      "reset_crt_in_flight":
      fork
        test_reset_crt_in_flight();
      join
      "overflow_quota":
      fork
        test_overflow_quota();
      join
      "composite_import":
      fork
        test_composite_import();
      join
      "reset_access":
      fork
        test_reset_access();
      join
      "reset_idle":
      fork
        test_reset_idle();
      join
      "part_reset_idle":
      fork
        test_part_reset_idle();
      join
      "part_reset_read":
      fork
        test_part_reset_bus(1'b0);
      join
      "part_reset_write":
      fork
        test_part_reset_bus(1'b1);
      join
      "charges":
      fork
        test_charges();
      join
      "reset_stage_desc":
      fork
        test_reset_stage_desc();
      join
      "reset_stage_check":
      fork
        test_reset_stage_check();
      join
      "reset_stage_stage":
      fork
        test_reset_stage_stage();
      join
      "reset_stage_read":
      fork
        test_reset_stage_read();
      join
      "reset_stage_ready":
      fork
        test_reset_stage_ready();
      join
      "reset_stage_zero":
      fork
        test_reset_stage_zero();
      join
      "reset_stage_end":
      fork
        test_reset_stage_end();
      join
      "light_fetch_0_150":
      fork
        test_light_fetch(0, 1, 150);
      join
      "light_fetch_0_450":
      fork
        test_light_fetch(0, 1, 450);
      join
      "light_fetch_1_150":
      fork
        test_light_fetch(1, 0, 150);
      join
      "light_fetch_1_450":
      fork
        test_light_fetch(1, 0, 450);
      join
      "part_reset_pair":
      fork
        test_part_reset_pair(1'b0);
      join
      "part_reset_pair_sweep":
      fork
        test_part_reset_pair(1'b1);
      join
`ifndef TB_NO_LONG_TESTS
      "perf_sign":
      fork
        test_perf_sign();
      join
      "perf_fair":
      fork
        test_perf_fair();
      join
      "flood":
      fork
        test_flood();
      join
      "fair_rounds":
      fork
        test_fair_rounds();
      join
      "fair_private_rsa2048":
      fork
        test_fair_private(PRIVATE_RSA2048, "fair-private-rsa2048");
      join
      "fair_private_p256":
      fork
        test_fair_private(PRIVATE_P256, "fair-private-p256");
      join
      "fair_private_rounds":
      fork
        test_fair_private(PRIVATE_ROUND, "fair-private-rounds");
      join
      "fair_public":
      fork
        test_fair_public("perf-fair-public");
      join
      "keygen_smoke":
      fork
        test_keygen_smoke();
      join
      "kr_overlap_ecc_user_first":
      fork
        test_kr_overlap_ecc_user_first();
      join
      "kr_overlap_ecc_writer_first":
      fork
        test_kr_overlap_ecc_writer_first();
      join
      "kr_overlap_rsa_user_first":
      fork
        test_kr_overlap_rsa_user_first();
      join
      "kr_overlap_rsa_writer_first":
      fork
        test_kr_overlap_rsa_writer_first();
      join
      "kr_overlap_zeroize":
      fork
        test_kr_overlap_zeroize();
      join
      "kr_zeroize_beside":
      fork
        test_kr_zeroize_beside();
      join
      "kg_staging_full":
      fork
        test_kg_staging_full();
      join
      "writer_wait_beside":
      fork
        test_writer_wait_beside();
      join
      "writer_wait_reset":
      fork
        test_writer_wait_reset();
      join
      "modexp_window":
      fork
        test_modexp_window(1'b1);
      join
      "modexp_window_caps":
      fork
        test_modexp_window(1'b0);
      join
      "zeroize_bound":
      fork
        test_zeroize_bound();
      join
      "zeroize_held_record":
      fork
        test_zeroize_held_record();
      join
      "zeroize_held_generation":
      fork
        test_zeroize_held_generation();
      join
      "light_generation":
      fork
        test_light_generation();
      join
      default:
      fork
        if (is_review_case(test_name)) run_review_case(test_name);
        else if (is_verify_case(test_name)) run_verify_case(test_name);
        else if (test_name.substr(0, 2) == "kg_") run_keygen_test(test_name);
        else run_ecc_test(test_name);
      join
`endif
    endcase

    if (alarm_reported) begin
      logic [31:0] cause;
      logic [31:0] by_partition;
      apb_read(REG_ALARM_CAUSE, cause);
      apb_read(REG_ALARM_PART, by_partition);
      $display("top: ALARM_CAUSE %08h ALARM_PART %08h", cause, by_partition);
    end
    check_counters("end of test");
    final_checks();
    if (errors == 0 && checks > 0) begin
      $display("%s: %0d passed, 0 failed", test_name, checks);
    end else begin
      $display("%s: %0d passed, %0d failed", test_name, checks, errors + (checks == 0));
      $error("top: FAIL");
    end
    $finish;
  end

endmodule
