// A counter clears only the bits written as 1.
task automatic test_counter_clear();
  needs = NeedWrites;
  set_capacity(16);
  for (int i = 0; i < 5; i++) write(line_at(i));
  commit();
  wait_settled("five writes");
  apb_check(RegCntWrites, 5);
  apb_write(RegCntWrites, 32'h1);
  apb_check(RegCntWrites, 4);
  apb_write(RegCntWrites, 32'h0);
  apb_check(RegCntWrites, 4);
  apb_write(RegCntWrites, 32'hFFFF_FFFF);
  apb_check(RegCntWrites, 0);
endtask

// An interrupt cause is cleared by writing 1 to it, with no error, and is set
// again only by a new event.
task automatic test_irq_clear();
  needs = NeedWrites;
  set_capacity(2);
  u_media.hold = 1'b1;
  for (int i = 0; i < 4; i++) write(line_at(i));
  commit();
  wait_requests("four writes over the capacity");
  cycles(10);
  apb_check(RegIrqStatus, IrqOverCapacity, IrqOverCapacity);
  apb_write(RegIrqStatus, IrqOverCapacity);
  cycles(2);
  apb_check(RegIrqStatus, 0, IrqOverCapacity);
  u_media.hold = 1'b0;
  wait_settled("writes drained");
  apb_check(RegIrqStatus, 0, IrqOverCapacity);
endtask

// A budget that meets the energy rule with no line and nothing more protects an
// empty buffer, and one unit less does not.
task automatic test_budget_exact();
  logic [31:0] status;
  needs = NeedWrites | NeedFlushes;
  set_energy(1000 + 4 * 100, 100, 1000, 4);
  apb_check(RegCapacity, 0);
  apb_read(RegStatus, status);
  check((status & StatusProtected) != 0, "not protected with a budget that fits no line exactly");
  set_energy(1000 + 4 * 100 - 1, 100, 1000, 4);
  apb_check(RegCapacity, 0);
  apb_read(RegStatus, status);
  check((status & StatusProtected) == 0, "protected with a budget one unit below the rule");
  write(line_at(0));
  commit();
  flush();
  wait_settled("write and flush by the media rule");
endtask

// Hold-up low while the stop step still waits for a commit: the sequence goes
// to the record with status HOLDUP_LOW, after dropping the unreleased writes.
task automatic test_pf_abort_stop();
  needs = NeedWrites | NeedRecord;
  apb_write(RegCommitWait, 400);
  set_rule_energy(16, 2, 1);
  for (int i = 0; i < 8; i++) write(line_at(i));
  commit();
  wait_settled("released writes");
  for (int i = 0; i < 4; i++) write(line_at(20 + i));
  wait_requests("unreleased writes");
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  cycles(10);
  u_supply.set_holdup_low(1'b1);
  u_model.holdup_low_at(filtered_at(cycle));
  wait_done("abort in the stop step");
  cycles(20);
endtask

// Hold-up low while the stop step waits for a commit, at several filter
// lengths. The synchronized level is high from the second cycle after the
// first edge that samples holdup_low_i, the filtered level rises once it has
// held for PF_FILTER whole cycles, and the stop step ends in that cycle, so
// commit_ready_o is first low in the cycle after. A pulse one cycle shorter
// than the filter must not abort.
task automatic test_pf_holdup_timing();
  int filters[4] = '{0, 1, 4, 9};
  needs = NeedWrites | NeedRecord;
  foreach (filters[round]) begin
    longint changed;
    longint expected;
    longint seen;
    apb_write(RegPfFilter, filters[round]);
    apb_write(RegCommitWait, 400);
    set_rule_energy(16, 2, 1);
    for (int i = 0; i < 8; i++) write(line_at(64 * round + i));
    commit();
    wait_settled("released writes");
    for (int i = 0; i < 4; i++) write(line_at(64 * round + 20 + i));
    wait_requests("unreleased writes");
    charge_supply();
    power_fail();
    while (!pf_active) tick();
    cycles(10);

    // a pulse shorter than the filter
    if (filters[round] >= 2) begin
      u_supply.set_holdup_low(1'b1);
      repeat (filters[round] - 2) @(posedge clk);
      u_supply.set_holdup_low(1'b0);
      cycles(filters[round] + 8);
      check(commit_ready === 1'b1,
            $sformatf("filter %0d: a hold-up low pulse of %0d cycles ended the stop step",
                      filters[round], filters[round] - 1));
    end

    u_supply.set_holdup_low(1'b1);
    changed = cycle;
    u_model.holdup_low_at(filtered_at(changed));
    expected = filtered_at(changed) + 1;
    seen = -1;
    while (seen < 0 && cycle < changed + 40) begin
      tick();
      if (commit_ready !== 1'b1) seen = cycle;
    end
    check(seen == expected,
          $sformatf("filter %0d: holdup_low_i changed in cycle %0d, stop step ended with commit_ready_o first low in cycle %0d, expected %0d",
                    filters[round], changed, seen, expected));
    wait_done($sformatf("abort with filter %0d", filters[round]));
    cycles(20);
    check(u_model.record_expected.status == RecordHoldupLow && u_model.record_expected.dropped == 4,
          $sformatf("filter %0d: record status %0d with %0d lines dropped", filters[round],
                    u_model.record_expected.status, u_model.record_expected.dropped));
    u_supply.restore();
    reset_block();
    apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  end
endtask
