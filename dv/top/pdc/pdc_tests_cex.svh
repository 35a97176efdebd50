// One test for each counterexample of the protocol models, named after the
// rule whose removal produces it. The media is held where the trace needs a
// command to wait.

// writes held unreleased while the media is idle and ready, then dropped
task automatic test_cex_released_only();
  needs = NeedWrites | NeedReads;
  set_capacity(2);
  write(line_at(0));
  write(line_at(1));
  commit();
  write(line_at(0));
  write(line_at(1));
  write(line_at(2));
  wait_requests("unreleased writes");
  cycles(40);
  check(u_media.writes == 2, $sformatf("%0d writes reached the media, 2 were released",
                                       u_media.writes));
  read(line_at(0));
  discard();
  read(line_at(0));
  read(line_at(2));
  wait_settled("discard");
endtask

// W1(X) fails after W2(X) was issued: W1 is superseded and never retried
task automatic test_cex_supersede_younger_issued();
  logic [ADDR_W-1:0] x;
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedReads;
  set_capacity(2);
  apb_write(RegRetryLimit, 1);
  x = line_at(0);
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

// W1(X) fails while W2(X) is released but held behind a waiting miss, so not
// yet selected: W1 is retried ahead of W2, not superseded by a write that was
// never issued
task automatic test_cex_supersede_only_issued();
  logic [ADDR_W-1:0] x;
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedReads;
  set_capacity(2);
  apb_write(RegRetryLimit, 1);
  x = line_at(0);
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
  check(u_model.retries_seen == 1 && u_model.superseded_seen == 0,
        $sformatf("%0d retried and %0d superseded, expected one retry", u_model.retries_seen,
                  u_model.superseded_seen));
  read(x);
  wait_settled("read");
endtask

// two flushes waiting on one write that is lost both fail
task automatic test_cex_fail_all_waiting();
  needs = NeedWrites | NeedErrors | NeedFlushes | NeedFailed;
  set_capacity(2);
  set_ctrl(1'b0, 1'b0);
  apb_write(RegRetryLimit, 1);
  u_media.fail_writes(line_at(0), 2);
  write(line_at(0));
  flush();
  write(line_at(1));
  flush();
  commit();
  wait_settled("loss under two flushes");
  check(u_model.flushes_failed == 2, $sformatf("%0d flushes failed, expected 2",
                                               u_model.flushes_failed));
endtask

// flushes waiting for a commit fail when a discard drops their writes
task automatic test_cex_discard_fails_flushes();
  needs = NeedWrites | NeedFlushes | NeedFailed;
  set_capacity(2);
  write(line_at(0));
  commit();
  write(line_at(1));
  flush();
  flush();
  discard();
  write(line_at(1));
  flush();
  commit();
  wait_settled("discard under flushes");
  check(u_model.flushes_failed == 2, $sformatf("%0d flushes failed, expected 2",
                                               u_model.flushes_failed));
endtask

// A miss waits behind unreleased writes, a discard moves the tail back over
// its mark, and a write to its line reuses a dropped entry: the miss still goes first.
task automatic test_cex_discard_clamps_marks();
  needs = NeedWrites | NeedReads | NeedMissOrder;
  set_capacity(2);
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(10 + round);
    u_media.set_ready_pace(PaceNever);
    write(line_at(0));
    commit();
    for (int i = 0; i < round + 1; i++) write(line_at(1));
    read(x);
    discard(round);
    write(x);
    commit();
    wait_requests("miss behind a discard");
    cycles(8);
    u_media.set_ready_pace(PaceAlways);
    wait_settled($sformatf("round %0d", round));
  end
endtask

// a commit takes the usage past the capacity: the flush behind it waits for the media
task automatic test_cex_protect_within_capacity();
  needs = NeedWrites | NeedFlushes;
  set_capacity(2);
  u_media.hold = 1'b1;
  for (int i = 0; i < 3; i++) write(line_at(i));
  flush();
  commit();
  wait_requests("three writes");
  cycles(30);
  check(u_model.flushes_checked == 0, "the flush completed with three lines in flight and a capacity of 2");
  u_media.hold = 1'b0;
  wait_settled("flush after the media");
  check(u_model.flushes_checked == 1, "the flush never completed");
endtask

// failures in the power-fail drain past the reserve are lost at once
task automatic test_cex_pf_retry_cap();
  needs = NeedWrites | NeedErrors | NeedRecord;
  apb_write(RegCommitWait, 8);
  set_rule_energy(2, 1, 1);
  u_media.set_ready_pace(PaceNever);
  write(line_at(0));
  write(line_at(1));
  commit();
  wait_requests("two writes");
  u_media.fail_writes(line_at(0), 1);
  u_media.fail_writes(line_at(1), 1);
  u_media.set_ready_pace(PaceAlways);
  power_fail_and_wait("retry reserve of one");
  check_ledger("two failures, a reserve of one");
  check(u_model.retries_seen == 1 && u_model.lost_seen == 1,
        $sformatf("%0d retries and %0d lost, expected one of each", u_model.retries_seen,
                  u_model.lost_seen));
endtask
