// writes, a commit, reads from the buffer and then from the media
task automatic test_smoke();
  needs = NeedReads | NeedFlushes | NeedWrites;
  set_capacity(64);
  for (int i = 0; i < 16; i++) write(line_at(i));
  commit();
  for (int i = 0; i < 16; i++) read(line_at(i));
  flush();
  wait_settled("buffered writes");
  for (int i = 0; i < 16; i++) read(line_at(i));
  read(line_at(100));
  flush();
  wait_settled("reads from the media");
  apb_check(RegCntWrites, 16);
  apb_check(RegCntReads, 33);
  apb_check(RegCntFlushes, 2);
endtask

// Unreleased bursts longer than the capacity, the buffer and the flush queue.
// The source commits what it has passed on once the request port refuses.
task automatic test_p1_unreleased_burst();
  int base;
  needs = NeedReads | NeedFlushes | NeedWrites;
  set_capacity(16);
  u_req.stall_commit = 8;
  base = 0;

  // past the capacity
  for (int i = 0; i < 24; i++) write(line_at(base + i));
  flush();
  commit();
  read(line_at(base + 3));
  wait_settled("burst past the capacity");
  base += 24;

  // past the buffer
  for (int i = 0; i < DEPTH + 16; i++) write(line_at(base + i % (DEPTH / 2)));
  flush();
  commit();
  read(line_at(base + 5));
  wait_settled("burst past the buffer");
  base += DEPTH / 2;

  // past the flush queue, each flush behind one unreleased write
  for (int i = 0; i < FLUSHES + 8; i++) begin
    write(line_at(base + i));
    flush();
  end
  commit();
  wait_settled("flushes past the flush queue");
  base += FLUSHES + 8;

  // flushes alone past the queue, their writes unreleased
  for (int i = 0; i < 4; i++) write(line_at(base + i));
  repeat (FLUSHES + 4) flush();
  commit();
  wait_settled("flush burst");
  check(u_req.commits >= 6, $sformatf("only %0d commits were taken", u_req.commits));
endtask

// A read miss and a later write to its line, with the media port held, at
// each phase of the arbitration and with and without drain drain_first.
task automatic test_p2_miss_order();
  int line;
  needs = NeedReads | NeedWrites | NeedMissOrder;
  set_capacity(DEPTH);
  line = 0;
  for (int drain_first = 0; drain_first < 2; drain_first++) begin
    apb_write(RegDrainHigh, drain_first ? 0 : DEPTH / 2);
    for (int phase = 0; phase < 8; phase++) begin
      for (int ahead = 0; ahead < 3; ahead++) begin
        int miss_line;
        u_media.set_ready_pace(PaceNever);
        for (int i = 0; i < ahead + phase % 3; i++) write(line_at(1000 + line++));
        commit();
        miss_line = line++;
        read(line_at(miss_line));
        write(line_at(miss_line), phase % 2);
        commit(ahead);
        for (int i = 0; i < phase; i++) write(line_at(1000 + line++));
        commit();
        wait_requests("miss and write offered");
        cycles(phase + 2);
        if (phase % 3 == 0) u_media.set_ready_pace(PaceAlways);
        else u_media.set_ready_pace(PaceRandom, 30 + 10 * phase);
        wait_settled($sformatf("phase %0d", phase));
      end
    end
  end
  u_media.set_ready_pace(PaceAlways);
endtask

// W1(X), F, W2(X), C in write-through operation, W1 failing and W2 either
// succeeding or lost
task automatic test_p3_supersede(bit lost);
  logic [ADDR_W-1:0] line;
  needs = NeedReads | NeedFlushes | NeedWrites | NeedErrors | (lost ? NeedFailed : 0);
  set_capacity(DEPTH);
  set_ctrl(1'b0, 1'b0);
  apb_write(RegRetryLimit, 1);
  u_media.set_latency(30, 30);
  line = line_at(7);
  u_media.fail_writes(line, lost ? 3 : 1);
  write(line);
  flush();
  write(line);
  commit();
  wait_settled("supersede");
  check(u_model.superseded_seen == 1, $sformatf("%0d writes superseded, expected 1",
                                                 u_model.superseded_seen));
  u_media.set_latency(2, 12);
  read(line);
  wait_settled("read after the supersede");
  apb_check(RegCntSuperseded, 1);
  apb_check(RegCntWritesLost, lost ? 2 : 0);
  apb_check(RegCntFlushesFailed, lost ? 1 : 0);
  if (lost) begin
    apb_check(RegErrLog, 1 | (ErrKindWriteLost << 1), 32'h7);
    apb_check(RegErrAddrLo, 32'(64'(line)));
  end

  // the same with the flush after both writes and the younger one acknowledged first
  line = line_at(8);
  u_media.set_latency(30, 30);
  u_media.fail_writes(line, lost ? 3 : 1);
  write(line);
  write(line);
  flush();
  commit();
  wait_settled("supersede with the flush after both");
  u_media.set_latency(2, 12);
  read(line);
  wait_settled("second read");
endtask

// Two flushes and more waiting on a write that is lost, then on writes dropped
// by a discard, then one accepted after the loss.
task automatic test_p6_flush_fail_all();
  logic [ADDR_W-1:0] line;
  needs = NeedFlushes | NeedWrites | NeedErrors | NeedFailed;
  set_capacity(DEPTH);
  set_ctrl(1'b0, 1'b0);
  apb_write(RegRetryLimit, 1);
  line = line_at(3);
  u_media.fail_writes(line, 2);
  write(line);
  flush();
  flush();
  write(line_at(4));
  flush();
  commit();
  wait_settled("flushes across a lost write");
  apb_check(RegCntFlushesFailed, 3);
  apb_check(RegCntWritesLost, 1);

  write(line_at(5));
  flush();
  flush();
  discard();
  wait_settled("flushes across a discard");
  apb_check(RegCntFlushesFailed, 5);

  // protected: flushes wait for the commit, and the discard fails them all
  set_ctrl(1'b1, 1'b0);
  write(line_at(6));
  write(line_at(7));
  flush();
  write(line_at(8));
  flush();
  discard();
  wait_settled("protected flushes across a discard");
  apb_check(RegCntFlushesFailed, 7);

  // a loss before a flush was accepted does not fail it
  write(line_at(9));
  commit();
  wait_settled("write after the discards");
  flush();
  wait_settled("flush after the loss");
  apb_check(RegCntFlushesFailed, 7);
  apb_check(RegIrqStatus, IrqWriteLost | IrqFlushFailed, IrqWriteLost | IrqFlushFailed);
endtask

// a line whose write was lost reads back with an error until a later write
task automatic test_p7_read_after_loss();
  logic [ADDR_W-1:0] line;
  needs = NeedReads | NeedWrites | NeedErrors;
  set_capacity(64);
  apb_write(RegRetryLimit, 0);
  apb_write(RegIrqMask, IrqWriteLost | IrqReadError);
  line = line_at(11);
  u_media.fail_writes(line, 1);
  write(line);
  commit();
  wait_settled("lost write");
  read(line);
  wait_settled("read of the lost line");
  check(u_model.reads_error == 1, "the read of the lost line did not return an error");
  apb_check(RegErrLog, 1 | (ErrKindWriteLost << 1), 32'h7);
  apb_check(RegErrAddrLo, 32'(64'(line)));
  check(irq === 1'b1, "irq_o low with WRITE_LOST pending and enabled");
  apb_check(RegCntWritesLost, 1);

  write(line);
  commit();
  wait_settled("rewrite");
  read(line);
  wait_settled("read after the rewrite");
  apb_write(RegIrqStatus, '1);
  apb_write(RegErrLog, 1);
  apb_check(RegErrLog, 0, 32'h1);
  cycles(2);
  check(irq === 1'b0, "irq_o high after its causes were cleared");
endtask

// Writes, reads, commits, discards and acknowledges on one line in the same
// and adjacent cycles.
task automatic test_same_line();
  int line;
  needs = NeedReads | NeedFlushes | NeedWrites;
  set_capacity(DEPTH);
  line = 0;
  for (int gap = 0; gap < 4; gap++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(line++);

    // W then R, R then W
    write(x);
    read(x, gap);
    read(x);
    write(x, gap);
    read(x);
    commit(gap);
    wait_requests("write and read");

    // C with W, R after C
    write(x);
    commit();
    write(x);
    read(x, gap);
    commit();
    wait_requests("commit with a write");

    // R before D dropping the newest W, R after D
    x = line_at(line++);
    write(x);
    commit();
    write(x);
    read(x);
    discard(gap);
    read(x, 1);
    commit();
    wait_requests("discard");

    // D offered in the cycle after a W
    x = line_at(line++);
    write(x);
    discard();
    read(x);
    wait_requests("discard after a write");

    // F with C
    write(x);
    write(line_at(line++));
    flush();
    commit();
    wait_settled($sformatf("gap %0d", gap));

    // hits in the cycles around the acknowledge and the retirement
    u_media.set_latency(3, 3);
    for (int k = 0; k < 8; k++) begin
      x = line_at(line++);
      write(x);
      commit();
      read(x, k);
      read(x);
    end
    wait_settled("hits around acknowledges");
    u_media.set_latency(2, 12);
  end

  // a miss waiting behind unreleased writes that a discard drops, then a write to its line
  u_media.set_ready_pace(PaceNever);
  begin
    logic [ADDR_W-1:0] x;
    x = line_at(line++);
    for (int i = 0; i < 4; i++) write(line_at(line++));
    commit();
    for (int i = 0; i < 3; i++) write(line_at(line++));
    read(x);
    discard(2);
    write(x, 2);
    commit();
    wait_requests("miss behind a discard");
    cycles(10);
    u_media.set_ready_pace(PaceRandom, 50);
    wait_settled("miss behind a discard");
  end
  u_media.set_ready_pace(PaceAlways);
endtask

// register reset values and read back
task automatic test_registers();
  needs = 0;
  apb_check(RegId, IdValue);
  apb_check(RegBuild, (FLUSHES << 24) | (READS << 16) | DEPTH);
  apb_check(RegBuildWidth, (TAG_W << 8) | ADDR_W);
  apb_check(RegCtrl, CtrlProtect);
  apb_check(RegCommand, 0);
  apb_check(RegBudget, 0);
  apb_check(RegCostLine, 1);
  apb_check(RegCostFixed, 0);
  apb_check(RegPfRetries, 0);
  apb_check(RegPfFilter, 4);
  apb_check(RegCommitWait, 64);
  apb_check(RegPfDeadline, 100000);
  apb_check(RegRecordReserve, 256);
  apb_check(RegRecordWait, 1024);
  apb_check(RegRetryLimit, 3);
  apb_check(RegDrainHigh, DEPTH / 2);
  apb_check(RegCapacity, 0);
  apb_check(RegUsage, 0);
  apb_check(RegIrqStatus, 0);
  apb_check(RegIrqMask, 0);
  apb_check(RegErrLog, 0);
  for (int r = 0; r < 11; r++) apb_check(RegCntWrites + 12'(4 * r), 0);
  apb_write(RegBudget, 32'hA5A5_5A5A);
  apb_check(RegBudget, 32'hA5A5_5A5A);
  apb_write(RegCostLine, 32'hFFFF_FFFF);
  apb_check(RegCostLine, 32'h0000_FFFF);
  apb_write(RegPfDeadline, 32'hFFFF_FFFF);
  apb_check(RegPfDeadline, 32'h00FF_FFFF);
  apb_write(RegRetryLimit, 32'hFFFF_FFFF);
  apb_check(RegRetryLimit, 32'hF);
  apb_write(RegIrqMask, 32'hFFFF_FFFF);
  apb_check(RegIrqMask, IrqWriteLost | IrqReadError | IrqFlushFailed | IrqPfActive | IrqPfDone
            | IrqOverCapacity);
  apb_check(RegCapacity, 0);
  apb_check(RegStatus, StatusMediaIdleSeen, StatusMediaIdleSeen);
endtask

// a discard offered while a write to the line of an older released write is in its lookup
task automatic test_p8_discard_lookup();
  int line;
  needs = NeedReads | NeedWrites;
  set_capacity(DEPTH);
  u_media.hold = 1'b1;
  line = 0;
  for (int gap = 0; gap < 3; gap++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(line++);
    write(x);
    commit();
    wait_requests("older write");
    write(x);
    discard(gap);
    read(x);
    read(x, 1);
    write(x);
    discard();
    write(line_at(line++));
    read(x);
    wait_requests("discard after a write");
  end
  u_media.hold = 1'b0;
  wait_settled("discard in a lookup");
endtask

// a hit whose entry a discard or a retirement frees before the hit reads it
task automatic test_p9_hit_reuse();
  int line;
  needs = NeedReads | NeedWrites;
  set_capacity(DEPTH);
  line = 0;
  for (int gap = 0; gap < 3; gap++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(line++);
    write(x);
    read(x);
    discard(gap);
    write(line_at(line++));
    write(line_at(line++));
    commit();
    wait_requests("hit across a discard");
  end
  wait_settled("discard cases");

  // a full ring whose entries retire while reads of them are in their lookup
  u_media.hold = 1'b1;
  for (int i = 0; i < DEPTH; i++) write(line_at(100 + i));
  commit();
  wait_requests("full ring");
  for (int i = 0; i < 3 * DEPTH; i++) begin
    read(line_at(100 + (i * 7) % DEPTH));
    write(line_at(1000 + i));
    if (i % 8 == 7) commit();
  end
  commit();
  cycles(10);
  u_media.set_latency(1, 3);
  u_media.hold = 1'b0;
  wait_settled("retirement under hits");
endtask

// W(X) accepted in t and a commit in t + 1, then a discard of a later write
task automatic test_p10_commit_lookup();
  int line;
  needs = NeedReads | NeedWrites;
  set_capacity(DEPTH);
  u_media.hold = 1'b1;
  line = 0;
  for (int gap = 0; gap < 3; gap++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(line++);
    write(x);
    commit();
    wait_requests("older write");
    write(x);
    commit(gap);
    write(line_at(line++));
    discard();
    read(x);
    wait_requests("commit in a lookup");
  end
  u_media.hold = 1'b0;
  wait_settled("commit in a lookup");
endtask

// a read of a line lost while an older line is still in the drain
task automatic test_p12_read_lost_inflight();
  int behind;
  needs = NeedReads | NeedWrites | NeedErrors;
  set_capacity(DEPTH);
  apb_write(RegRetryLimit, 2);
  behind = 0;
  for (int round = 0; round < 8; round++) begin
    logic [ADDR_W-1:0] older;
    logic [ADDR_W-1:0] x;
    older = line_at(2 * round);
    x = line_at(2 * round + 1);
    u_media.fail_writes(older, 2);
    u_media.fail_writes(x, 3);
    u_media.set_latency(2, 20);
    write(older);
    write(x);
    commit();
    wait_requests("two writes");
    while (u_model.lost_seen <= round) tick();
    if (!u_model.is_final(u_model.writes[u_model.writes.size() - 2].state)) behind++;
    read(x);
    wait_settled("read after the loss");
  end
  $display("p12: %0d of 8 losses came with the older line still in the drain", behind);
  check(behind > 0, "no loss came while the older line was still in the drain");
endtask

// W1(X) fails while W2(X) is offered on a stalled media port
task automatic test_p13_retry_offered();
  needs = NeedWrites | NeedErrors | NeedReads;
  set_capacity(DEPTH);
  apb_write(RegRetryLimit, 2);
  for (int round = 0; round < 4; round++) begin
    logic [ADDR_W-1:0] x;
    x = line_at(round);
    u_media.set_latency(3 + round, 3 + round);
    u_media.fail_writes(x, 1);
    u_media.set_ready_pace(PaceNever);
    write(x);
    write(x);
    commit();
    wait_requests("two writes to one line");
    cycles(6);
    u_media.set_ready_pace(PaceAlways);
    while (u_media.writes == 2 * round) tick();
    u_media.set_ready_pace(PaceNever);
    cycles(12);
    u_media.set_ready_pace(PaceAlways);
    wait_settled("retry and offered write");
    read(x);
    wait_settled("read");
  end
  check(u_model.superseded_seen == 4, $sformatf("%0d writes superseded, expected 4",
                                                 u_model.superseded_seen));
endtask

// pf_i high when reset ends starts nothing until it has been low
task automatic test_p14_pf_at_reset();
  needs = NeedWrites | NeedRecord;
  rst_n <= 1'b0;
  u_supply.pf = 1'b1;
  cycles(4);
  @(posedge clk);
  rst_n <= 1'b1;
  tick();
  cycles(60);
  check(pf_active === 1'b0, "a sequence started from pf_i high at the end of reset");
  apb_check(RegStatus, StepIdle, StatusStepMask);
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  set_capacity(16);
  for (int i = 0; i < 8; i++) write(line_at(i));
  commit();
  wait_settled("writes with pf_i high");
  check(pf_active === 1'b0, "a sequence started while pf_i stayed high");
  u_supply.pf = 1'b0;
  cycles(20);
  for (int i = 0; i < 8; i++) write(line_at(8 + i));
  commit();
  wait_requests("writes");
  power_fail_and_wait("pf_i rising after reset");
endtask

// a budget below the fixed cost leaves the block unprotected even at zero usage
task automatic test_p15_budget_short();
  logic [31:0] status;
  needs = NeedWrites | NeedFlushes;
  set_energy(100, 10, 200, 0);
  apb_check(RegCapacity, 0);
  apb_read(RegStatus, status);
  check((status & StatusProtected) == 0, "protected with a budget below the fixed cost");
  u_media.hold = 1'b1;
  write(line_at(0));
  commit();
  flush();
  wait_requests("write and flush");
  cycles(30);
  check(u_model.flushes_checked == 0, "the flush completed before the media acknowledged its write");
  u_media.hold = 1'b0;
  wait_settled("flush by the media rule");
  set_energy(1000, 10, 200, 0);
  apb_read(RegStatus, status);
  check((status & StatusProtected) != 0, "not protected with a budget that meets the rule");
endtask
