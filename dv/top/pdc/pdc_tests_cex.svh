// One test for each counterexample of the protocol models, repeating the
// trace of the model variant that lacks the rule. X and Y are two lines.
localparam int LineX = 0;
localparam int LineY = 1;

// W1 accepted and never committed, then dropped
task automatic test_cex_released_only();
  needs = NeedWrites | NeedReads;
  set_capacity(2);
  write(line_at(LineY));
  commit();
  write(line_at(LineX));
  wait_requests("unreleased write");
  cycles(40);
  check(u_media.writes == 1, $sformatf("%0d writes reached the media, one was released",
                                       u_media.writes));
  read(line_at(LineX));
  discard();
  read(line_at(LineX));
  wait_settled("discard");
endtask

// W1 and W2 to X both issued, W1 failing after W2 was issued: never retried
task automatic test_cex_supersede_when_younger_issued();
  logic [ADDR_W-1:0] x;
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedReads;
  set_capacity(2);
  apb_write(RegRetryLimit, 1);
  x = line_at(LineX);
  u_media.set_latency(12, 12);
  u_media.fail_writes(x, 1);
  write(x);
  write(x);
  flush();
  commit();
  wait_settled("superseded write");
  check(u_model.superseded_seen == 1 && u_model.retries_seen == 0,
        $sformatf("%0d superseded and %0d retried, expected one superseded and no retry",
                  u_model.superseded_seen, u_model.retries_seen));
  read(x);
  wait_settled("read");
endtask

// W1 to X committed and failing while W2 to X is accepted but not committed:
// W1 is retried, and a discard of W2 in the stop step leaves a drain that ends
task automatic test_cex_supersede_only_if_issued();
  logic [ADDR_W-1:0] x;
  needs = NeedWrites | NeedErrors | NeedRecord;
  apb_write(RegCommitWait, 32);
  apb_write(RegRecordWait, 64);
  set_rule_energy(2, 1, 1);
  apb_write(RegRetryLimit, 1);
  x = line_at(LineX);
  u_media.set_latency(10, 10);
  u_media.fail_writes(x, 1);
  write(x);
  commit();
  write(x);
  wait_requests("two writes, the second unreleased");
  while (u_model.acks_checked == 0) tick();
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  discard();
  wait_done("power failure after the discard");
  cycles(20);
  check(u_model.retries_seen == 1, $sformatf("%0d retries, expected the failed write retried",
                                             u_model.retries_seen));
  check(u_model.record_expected.dropped == 1, $sformatf("%0d lines dropped, expected 1",
                                                        u_model.record_expected.dropped));
  check_ledger("retry of a write whose younger write was dropped");
endtask

// Write-through: W1, F1, F2, a commit, and W1 lost: both flushes fail
task automatic test_cex_fail_all_waiting();
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedFailed;
  set_capacity(2);
  set_ctrl(1'b0, 1'b0);
  apb_write(RegRetryLimit, 1);
  u_media.fail_writes(line_at(LineX), 2);
  write(line_at(LineX));
  flush();
  flush();
  commit();
  wait_settled("loss under two flushes");
  check(u_model.flushes_failed == 2, $sformatf("%0d flushes failed, expected 2",
                                               u_model.flushes_failed));
endtask

// Write-through: W1, F1, a discard: F1 fails
task automatic test_cex_discard_fails_flushes();
  needs = NeedFlushes | NeedFailed;
  set_capacity(2);
  set_ctrl(1'b0, 1'b0);
  write(line_at(LineX));
  flush();
  discard();
  wait_settled("discard under a flush");
  check(u_model.flushes_failed == 1, $sformatf("%0d flushes failed, expected 1",
                                               u_model.flushes_failed));
endtask

// W1 to Y, a miss of X with its mark behind W1, a discard of W1, then W2 to X
// in W1's entry, committed: the miss still goes first
task automatic test_cex_discard_clamps_marks();
  needs = NeedWrites | NeedReads | NeedMissOrder;
  set_capacity(2);
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    u_media.set_ready_pace(PaceNever);
    write(line_at(LineY));
    read(x);
    discard(round);
    write(x);
    commit();
    wait_requests("miss behind a discard");
    cycles(2 + round);
    u_media.set_ready_pace(PaceAlways);
    wait_settled($sformatf("round %0d", round));
  end
endtask

// capacity 2, W1, W2 and W3 to X, F1, a commit: F1 waits for the media
task automatic test_cex_protect_within_capacity();
  needs = NeedWrites | NeedFlushes;
  set_capacity(2);
  u_media.hold = 1'b1;
  for (int i = 0; i < 3; i++) write(line_at(LineX));
  flush();
  commit();
  wait_requests("three writes");
  cycles(30);
  check(u_model.flushes_checked == 0, "the flush completed with a usage of 3 and a capacity of 2");
  u_media.hold = 1'b0;
  wait_settled("flush after the media");
  check(u_model.flushes_checked == 1, "the flush never completed");
endtask

// Capacity 2, PF_RETRIES 1, W1 and W2 to X promised by F1. In the power
// failure W1 fails and is retried, then W2 fails and is lost at once. Misses
// of other lines ahead of each write hold the drain, so that nothing is
// issued before the failure. The second miss stalls the port when W1 fails,
// so W2 may already be selected and supersede W1 instead.
task automatic test_cex_pf_retry_cap();
  logic [ADDR_W-1:0] x;
  logic [ADDR_W-1:0] y;
  int retries;
  int flushes;
  needs = NeedWrites | NeedErrors | NeedRecord | NeedFlushes;
  apb_write(RegCommitWait, 8);
  apb_write(RegRecordWait, 64);
  set_rule_energy(2, 1, 1);
  x = line_at(LineX);
  u_media.set_ready_pace(PaceNever);
  read(line_at(20));
  write(x);
  read(line_at(21));
  write(x);
  flush();
  commit();
  wait_requests("two writes behind misses");
  while (u_model.flushes_checked == 0) tick();
  u_media.fail_plan[x] = '{1'b1, 1'b0, 1'b1};
  u_media.set_latency(4, 4);
  charge_supply();
  power_fail();
  while (!pf_active) tick();

  // the first miss and W1, then the port held with the second miss offered;
  // the port's ready for the next edge is already set when the first is taken
  u_media.set_ready_pace(PaceAlways);
  while (u_media.writes + u_media.reads < 1) tick();
  u_media.set_ready_pace(PaceNever);
  while (u_model.acks_checked == 0) tick();
  cycles(2);
  u_media.set_ready_pace(PaceAlways);
  wait_done("retry reserve of one");
  cycles(20);
  check_ledger("two failures, a reserve of one");
  check(u_model.retries_seen == 1 && u_model.record_expected.failed == 1
        || u_model.retries_seen == 0 && u_model.superseded_seen == 1
           && u_model.record_expected.failed == 0,
        $sformatf("%0d retries, %0d superseded and %0d lines failed in the record, expected a retry and a line failed, or W1 superseded and none failed",
                  u_model.retries_seen, u_model.superseded_seen, u_model.record_expected.failed));
  wait_pending_responses();

  // A write of another line stuck on the port keeps a miss waiting, so
  // nothing of X is selected before the failure. With a capacity of 3, W1,
  // W0 to Y and W5 to Z are the capacity's lines of the sequence, and W2,
  // past it, waits for their outcomes. W2 is then first offered after the
  // retry of W1 is acknowledged on a free port, so the retry and the loss of
  // W2 are both required.
  u_supply.restore();
  reset_block();
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegCommitWait, 8);
  apb_write(RegRecordWait, 64);
  set_rule_energy(3, 1, 1);
  retries = u_model.retries_seen;
  flushes = u_model.flushes_checked;
  y = line_at(LineY);
  u_media.set_ready_pace(PaceNever);
  write(line_at(32));
  commit();
  read(line_at(22));
  write(x);
  write(y);
  flush();
  commit();
  wait_requests("promised writes behind a miss");
  while (u_model.flushes_checked == flushes) tick();
  write(line_at(33));
  commit();
  write(x);
  commit();
  wait_requests("writes past the capacity");
  u_media.fail_plan[x] = '{1'b1, 1'b0, 1'b1};
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  u_media.set_ready_pace(PaceAlways);
  wait_done("retry reserve of one, port free");
  cycles(20);
  check(u_model.retries_seen == retries + 1 && u_model.record_expected.failed == 1,
        $sformatf("%0d retries and %0d lines failed in the record with the port free, expected one of each",
                  u_model.retries_seen - retries, u_model.record_expected.failed));
  wait_pending_responses();
endtask

// capacity 2, W1 to X and F1, then a power failure whose stop step a commit
// ends: F1 completes only once W1 is durable
task automatic test_cex_unprotected_in_power_fail();
  needs = NeedWrites | NeedFlushes | NeedRecord;
  apb_write(RegCommitWait, 32);
  apb_write(RegRecordWait, 64);
  set_rule_energy(2, 1, 1);
  write(line_at(LineX));
  flush();
  wait_requests("write and flush");
  u_media.hold = 1'b1;
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  commit();
  wait_requests("commit in the stop step");
  cycles(30);
  check(u_model.flushes_checked == 0, "the flush completed on the protected rule in the power failure");
  u_media.hold = 1'b0;
  wait_done("flush in the power failure");
  wait_pending_responses();
endtask

// W1 and W2 to X promised, W3 and W4 beyond the capacity, then a power
// failure with W2 failing once: the line past the capacity waits for every
// earlier outcome. A write of another line stuck on the port keeps a miss
// waiting, whose mark holds the drain until the failure, and the capacity of
// 3 covers that write too, so that W1 to W3 are the capacity's lines of the
// sequence and W4 is past it.
task automatic test_cex_pf_over_capacity_waits();
  needs = NeedWrites | NeedErrors | NeedRecord | NeedFlushes;
  apb_write(RegCommitWait, 8);
  apb_write(RegRecordWait, 64);
  set_rule_energy(3, 1, 1);
  u_media.set_ready_pace(PaceNever);
  write(line_at(30));
  commit();
  read(line_at(20));
  write(line_at(LineX));
  write(line_at(LineX));
  flush();
  commit();
  wait_requests("promised writes");
  while (u_model.flushes_checked == 0) tick();
  write(line_at(LineY));
  commit();
  write(line_at(31));
  commit();
  wait_requests("writes past the capacity");
  u_media.fail_plan[line_at(LineX)] = '{1'b0, 1'b1};
  u_media.set_latency(6, 6);
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  cycles(5);
  u_media.set_ready_pace(PaceAlways);
  wait_done("drain past the capacity");
  cycles(20);
  check_ledger("one line past the capacity");
  check(u_model.pf_new_issued == 4, $sformatf(
        "%0d lines first offered in the power failure, expected 4", u_model.pf_new_issued));

  // nothing was selected before the failure, so W4 waits for W1 to W3 exactly
  begin
    int last;
    longint latest;
    last = u_model.writes.size() - 1;
    latest = -1;
    for (int i = last - 3; i < last; i++)
    if (u_model.writes[i].final_cycle > latest) latest = u_model.writes[i].final_cycle;
    check(u_model.writes[last].first_offer > latest, $sformatf(
          "the line past the capacity was first offered at cycle %0d, before the last earlier outcome at cycle %0d",
          u_model.writes[last].first_offer, latest));
  end
  wait_pending_responses();
endtask

// cycle 0 W1 to Y, 1 a read of X and a commit, 2 W2 to X, 3 a commit
task automatic test_cex_miss_mark();
  needs = NeedWrites | NeedReads | NeedMissOrder;
  set_capacity(4);
  for (int round = 0; round < 6; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    if (round % 2) u_media.set_ready_pace(PaceBursty, 50, 1);
    write(line_at(LineY));
    commit();
    read(x);
    write(x);
    commit();
    wait_settled($sformatf("round %0d", round));
    u_media.set_ready_pace(PaceAlways);
  end
endtask

// cycle 0 W1 to X, 1 W2 to X and a commit, 2 a discard, 3 a read of X
task automatic test_cex_discard_quiet();
  needs = NeedWrites | NeedReads;
  set_capacity(4);
  u_media.hold = 1'b1;
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    write(x);
    commit();
    write(x);
    discard();
    read(x);
    wait_requests($sformatf("round %0d", round));
  end
  u_media.hold = 1'b0;
  wait_settled("discard in a lookup");
endtask

// cycle 0 W1 to X, 1 W2 to X and a commit, 3 a discard, 4 a read of X
task automatic test_cex_commit_copies_updated();
  needs = NeedWrites | NeedReads;
  set_capacity(4);
  u_media.hold = 1'b1;
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    write(x);
    commit();
    write(x);
    discard(1);
    read(x, 2);
    wait_requests($sformatf("round %0d", round));
  end
  u_media.hold = 1'b0;
  wait_settled("commit in a lookup");
endtask

// cycle 0 W1 to X, 1 a read of X, 2 a discard, 3 W2 to X while the drain
// holds the data RAM
task automatic test_cex_hit_hold();
  needs = NeedWrites | NeedReads;
  set_capacity(DEPTH);
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    for (int i = 0; i < 16; i++) write(line_at(100 + i));
    commit();
    write(x);
    read(x);
    discard();
    write(x);
    commit();
    wait_settled($sformatf("round %0d", round));
  end
endtask

// cycle 0 W1 to Y, 1 a read of X, 2 a discard with the read in its lookup,
// 3 W2 to X in W1's entry, 4 a commit
task automatic test_cex_clamp_intake_marks();
  needs = NeedWrites | NeedReads | NeedMissOrder;
  set_capacity(4);
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    u_media.set_ready_pace(PaceNever);
    write(line_at(LineY));
    read(x);
    discard();
    write(x);
    commit();
    wait_requests($sformatf("round %0d", round));
    cycles(round);
    u_media.set_ready_pace(PaceAlways);
    wait_settled($sformatf("round %0d", round));
  end
endtask

// W1 to X fails while W2 to X, released, is held behind a miss stuck on the
// stalled port. W2 may count as selected, so W1 is retried ahead of W2 or
// superseded by it. Then the same with W2 released only after the failing
// acknowledge on a free port, where W1 must be retried first.
task automatic test_retry_before_held_write();
  logic [ADDR_W-1:0] x;
  logic [ADDR_W-1:0] y;
  int retries;
  int superseded;
  int acks;
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedReads;
  set_capacity(2);
  apb_write(RegRetryLimit, 1);
  x = line_at(LineX);
  u_media.set_latency(12, 12);
  u_media.fail_writes(x, 1);
  write(x);
  commit();
  wait_requests("first write");
  while (u_media.writes == 0) tick();
  tick();
  u_media.set_ready_pace(PaceNever);
  read(line_at(9));
  write(x);
  flush();
  commit();
  wait_requests("miss and second write");
  while (u_model.acks_checked == 0) tick();
  cycles(4);
  u_media.set_ready_pace(PaceAlways);
  wait_settled("retry ahead of the younger write");
  check(u_model.retries_seen + u_model.superseded_seen == 1,
        $sformatf("%0d retried and %0d superseded, expected one of them", u_model.retries_seen,
                  u_model.superseded_seen));
  read(x);
  wait_settled("read");

  // W2 released after the failure
  retries = u_model.retries_seen;
  superseded = u_model.superseded_seen;
  y = line_at(LineX + 2);
  u_media.fail_writes(y, 1);
  acks = u_model.acks_checked;
  write(y);
  commit();
  write(y);
  wait_requests("first write and an unreleased second");
  while (u_model.acks_checked == acks) tick();
  commit();
  flush();
  wait_settled("retry ahead of a write released after the failure");
  check(u_model.retries_seen == retries + 1 && u_model.superseded_seen == superseded,
        $sformatf("%0d retried and %0d superseded with the port free, expected one retry",
                  u_model.retries_seen - retries, u_model.superseded_seen - superseded));
  read(y);
  wait_settled("read after the retry");
endtask
