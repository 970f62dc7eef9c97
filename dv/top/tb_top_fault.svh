  // PROVOKED POINT FAULT
  import "DPI-C" function int tlm_ecc_fault(int part, int unsigned tag);

  localparam logic [7:0] STATUS_FAULT = 8'h0E;

  bit fault_armed = 1'b0;
  int fault_part = 0;
  int fault_hits = 0;
  int fault_core = -1;
  int fault_other_core = -1;  // core running the other partition's job at the fault
  int fault_slot_writes = 0;  // output slot writes of the faulted core after the fault

  // The probe forces the sequencer's compare flag low for the one cycle in which the step after
  // the final point check reads it, so the output point looks off its curve. The sequencer holds
  // that step for exactly one cycle, so the force covers exactly one read of the flag.
  for (genvar core = 0; core < CFG.num_cores; core++) begin : g_fault_probe
    always @(negedge clk) begin
      if (fault_armed && !u_dut.u_cores.g_core[core].u_core.idle_o &&
          u_dut.u_cores.g_core[core].u_core.job_part_q == part_id_t'(fault_part) &&
          u_dut.u_cores.g_core[core].u_core.u_eccseq.busy_o &&
          u_dut.u_cores.g_core[core].u_core.u_eccseq.inst.kind == srg_eccseq_pkg::EK_SET &&
          u_dut.u_cores.g_core[core].u_core.u_eccseq.inst.op == 4'(srg_eccseq_pkg::ES_FAULT_NOT_EQUAL)) begin
        force u_dut.u_cores.g_core[core].u_core.u_eccseq.equal_q = 1'b0;
        fault_hits++;
        fault_core = core;
        fault_armed = 1'b0;
        for (int other = 0; other < int'(CFG.num_cores); other++) begin
          if (other != core && core_busy[other]) fault_other_core = other;
        end
        @(negedge clk);
        release u_dut.u_cores.g_core[core].u_core.u_eccseq.equal_q;
      end
    end

    always @(posedge clk) begin
      if (fault_core == core && u_dut.u_cores.g_core[core].u_core.out_wr_o) fault_slot_writes++;
    end
  end

  // ECDH on P-256 in partitions 0 and 1 at once, with the point check of partition 0's job
  // forced to fail. That job must end with FAULT at the cost of its early end, release nothing
  // and raise the POINT cause for partition 0 only. The job of partition 1 runs on the other
  // core and must complete as usual.
  task automatic test_ecc_fault();
    int slots[2];
    int tags[2];
    logic [31:0] cause;
    logic [31:0] by_partition;
    ecc_point_t peer;
    ecc_setup(2, 4);
    for (int p = 0; p < 2; p++) begin
      slots[p] = ecc_new_record(p, CURVE_P256, ecc_key(CURVE_P256, p).d);
      doorbell(p);
    end
    ecc_wait(20_000_000, "imports");
    if (alarm !== 1'b0) fail("alarm raised before the fault");

    // The generic alarm monitor treats every alarm as an error, so it is told the alarm is
    // already seen, and this test checks the registers itself.
    tb_top.alarm_reported = 1'b1;
    for (int p = 0; p < 2; p++) begin
      peer = ecc_peer(CURVE_P256, p);
      tags[p] = ecc_ecdh(p, CURVE_P256, slots[p], peer.x, peer.y);
    end
    if (tlm_ecc_fault(0, tags[0]) != 0) fail("the model takes no fault for the ECDH job");
    tlm_set_expected_status(0, tags[0], int'(STATUS_FAULT));
    fault_part = 0;
    fault_armed = 1'b1;
    doorbell(0);
    doorbell(1);
    ecc_wait(10_000_000, "ECDH with a provoked point fault");

    if (fault_hits != 1) fail($sformatf("the point check was forced %0d times", fault_hits));
    else pass_check();
    if (fault_other_core < 0 || fault_other_core == fault_core)
      fail("partition 1's job was not on another core at the fault");
    else pass_check();
    if (fault_slot_writes != 0)
      fail($sformatf("the faulted core wrote its output slot %0d times", fault_slot_writes));
    else pass_check();

    // cause POINT, recorded for partition 0 alone, then cleared
    apb_read(REG_ALARM_CAUSE, cause);
    apb_read(REG_ALARM_PART, by_partition);
    if (alarm !== 1'b1) fail("alarm_o low after the point fault");
    else pass_check();
    if (cause != 32'(1 << ALARM_POINT)) fail($sformatf("ALARM_CAUSE %08h after the fault", cause));
    else pass_check();
    if (by_partition != 32'(1 << ALARM_POINT))
      fail($sformatf("ALARM_PART %08h after the fault of partition 0", by_partition));
    else pass_check();
    apb_write(REG_ALARM_CLEAR, 32'(1 << ALARM_POINT));
    repeat (4) @(posedge clk);
    apb_read(REG_ALARM_CAUSE, cause);
    apb_read(REG_ALARM_PART, by_partition);
    if (alarm !== 1'b0 || cause != '0 || by_partition != '0)
      fail($sformatf("alarm %0b, ALARM_CAUSE %08h, ALARM_PART %08h after the clear", alarm, cause,
                     by_partition));
    else pass_check();
    tb_top.alarm_reported = 1'b0;
    check_pause(0);
    check_pause(1);
  endtask
