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
