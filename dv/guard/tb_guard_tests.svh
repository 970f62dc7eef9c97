// Scenarios of tb_guard, included inside the module.

// no transfer in reset, one in the first cycle after it, entries zeroed before use
task automatic test_reset_ports();
  int unsigned waited = 0;

  // Reset falls after time zero, because flops that start from random values see no edge in a
  // variable's initial value.
  #1;
  rst_n = 1'b0;
  end_valid = 1'b1;
  end_event = '0;
  end_event.part = 3'd4;
  end_event.job_id = 4'd9;
  end_event.status = ST_ENTROPY;
  repeat (4) begin
    @(posedge clk);
    check(!end_ready, "job end taken in reset");
    check(!result_valid, "result offered in reset");
    check(alarm == '0, "alarm in reset");
    #5;
  end
  rst_n = 1'b1;
  @(posedge clk);
  check(end_ready, "job end refused in the first cycle after reset");
  #5;
  end_valid = 1'b0;
  take_result(4, 9, ST_ENTROPY, 1'b0);
  check(ho_ready == '0, "hand-over entry ready before it was zeroed");
  while (ho_ready != '1 && waited < 200) begin
    step();
    waited++;
  end
  check(ho_ready == '1, "hand-over entries not zeroed after reset");
  for (int core = 0; core < NC; core++) begin
    wait_slot_free(core, 0, "slot 0 after reset");
    wait_slot_free(core, 1, "slot 1 after reset");
  end
endtask

// a slot stays allocated until the queue manager releases it
task automatic test_release_order();
  give(1, 0, 2, 3);
  check(!slot_free[1][0], "slot free after dispatch");
  check(guard_busy[2], "partition busy not shown");
  write_result(1, 0, 6);
  send_end(1, 0, 2, 3, ST_OK);
  check(!slot_free[1][0], "slot free after the job end");
  give(1, 1, 2, 4);
  take_result(2, 3, ST_OK, 1'b1, 6);
  step(10);
  check(!slot_free[1][0], "slot free after the result was read");
  release_slot(1, 0);
  check(!slot_free[1][0], "slot free before it was zeroed");
  wait_slot_free(1, 0, "slot after its release");
  check(!slot_free[1][1], "the other slot freed with it");
  write_result(1, 1, 3);
  send_end(1, 1, 2, 4, ST_OK);
  take_result(2, 4, ST_OK, 1'b1, 3);
  release_slot(1, 1);
  wait_slot_free(1, 1, "slot 1 of core 1");
  check(slot_free[1] == 2'b11, "slots of core 1 not free");
  check(!guard_busy[2], "partition 2 still busy");
endtask

// a failed job releases no data and frees its slot at once
task automatic test_failed_job();
  give(2, 1, 3, 5);
  write_result(2, 1, 2);
  send_end(2, 1, 3, 5, ST_OUT_OF_RANGE);
  wait_slot_free(2, 1, "slot of a failed job");
  take_result(3, 5, ST_OUT_OF_RANGE, 1'b0);
endtask

// a partition reset drops results not yet shown and frees their slots, but a shown result keeps
// its slot until the queue manager releases it
task automatic test_reset_drop();
  give(0, 0, 1, 1);
  write_result(0, 0, 2);
  send_end(0, 0, 1, 1, ST_OK);
  give(0, 1, 1, 2);
  write_result(0, 1, 2);
  send_end(0, 1, 1, 2, ST_OK);
  give(3, 0, 2, 1);
  write_result(3, 0, 2);
  send_end(3, 0, 2, 1, ST_OK);
  step();
  check(result_valid && result.part == 3'd1 && result.job_id == 4'd1, "first result not shown");
  part_reset[1] = 1'b1;
  step(3);
  check(result_valid && result.job_id == 4'd1, "shown result withdrawn by the reset");
  take_result(1, 1, ST_OK, 1'b1, 2);
  take_result(2, 1, ST_OK, 1'b1, 2);
  wait_slot_free(0, 1, "slot of a dropped result");
  check(!slot_free[0][0], "shown result lost its slot before its release");
  check(guard_busy[1], "partition 1 idle while its slot is read");
  give(3, 1, 1, 3);
  send_end(3, 1, 1, 3, ST_OK, 1'b1, 1'b1);
  wait_slot_free(3, 1, "slot of an aborted job");
  release_slot(0, 0);
  check(guard_busy[1], "partition 1 idle while its slot is zeroed");
  wait_slot_free(0, 0, "slot released in the reset");
  check(!guard_busy[1], "partition 1 still busy after the reset drained");
  part_reset[1] = 1'b0;
  release_slot(3, 0);
  check(result_valid == 1'b0, "result left for the reset partition");
endtask

// first half writes an entry, second half on another core reads it, a freed entry reads zero
task automatic test_handover();
  int unsigned waited = 0;
  give(0, 0, 6, 7, HALF_FIRST, 2);
  give(1, 0, 6, 7, HALF_SECOND, 2);
  for (int index = 0; index < 32; index++) begin
    ho_wr[0] = 1'b1;
    ho_addr[0] = ho_addr_t'(index);
    ho_wdata[0] = word_of(0, 2, index, 7);
    step();
  end
  ho_wr[0] = 1'b0;
  check(slot_free[0] == 2'b11, "first half took an output slot");
  for (int index = 0; index <= 32; index++) begin
    ho_rd[1]   = index < 32;
    ho_addr[1] = ho_addr_t'(index);
    @(posedge clk);
    if (index > 0) begin
      check(ho_rdata[1] == word_of(0, 2, index - 1, 7), $sformatf(
            "hand-over word %0d read %h", index - 1, ho_rdata[1]));
    end
    #5;
  end
  ho_rd[1] = 1'b0;
  send_end(1, 0, 6, 7, ST_OK);
  take_result(6, 7, ST_OK, 1'b1, 0);
  ho_free = '{valid: 1'b1, entry: 2'd2, part: 3'd6};
  step();
  ho_free = '0;
  check(!ho_ready[2], "freed entry ready before zeroing");
  check(guard_busy[6], "partition busy while its entry is zeroed");
  while (!ho_ready[2] && waited < 100) begin
    step();
    waited++;
  end
  check(ho_ready[2] && waited >= 30, $sformatf("entry zeroed in %0d cycles", waited));
  release_slot(1, 0);
  give(2, 0, 0, 1, HALF_FIRST, 2);
  for (int index = 0; index <= 32; index++) begin
    ho_rd[2]   = index < 32;
    ho_addr[2] = ho_addr_t'(index);
    @(posedge clk);
    if (index > 0) begin
      check(ho_rdata[2] == '0, $sformatf("freed entry word %0d reads %h", index - 1, ho_rdata[2]));
    end
    #5;
  end
  ho_rd[2] = 1'b0;
endtask

// a failed check raises its cause for the job's partition and releases nothing
task automatic test_alarm();
  give(3, 0, 5, 4);
  write_result(3, 0, 2);
  send_end(3, 0, 5, 4, ST_VERIFY_FAIL);
  check(alarm[ALARM_VERIFY][5] && $countones(alarm) == 1, "verify failure cause not raised");
  step();
  check(alarm == '0, "alarm cause longer than one cycle");
  wait_slot_free(3, 0, "slot of a failed verify");
  take_result(5, 4, ST_VERIFY_FAIL, 1'b0);
  give(3, 1, 7, 2, HALF_NONE, 0, OP_ECDH);
  send_end(3, 1, 7, 2, ST_FAULT);
  check(alarm[ALARM_POINT][7] && $countones(alarm) == 1, "point fault cause not raised");
  take_result(7, 2, ST_FAULT, 1'b0);
  wait_slot_free(3, 1, "slot of a point fault");
  check(slot_free[3] == 2'b11, "slots of core 3 not free");
endtask

// FAULT of every ECC opcode raises POINT for its partition and releases nothing; the other ECC
// failures, an RSA core's FAULT and a job stopped by its partition's reset raise nothing
task automatic test_point_alarm();
  opcode_e ecc_opcodes[6] = '{
      OP_ECDSA_SIGN,
      OP_ECDSA_VERIFY,
      OP_ECDH,
      OP_X25519,
      OP_ECC_IMPORT,
      OP_KG_ECC_PUBLIC
  };
  status_e quiet[4] = '{ST_POINT_INVALID, ST_RETRY, ST_SIG_INVALID, ST_KEY_INVALID};
  foreach (ecc_opcodes[i]) begin
    int core = i % NC;
    int part = (i + 2) % NP;
    wait_slot_free(core, 0, "slot before an ECC job");
    give(core, 0, part, i, HALF_NONE, 0, ecc_opcodes[i]);
    write_result(core, 0, 8);
    send_end(core, 0, part, i, ST_FAULT);
    check(alarm[ALARM_POINT][part] && $countones(alarm) == 1, $sformatf(
          "%s FAULT raised %h", ecc_opcodes[i].name(), alarm));
    take_result(part, i, ST_FAULT, 1'b0);
    wait_slot_free(core, 0, "slot of a faulted ECC job");
  end

  foreach (quiet[i]) begin
    wait_slot_free(1, 1, "slot before an ECC job");
    give(1, 1, 4, 8 + i, HALF_NONE, 0, ecc_opcodes[i]);
    write_result(1, 1, 4);
    send_end(1, 1, 4, 8 + i, quiet[i]);
    check(alarm == '0, $sformatf("%s raised the alarm", quiet[i].name()));
    take_result(4, 8 + i, quiet[i], 1'b0);
  end

  // the code of a valid signature reaches the queue manager with the slot kept
  wait_slot_free(2, 1, "slot before a verify");
  give(2, 1, 5, 12, HALF_NONE, 0, OP_ECDSA_VERIFY);
  send_end(2, 1, 5, 12, ST_OK, 1'b1, 1'b0, 100, 1);
  check(alarm == '0, "valid signature raised the alarm");
  take_result(5, 12, ST_OK, 1'b1, 0, 1);
  release_slot(2, 1);
  wait_slot_free(2, 1, "slot of a valid signature");
  give(2, 1, 5, 13, HALF_NONE, 0, OP_ECDSA_VERIFY);
  send_end(2, 1, 5, 13, ST_SIG_INVALID, 1'b1, 1'b0, 100, 0);
  take_result(5, 13, ST_SIG_INVALID, 1'b0, 0, 0);

  // a core stopped by a partition reset reports FAULT, which is no point fault
  wait_slot_free(0, 1, "slot before an RSA job");
  give(0, 1, 6, 14);
  send_end(0, 1, 6, 14, ST_FAULT);
  check(alarm == '0, "RSA abort raised the point cause");
  take_result(6, 14, ST_FAULT, 1'b0);
  wait_slot_free(0, 1, "slot of an RSA abort");
  give(0, 1, 6, 15, HALF_NONE, 0, OP_ECDSA_SIGN);
  step(3);
  part_reset[6] = 1'b1;
  step(2);
  part_reset[6] = 1'b0;
  step(2);
  send_end(0, 1, 6, 15, ST_FAULT, 1'b1, 1'b1);
  check(alarm == '0, "ECC job stopped by its partition's reset raised the point cause");
  wait_slot_free(0, 1, "slot of an aborted ECC job");
  for (int core = 0; core < NC; core++) begin
    wait_slot_free(core, 0, "slot 0 after the ECC jobs");
    wait_slot_free(core, 1, "slot 1 after the ECC jobs");
  end
endtask

// a slot is zeroed before its next job, so a short result of another partition shows no word of
// the long one before it, and result writes to the other slot go on during the clear
task automatic test_slot_cleared();
  give(2, 0, 1, 6);
  write_result(2, 0, 64);
  send_end(2, 0, 1, 6, ST_OK);
  take_result(1, 6, ST_OK, 1'b1, 64);
  give(2, 1, 4, 8);
  release_slot(2, 0);
  write_result(2, 1, 40);
  check(!slot_free[2][0], "slot given out while it is zeroed");
  send_end(2, 1, 4, 8, ST_OK);
  take_result(4, 8, ST_OK, 1'b1, 40);
  release_slot(2, 1);
  wait_slot_free(2, 0, "slot zeroed beside result writes");
  give(2, 0, 5, 9);
  write_result(2, 0, 3);
  send_end(2, 0, 5, 9, ST_OK);
  take_result(5, 9, ST_OK, 1'b1, 3);
  read_words(2, 0, 64, 3);
  release_slot(2, 0);
  wait_slot_free(2, 0, "slot after the short result");
  wait_slot_free(2, 1, "slot after the long result");
endtask
