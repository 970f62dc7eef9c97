`timescale 1ns / 1ps

module tb_reset;

  import srg_pkg::*;

  localparam srg_cfg_t CFG = SRG_LAYOUT_CFG;
  localparam int unsigned NP = CFG.num_partitions;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned IDLE_CYCLES = 5000;

  // CLOCK
  // Inputs change at the falling edge and outputs are sampled 1 ns later, so cell models without
  // delays never race the testbench at the rising edge.
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned cycle = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // DUT
  // Every input but the clock and reset is unknown through reset.
  logic                          apb_psel_i;
  logic                          apb_penable_i;
  logic                          apb_pwrite_i;
  logic [        APB_ADDR_W-1:0] apb_paddr_i;
  logic [        REG_DATA_W-1:0] apb_pwdata_i;
  logic [      REG_DATA_W/8-1:0] apb_pstrb_i;
  logic [                   2:0] apb_pprot_i;
  logic                          apb_pready_o;
  logic [        REG_DATA_W-1:0] apb_prdata_o;
  logic                          apb_pslverr_o;

  logic                          s_axil_awvalid_i;
  logic                          s_axil_awready_o;
  logic [       PAGE_ADDR_W-1:0] s_axil_awaddr_i;
  logic [                   2:0] s_axil_awprot_i;
  logic                          s_axil_wvalid_i;
  logic                          s_axil_wready_o;
  logic [        REG_DATA_W-1:0] s_axil_wdata_i;
  logic [      REG_DATA_W/8-1:0] s_axil_wstrb_i;
  logic                          s_axil_bvalid_o;
  logic                          s_axil_bready_i;
  logic [                   1:0] s_axil_bresp_o;
  logic                          s_axil_arvalid_i;
  logic                          s_axil_arready_o;
  logic [       PAGE_ADDR_W-1:0] s_axil_araddr_i;
  logic [                   2:0] s_axil_arprot_i;
  logic                          s_axil_rvalid_o;
  logic                          s_axil_rready_i;
  logic [        REG_DATA_W-1:0] s_axil_rdata_o;
  logic [                   1:0] s_axil_rresp_o;

  logic                          m_axi_awvalid_o;
  logic                          m_axi_awready_i;
  logic [          AXI_ID_W-1:0] m_axi_awid_o;
  logic [        AXI_ADDR_W-1:0] m_axi_awaddr_o;
  logic [                   7:0] m_axi_awlen_o;
  logic [                   2:0] m_axi_awsize_o;
  logic [                   1:0] m_axi_awburst_o;
  logic [                   3:0] m_axi_awcache_o;
  logic [                   2:0] m_axi_awprot_o;
  logic                          m_axi_wvalid_o;
  logic                          m_axi_wready_i;
  logic [        AXI_DATA_W-1:0] m_axi_wdata_o;
  logic [      AXI_DATA_W/8-1:0] m_axi_wstrb_o;
  logic                          m_axi_wlast_o;
  logic                          m_axi_bvalid_i;
  logic                          m_axi_bready_o;
  logic [          AXI_ID_W-1:0] m_axi_bid_i;
  logic [                   1:0] m_axi_bresp_i;
  logic                          m_axi_arvalid_o;
  logic                          m_axi_arready_i;
  logic [          AXI_ID_W-1:0] m_axi_arid_o;
  logic [        AXI_ADDR_W-1:0] m_axi_araddr_o;
  logic [                   7:0] m_axi_arlen_o;
  logic [                   2:0] m_axi_arsize_o;
  logic [                   1:0] m_axi_arburst_o;
  logic [                   3:0] m_axi_arcache_o;
  logic [                   2:0] m_axi_arprot_o;
  logic                          m_axi_rvalid_i;
  logic                          m_axi_rready_o;
  logic [          AXI_ID_W-1:0] m_axi_rid_i;
  logic [        AXI_DATA_W-1:0] m_axi_rdata_i;
  logic [                   1:0] m_axi_rresp_i;
  logic                          m_axi_rlast_i;

  logic                          entropy_valid_i;
  logic                          entropy_ready_o;
  host_word_t                    entropy_data_i;
  logic                          entropy_health_fail_i;
  logic       [          NP-1:0] irq_o;
  logic                          alarm_o;

  srg_top
`ifndef GATE_NETLIST
  #(
      .CFG(CFG)
  )
`endif
  u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .apb_psel_i           (apb_psel_i),
      .apb_penable_i        (apb_penable_i),
      .apb_pwrite_i         (apb_pwrite_i),
      .apb_paddr_i          (apb_paddr_i),
      .apb_pwdata_i         (apb_pwdata_i),
      .apb_pstrb_i          (apb_pstrb_i),
      .apb_pprot_i          (apb_pprot_i),
      .apb_pready_o         (apb_pready_o),
      .apb_prdata_o         (apb_prdata_o),
      .apb_pslverr_o        (apb_pslverr_o),
      .s_axil_awvalid_i     (s_axil_awvalid_i),
      .s_axil_awready_o     (s_axil_awready_o),
      .s_axil_awaddr_i      (s_axil_awaddr_i),
      .s_axil_awprot_i      (s_axil_awprot_i),
      .s_axil_wvalid_i      (s_axil_wvalid_i),
      .s_axil_wready_o      (s_axil_wready_o),
      .s_axil_wdata_i       (s_axil_wdata_i),
      .s_axil_wstrb_i       (s_axil_wstrb_i),
      .s_axil_bvalid_o      (s_axil_bvalid_o),
      .s_axil_bready_i      (s_axil_bready_i),
      .s_axil_bresp_o       (s_axil_bresp_o),
      .s_axil_arvalid_i     (s_axil_arvalid_i),
      .s_axil_arready_o     (s_axil_arready_o),
      .s_axil_araddr_i      (s_axil_araddr_i),
      .s_axil_arprot_i      (s_axil_arprot_i),
      .s_axil_rvalid_o      (s_axil_rvalid_o),
      .s_axil_rready_i      (s_axil_rready_i),
      .s_axil_rdata_o       (s_axil_rdata_o),
      .s_axil_rresp_o       (s_axil_rresp_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .entropy_valid_i      (entropy_valid_i),
      .entropy_ready_o      (entropy_ready_o),
      .entropy_data_i       (entropy_data_i),
      .entropy_health_fail_i(entropy_health_fail_i),
      .irq_o                (irq_o),
      .alarm_o              (alarm_o)
  );

  // OUTPUT RECORDS
  // The list of outputs comes from the netlist, so an output that the testbench does not know
  // is still checked, and one it cannot reach stops the build.
  typedef struct {
    string qualifier;
    int unsigned checks;
    int unsigned unknown;
    int unsigned first_unknown;
    int unsigned idle_checks;
    int unsigned idle_unknown;
  } output_record_t;

  output_record_t records[string];
  string order[$];
  int unsigned checks_done = 0;
  bit probing_start = 1'b0;
  int unsigned start_unknown = 0;

  function automatic void check_output(string name, string qualifier, bit unknown,
                                       logic qualifier_value);
    if (probing_start) begin
      if (unknown && qualifier == "") start_unknown++;
      return;
    end
    if (!records.exists(name)) begin
      records[name] = '{qualifier: qualifier, default: 0};
      order.push_back(name);
    end
    if (qualifier != "" && qualifier_value !== 1'b1) begin
      records[name].idle_checks++;
      if (unknown) records[name].idle_unknown++;
      return;
    end
    records[name].checks++;
    if (unknown) begin
      if (records[name].unknown == 0) records[name].first_unknown = cycle;
      records[name].unknown++;
    end
  endfunction

  // Every input but the clock and reset set to one value.
  task automatic drive_inputs(logic value);
    apb_psel_i = {$bits(apb_psel_i){value}};
    apb_penable_i = {$bits(apb_penable_i){value}};
    apb_pwrite_i = {$bits(apb_pwrite_i){value}};
    apb_paddr_i = {$bits(apb_paddr_i){value}};
    apb_pwdata_i = {$bits(apb_pwdata_i){value}};
    apb_pstrb_i = {$bits(apb_pstrb_i){value}};
    apb_pprot_i = {$bits(apb_pprot_i){value}};
    s_axil_awvalid_i = {$bits(s_axil_awvalid_i){value}};
    s_axil_awaddr_i = {$bits(s_axil_awaddr_i){value}};
    s_axil_awprot_i = {$bits(s_axil_awprot_i){value}};
    s_axil_wvalid_i = {$bits(s_axil_wvalid_i){value}};
    s_axil_wdata_i = {$bits(s_axil_wdata_i){value}};
    s_axil_wstrb_i = {$bits(s_axil_wstrb_i){value}};
    s_axil_bready_i = {$bits(s_axil_bready_i){value}};
    s_axil_arvalid_i = {$bits(s_axil_arvalid_i){value}};
    s_axil_araddr_i = {$bits(s_axil_araddr_i){value}};
    s_axil_arprot_i = {$bits(s_axil_arprot_i){value}};
    s_axil_rready_i = {$bits(s_axil_rready_i){value}};
    m_axi_awready_i = {$bits(m_axi_awready_i){value}};
    m_axi_wready_i = {$bits(m_axi_wready_i){value}};
    m_axi_bvalid_i = {$bits(m_axi_bvalid_i){value}};
    m_axi_bid_i = {$bits(m_axi_bid_i){value}};
    m_axi_bresp_i = {$bits(m_axi_bresp_i){value}};
    m_axi_arready_i = {$bits(m_axi_arready_i){value}};
    m_axi_rvalid_i = {$bits(m_axi_rvalid_i){value}};
    m_axi_rid_i = {$bits(m_axi_rid_i){value}};
    m_axi_rdata_i = {$bits(m_axi_rdata_i){value}};
    m_axi_rresp_i = {$bits(m_axi_rresp_i){value}};
    m_axi_rlast_i = {$bits(m_axi_rlast_i){value}};
    entropy_valid_i = {$bits(entropy_valid_i){value}};
    entropy_data_i = {$bits(entropy_data_i){value}};
    entropy_health_fail_i = {$bits(entropy_health_fail_i){value}};
  endtask

  task automatic check_outputs();
    `include "reset_outputs.svh"
    checks_done++;
  endtask

  // SEQUENCE
  // Reset is held with every other input unknown. It is then released with the handshake inputs
  // idle and the data inputs still unknown, as a bus with nothing to send leaves them.
  initial begin
    int unsigned control_outputs;
    int unsigned data_outputs;
    int unsigned failures;

    // START FROM UNKNOWN
    // A simulator option can start the registers at known values, which would make every check
    // below pass. With every input at zero, some control output must still be unknown before reset.
    drive_inputs(1'b0);
    #0.5;
    probing_start = 1'b1;
    check_outputs();
    probing_start = 1'b0;
    checks_done = 0;
    drive_inputs(1'bx);

    // The edge on rst_ni starts the asynchronous reset of every register.
    #0.5 rst_ni = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk_i);
    @(negedge clk_i);
    #1;
    check_outputs();

    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    s_axil_awvalid_i = 1'b0;
    s_axil_wvalid_i = 1'b0;
    s_axil_bready_i = 1'b0;
    s_axil_arvalid_i = 1'b0;
    s_axil_rready_i = 1'b0;
    m_axi_awready_i = 1'b0;
    m_axi_wready_i = 1'b0;
    m_axi_bvalid_i = 1'b0;
    m_axi_arready_i = 1'b0;
    m_axi_rvalid_i = 1'b0;
    entropy_valid_i = 1'b0;
    entropy_health_fail_i = 1'b0;
    rst_ni = 1'b1;

    repeat (IDLE_CYCLES) begin
      @(negedge clk_i);
      #1;
      check_outputs();
    end

    // REPORT
    control_outputs = 0;
    data_outputs = 0;
    failures = 0;
    if (start_unknown == 0) begin
      failures++;
      $display("reset: every control output known before reset, so the registers did not start unknown");
    end else begin
      $display("reset: %0d control outputs unknown before reset", start_unknown);
    end
    foreach (order[index]) begin
      automatic output_record_t record = records[order[index]];
      if (record.qualifier == "") begin
        control_outputs++;
        if (record.unknown != 0) begin
          failures++;
          $display("reset: control %s unknown in %0d of %0d checks, first at cycle %0d",
                   order[index], record.unknown, record.checks, record.first_unknown);
        end else begin
          $display("reset: control %s known in %0d checks", order[index], record.checks);
        end
      end else begin
        data_outputs++;
        if (record.unknown != 0) begin
          failures++;
          $display("reset: data %s unknown while %s is high in %0d of %0d checks", order[index],
                   record.qualifier, record.unknown, record.checks);
        end else begin
          $display("reset: data %s known in %0d checks while %s is high, %0d of %0d unknown %s",
                   order[index], record.checks, record.qualifier, record.idle_unknown,
                   record.idle_checks, "while it is low");
        end
      end
    end
    $display("reset: %0d control outputs, %0d data outputs, %0d checks each, %0d failed",
             control_outputs, data_outputs, checks_done, failures);
    $finish;
  end

endmodule
