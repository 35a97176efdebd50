// Probes of the power-fail sequence, cleared by sequence_probe_clear at the
// start of each round. Cycles are those of the rising edge that samples the
// signal, as in the budget probes.
longint seq_pf_start;
longint seq_last_ack;
longint seq_first_ack;
longint seq_record_offer;
longint seq_done;
longint seq_stop_ready_last;
int seq_stop_ready_cycles;
bit seq_record_taken;
logic [DataBits-1:0] seq_record_data;
longint seq_access[logic [11:0]];
int seq_taken_in_pf[logic [ADDR_W-1:0]];
longint seq_first_offer[logic [ADDR_W-1:0]];
longint seq_take_cycle[logic [ADDR_W-1:0]];
logic [ADDR_W-1:0] seq_pf_takes[$];

function automatic void sequence_probe_clear();
  seq_pf_start = -1;
  seq_last_ack = -1;
  seq_first_ack = -1;
  seq_record_offer = -1;
  seq_done = -1;
  seq_stop_ready_last = -1;
  seq_stop_ready_cycles = 0;
  seq_record_taken = 1'b0;
  seq_record_data = '0;
  seq_access.delete();
  seq_taken_in_pf.delete();
  seq_first_offer.delete();
  seq_take_cycle.delete();
  seq_pf_takes.delete();
endfunction

initial sequence_probe_clear();

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (psel && penable && pready && pwrite) seq_access[paddr] = cycle;
    if (pf_active === 1'b1 && seq_pf_start < 0) seq_pf_start = cycle;
    if (pf_done === 1'b1 && seq_done < 0) seq_done = cycle;
    if (pf_active === 1'b1 && pf_done !== 1'b1 && commit_ready === 1'b1) begin
      seq_stop_ready_cycles++;
      seq_stop_ready_last = cycle;
    end
    if (ma_valid === 1'b1 && seq_first_ack < 0) seq_first_ack = cycle;
    if (pf_active === 1'b1 && ma_valid === 1'b1 && seq_record_offer < 0) seq_last_ack = cycle;
    if (mc_valid === 1'b1 && mc_write === 1'b1) begin
      if (pf_active === 1'b1 && mc_addr == RecordLine) begin
        if (seq_record_offer < 0) seq_record_offer = cycle;
        if (mc_ready && !seq_record_taken) begin
          seq_record_taken = 1'b1;
          seq_record_data = mc_data;
        end
      end else begin
        if (!seq_first_offer.exists(mc_addr)) seq_first_offer[mc_addr] = cycle;
        if (mc_ready) begin
          if (!seq_take_cycle.exists(mc_addr)) seq_take_cycle[mc_addr] = cycle;
          if (pf_active === 1'b1) begin
            seq_pf_takes.push_back(mc_addr);
            if (seq_taken_in_pf.exists(mc_addr)) seq_taken_in_pf[mc_addr]++;
            else seq_taken_in_pf[mc_addr] = 1;
          end
        end
      end
    end
  end
end

// the shutdown record as the port carried it, with its signature and CRC checked
function automatic record_t sequence_record();
  record_t record;
  check(seq_record_taken, "no shutdown record was taken on the command port");
  check(seq_record_data[31:0] == RecordSignature && seq_record_data[47:32] == RecordVersion,
        $sformatf("shutdown record signature %h, version %h", seq_record_data[31:0],
                  seq_record_data[47:32]));
  check(seq_record_data[8*RecordCrcSpan+:32] == crc32(seq_record_data, RecordCrcSpan),
        $sformatf("shutdown record CRC %h, expected %h", seq_record_data[8*RecordCrcSpan+:32],
                  crc32(seq_record_data, RecordCrcSpan)));
  record.status = int'(seq_record_data[55:48]);
  record.written = int'(seq_record_data[95:64]);
  record.failed = int'(seq_record_data[127:96]);
  record.dropped = int'(seq_record_data[159:128]);
  record.unwritten = int'(seq_record_data[191:160]);
  return record;
endfunction

// media defaults for the next round
function automatic void sequence_media_clear();
  u_media.set_ready_pace(PaceAlways);
  u_media.set_latency(2, 12);
  u_media.take_left = -1;
  u_media.hold = 1'b0;
  u_media.fail_plan.delete();
  u_media.fail_writes_at.delete();
endfunction

// Each round ends in a reset of the block, once the media has answered
// every command.
task automatic sequence_round_end(string what);
  int waited;
  u_media.take_left = -1;
  u_media.hold = 1'b0;
  u_media.set_ready_pace(PaceAlways);
  waited = 0;
  while ((u_media.pending() > 0 || mc_valid === 1'b1) && waited < idle_limit) begin
    tick();
    waited++;
  end
  check(u_media.pending() == 0, $sformatf("%s: %0d media commands still open", what,
                                          u_media.pending()));
  cycles(4);
  u_supply.restore();
  reset_block();
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  sequence_media_clear();
  sequence_probe_clear();
endtask

task automatic wait_until_cycle(longint target);
  while (cycle < target) tick();
endtask

// The test thread runs at the falling edge, so the first cycle with
// pf_active_o high is the one under way when it is seen.
task automatic sequence_wait_active();
  while (pf_active !== 1'b1) tick();
  if (seq_pf_start < 0) seq_pf_start = cycle;
endtask

task automatic sequence_start();
  apb_write(RegCommand, CommandPfStart);
  sequence_wait_active();
endtask

// Retries waiting at the start of a sequence count against PF_RETRIES. P
// writes of separate lines fail once or twice before the sequence, while a
// write of another line is stuck on the stalled command port, so their
// retries wait inside the block and none is offered before the sequence.
// COMMAND.PF_START starts it, a commit ends the stop step, and the port
// frees five cycles into it. At most PF_RETRIES retries go out in the
// sequence, the waiting ones included, and every other waiting write is
// lost at once and counted in lines failed. PROTECT is clear, so that a
// flush after the writes waits for them and fails at a loss.
task automatic test_pf_retry_waiting();
  int round;
  needs = NeedWrites | NeedRecord | NeedErrors | NeedFlushes;
  round = 0;
  for (int failures = 1; failures <= 2; failures++)
  for (int reserve = 0; reserve <= 2; reserve++)
  for (int waiting = 1; waiting <= 3; waiting++) begin
    logic [ADDR_W-1:0] other;
    int allowed;
    int second;
    int retries;
    int written;
    int failed;
    int retries_seen;
    int flushes_failed;
    logic [31:0] log;
    logic [31:0] log_addr;
    record_t record;
    string what;
    what = $sformatf("PF_RETRIES %0d, %0d waiting, %0d failures each", reserve, waiting, failures);

    apb_write(RegRetryLimit, 3);
    apb_write(RegCommitWait, 16);
    apb_write(RegRecordWait, 64);
    set_rule_energy(8, reserve, 1);
    set_ctrl(1'b0, 1'b0);
    flushes_failed = u_model.flushes_failed;
    other = line_at(16 * round + 8);
    u_media.set_latency(6, 6);
    for (int i = 0; i < waiting; i++)
    u_media.fail_plan[line_at(16 * round + i)] = failures == 1 ? '{1'b1, 1'b0} : '{1'b1, 1'b1, 1'b0};
    u_media.take_left = waiting;
    for (int i = 0; i < waiting; i++) write(line_at(16 * round + i));
    write(other);
    flush();
    commit();
    wait_requests(what);
    for (int waited = 0; waited < 200 && u_model.retry_q.size() < waiting; waited++) tick();
    cycles(4);
    check(u_model.retry_q.size() == waiting && mc_valid === 1'b1 && mc_addr == other
          && mc_ready !== 1'b1,
          $sformatf("%s: %0d retries waiting with the other line on the stalled port, expected %0d",
                    what, u_model.retry_q.size(), waiting));

    sequence_start();
    commit();
    wait_until_cycle(seq_pf_start + 4);
    u_media.take_left = -1;
    wait_done(what);
    cycles(20);
    wait_pending_responses();

    // the reserve, spent in order of need
    allowed = waiting < reserve ? waiting : reserve;
    second = failures == 2 ? (allowed < reserve - allowed ? allowed : reserve - allowed) : 0;
    retries = allowed + second;
    written = 1 + (failures == 1 ? allowed : second);
    failed = waiting - (failures == 1 ? allowed : second);
    retries_seen = 0;
    for (int i = 0; i < waiting; i++)
    if (seq_taken_in_pf.exists(line_at(16 * round + i)))
      retries_seen += seq_taken_in_pf[line_at(16 * round + i)];
    record = sequence_record();
    $display("retry waiting: %s: %0d retries in the sequence (expected %0d), record %s (expected written %0d, failed %0d)",
             what, retries_seen, retries, record_text(record), written, failed);
    check(retries_seen == retries, $sformatf(
          "%s: %0d retries issued in the sequence, expected %0d (at most PF_RETRIES, the waiting ones included)",
          what, retries_seen, retries));
    check(record.written == written && record.failed == failed && record.unwritten == 0
          && record.status == (failed > 0 ? RecordMediaError : RecordClean),
          $sformatf("%s: record %s, expected written %0d and failed %0d", what, record_text(record),
                    written, failed));
    apb_check(RegCntWritesLost, 32'(failed));
    check(u_model.flushes_failed - flushes_failed == (failed > 0), $sformatf(
          "%s: %0d failed flushes, expected %0d", what, u_model.flushes_failed - flushes_failed,
          failed > 0));
    apb_read(RegErrLog, log);
    apb_read(RegErrAddrLo, log_addr);
    if (failed > 0)
      check(log[2:0] == 3'(1 | ErrKindWriteLost << 1) && log_addr >= 32'(line_at(16 * round))
            && log_addr < 32'(line_at(16 * round + waiting)), $sformatf(
            "%s: ERR_LOG %h with address %h, expected a write lost on one of the waiting lines",
            what, log, log_addr));
    else check(log[0] == 1'b0, $sformatf("%s: ERR_LOG %h with no write lost", what, log));
    apb_check(RegIrqStatus, failed > 0 ? IrqWriteLost : 0, IrqWriteLost);
    sequence_round_end(what);
    round++;
  end
endtask

// A retry already offered when the sequence starts stays offered, is taken
// and counts against PF_RETRIES, and a retry waiting behind it that the
// reserve does not cover is lost once the retries taken and offered reach the
// reserve, while the port still stalls when that is the offered retry alone
// (PF_RETRIES 0 or 1). 1 + W writes of separate lines fail
// once each with the command port stalled after their first issue, so that
// one retry is offered and W wait. COMMAND.PF_START starts the sequence, a
// commit ends the stop step, and the port frees 24 cycles into it. The
// sequence takes min(1 + W, max(PF_RETRIES, 1)) retries, the offered one
// first, and the others are lost.
task automatic test_pf_retry_offered();
  int round;
  needs = NeedWrites | NeedRecord | NeedErrors;
  round = 0;
  for (int reserve = 0; reserve <= 2; reserve++)
  for (int waiting = 0; waiting <= 2; waiting++) begin
    logic [ADDR_W-1:0] offered;
    bit ours;
    int taken;
    int lost;
    int lost_stalled;
    int taken_seen;
    logic [31:0] lost_early;
    logic [31:0] log;
    logic [31:0] log_addr;
    record_t record;
    string what;
    what = $sformatf("PF_RETRIES %0d, 1 retry offered and %0d waiting", reserve, waiting);
    taken = reserve > 1 ? reserve : 1;
    if (taken > 1 + waiting) taken = 1 + waiting;
    lost = 1 + waiting - taken;
    lost_stalled = reserve <= 1 ? lost : 0;

    apb_write(RegRetryLimit, 3);
    apb_write(RegCommitWait, 16);
    apb_write(RegRecordWait, 64);
    set_rule_energy(8, reserve, 1);
    apb_check(RegStatus, StatusProtected, StatusProtected);
    u_media.set_latency(6, 6);
    for (int i = 0; i <= waiting; i++) u_media.fail_plan[line_at(16 * round + i)] = '{1'b1, 1'b0};
    u_media.take_left = 1 + waiting;
    for (int i = 0; i <= waiting; i++) write(line_at(16 * round + i));
    commit();
    wait_requests(what);
    for (int waited = 0; waited < 200 && u_model.retry_q.size() < 1 + waiting; waited++) tick();
    cycles(4);
    offered = mc_addr;
    ours = 1'b0;
    for (int i = 0; i <= waiting; i++) if (offered == line_at(16 * round + i)) ours = 1'b1;
    check(u_model.retry_q.size() == 1 + waiting && mc_valid === 1'b1 && mc_write === 1'b1 && ours
          && mc_ready !== 1'b1, $sformatf(
          "%s: %0d retries decided and mc_valid_o %b with a write to %h on the stalled port, expected %0d and a retry offered",
          what, u_model.retry_q.size(), mc_valid, mc_addr, 1 + waiting));

    sequence_start();
    commit();
    wait_until_cycle(seq_pf_start + 16);
    apb_read(RegCntWritesLost, lost_early);
    wait_until_cycle(seq_pf_start + 24);
    check(mc_valid === 1'b1 && mc_addr == offered && seq_pf_takes.size() == 0, $sformatf(
          "%s: the retry of %h is no longer offered on the stalled port (mc_valid_o %b, address %h, %0d writes taken)",
          what, offered, mc_valid, mc_addr, seq_pf_takes.size()));
    u_media.take_left = -1;
    wait_done(what);
    cycles(20);

    taken_seen = 0;
    for (int i = 0; i <= waiting; i++)
    if (seq_taken_in_pf.exists(line_at(16 * round + i))) begin
      check(seq_taken_in_pf[line_at(16 * round + i)] == 1, $sformatf(
            "%s: %0d retries of %h taken in the sequence, expected at most 1", what,
            seq_taken_in_pf[line_at(16 * round + i)], line_at(16 * round + i)));
      taken_seen += seq_taken_in_pf[line_at(16 * round + i)];
    end
    record = sequence_record();
    $display("retry offered: %s: offered %h, %0d retries taken in the sequence (expected %0d), first %h, CNT_WRITES_LOST %0d before the port freed (expected %0d), record %s",
             what, offered, taken_seen, taken, seq_pf_takes.size() > 0 ? seq_pf_takes[0] : '0,
             lost_early, lost_stalled, record_text(record));
    check(taken_seen == taken, $sformatf(
          "%s: %0d retries taken in the sequence, expected %0d (the offered one, and at most PF_RETRIES in all)",
          what, taken_seen, taken));
    check(seq_pf_takes.size() > 0 && seq_pf_takes[0] == offered, $sformatf(
          "%s: the first write taken in the sequence is not the offered retry of %h", what,
          offered));
    check(lost_early == 32'(lost_stalled), $sformatf(
          "%s: CNT_WRITES_LOST %0d while the offered retry still waits, expected %0d",
          what, lost_early, lost_stalled));
    check(record.written == taken && record.failed == lost && record.dropped == 0
          && record.unwritten == 0 && record.status == (lost > 0 ? RecordMediaError : RecordClean),
          $sformatf("%s: record %s, expected written %0d and failed %0d", what, record_text(record),
                    taken, lost));
    apb_check(RegCntWritesLost, 32'(lost));
    apb_check(RegCntRetries, 32'(taken));
    apb_read(RegErrLog, log);
    apb_read(RegErrAddrLo, log_addr);
    if (lost > 0)
      check(log[2:0] == 3'(1 | ErrKindWriteLost << 1) && log_addr != 32'(offered)
            && log_addr >= 32'(line_at(16 * round)) && log_addr <= 32'(line_at(16 * round + waiting)),
            $sformatf("%s: ERR_LOG %h with address %h, expected a write lost on a waiting line",
                      what, log, log_addr));
    else check(log[0] == 1'b0, $sformatf("%s: ERR_LOG %h with no write lost", what, log));
    apb_check(RegIrqStatus, lost > 0 ? IrqWriteLost : 0, IrqWriteLost);
    sequence_round_end(what);
    round++;
  end
endtask

// The record follows the last drain acknowledge within 4 cycles, whether
// that acknowledge made the write durable or lost. The write is released by
// the commit that ends the stop step, so it is issued in the drain step.
task automatic test_pf_record_after_loss();
  int latencies[3] = '{3, 8, 20};
  needs = NeedWrites | NeedRecord | NeedErrors;
  for (int lost = 0; lost < 2; lost++)
  foreach (latencies[l]) begin
    logic [ADDR_W-1:0] line;
    record_t record;
    string what;
    what = $sformatf("%s, media latency %0d", lost ? "lost" : "durable", latencies[l]);
    line = line_at(4 * (3 * lost + l));
    apb_write(RegRetryLimit, 0);
    apb_write(RegRecordWait, 64);
    set_rule_energy(8, 0, 1);
    u_media.set_latency(latencies[l], latencies[l]);
    if (lost) u_media.fail_plan[line] = '{1'b1};
    write(line);
    wait_requests(what);
    sequence_start();
    commit();
    wait_done(what);
    cycles(10);
    record = sequence_record();
    $display("record after loss: %s: last drain acknowledge in cycle %0d, record first offered in cycle %0d, %s",
             what, seq_last_ack, seq_record_offer, record_text(record));
    check(seq_last_ack >= 0 && seq_record_offer > seq_last_ack,
          $sformatf("%s: no drain acknowledge before the record", what));
    check(seq_record_offer - seq_last_ack <= 4, $sformatf(
          "%s: record first offered in cycle %0d, %0d cycles after the last drain acknowledge in cycle %0d, at most 4 allowed",
          what, seq_record_offer, seq_record_offer - seq_last_ack, seq_last_ack));
    check(record.written == !lost && record.failed == lost && record.unwritten == 0
          && record.status == (lost ? RecordMediaError : RecordClean),
          $sformatf("%s: record %s", what, record_text(record)));
    sequence_round_end(what);
  end
endtask

// One released write held on a stalled port and let go so that its
// acknowledge lands k cycles before the deadline, or before the cycle in
// which the filtered holdup_low_i rises. From k = 2 the drain has ended
// before the abort, so the record is clean or media error and counts the
// write. In the abort cycle and the cycle before, either count is allowed.
task automatic test_pf_abort_after_drain(bit counters = 1'b0);
  localparam int Latency = 10;
  int round;
  needs = NeedWrites | NeedRecord | NeedErrors | NeedAbortOffers;
  round = 0;
  for (int holdup = 0; holdup < 2; holdup++)
  for (int lost = 0; lost < 2; lost++)
  for (int k = 0; k <= 5; k++) begin
    logic [ADDR_W-1:0] line;
    longint abort_at;
    longint ack_at;
    longint release_at;
    record_t record;
    string what;
    if (counters && k > 3) continue;
    what = $sformatf("%s %s, acknowledge %0d cycles before the abort",
                     lost ? "lost" : "durable", holdup ? "hold-up low" : "deadline", k);
    line = line_at(4 * round);
    apb_write(RegRetryLimit, 0);
    apb_write(RegCommitWait, 0);
    apb_write(RegPfDeadline, holdup ? 100000 : 40);
    apb_write(RegRecordReserve, 0);
    apb_write(RegRecordWait, 64);
    set_rule_energy(8, 0, 1);
    u_media.set_latency(Latency, Latency);
    u_media.set_ready_pace(PaceNever);
    if (lost) u_media.fail_plan[line] = '{1'b1};
    write(line);
    commit();
    wait_requests(what);
    while (mc_valid !== 1'b1) tick();
    sequence_start();

    // the port frees so that the command is taken Latency cycles before the acknowledge
    abort_at = seq_pf_start + (holdup ? 30 : 40);
    ack_at = abort_at - k;
    release_at = ack_at - Latency - 1;
    check(release_at > cycle, $sformatf("%s: release cycle %0d already passed", what, release_at));
    fork
      begin
        wait_until_cycle(release_at);
        u_media.set_ready_pace(PaceAlways);
      end
      if (holdup) begin
        wait_until_cycle(abort_at - 3 - (u_model.pf_filter < 1 ? 1 : u_model.pf_filter));
        u_supply.set_holdup_low(1'b1);
        check(filtered_at(cycle) == abort_at, $sformatf(
              "%s: filtered hold-up low rises in cycle %0d, planned for %0d", what,
              filtered_at(cycle), abort_at));
        u_model.holdup_low_at(filtered_at(cycle));
      end
    join
    wait_done(what);
    cycles(20);

    record = sequence_record();
    $display("abort after drain: %s: abort in cycle %0d, acknowledge in cycle %0d, record first offered in cycle %0d, %s",
             what, abort_at, seq_last_ack, seq_record_offer, record_text(record));
    check(seq_last_ack == ack_at, $sformatf(
          "%s: the acknowledge came in cycle %0d, the test needs it in cycle %0d", what,
          seq_last_ack, ack_at));
    check(record.written + record.failed + record.unwritten == 1,
          $sformatf("%s: record %s counts the write %0d times", what, record_text(record),
                    record.written + record.failed + record.unwritten));
    if (k >= 2) begin
      check(record.status == (lost ? RecordMediaError : RecordClean) && record.written == !lost
            && record.failed == lost, $sformatf(
            "%s: record %s, expected status %0d with the write counted %s, because the drain ended before the abort",
            what, record_text(record), lost ? RecordMediaError : RecordClean,
            lost ? "failed" : "written"));
      check(seq_record_offer - seq_last_ack <= 4, $sformatf(
            "%s: record first offered %0d cycles after the last drain acknowledge, at most 4 allowed",
            what, seq_record_offer - seq_last_ack));
    end else begin
      check(record.status == (lost ? RecordMediaError : RecordClean) && record.unwritten == 0
            || record.status == (holdup ? RecordHoldupLow : RecordDeadline),
            $sformatf("%s: record %s", what, record_text(record)));
    end
    if (counters) sequence_check_counters(what, record);
    sequence_round_end(what);
    round++;
  end
endtask

// CNT_PF_DRAINED and CNT_PF_DROPPED against the record that the port carried
task automatic sequence_check_counters(string what, record_t record);
  logic [31:0] drained;
  logic [31:0] dropped;
  // acknowledges after the record are not the record's
  while (u_media.pending() > 0) tick();
  cycles(8);
  apb_read(RegCntPfDrained, drained);
  apb_read(RegCntPfDropped, dropped);
  $display("counters: %s: CNT_PF_DRAINED %0d, CNT_PF_DROPPED %0d, record written %0d, dropped %0d",
           what, drained, dropped, record.written, record.dropped);
  check(drained == 32'(record.written), $sformatf(
        "%s: CNT_PF_DRAINED %0d, the record's lines written %0d", what, drained, record.written));
  check(dropped == 32'(record.dropped), $sformatf(
        "%s: CNT_PF_DROPPED %0d, the record's lines dropped %0d", what, dropped, record.dropped));
endtask

// CNT_PF_DRAINED and CNT_PF_DROPPED count the record's lines written and
// dropped: in a clean sequence with unreleased writes, with a discard in the
// stop step, with writes whose acknowledges come after the record of an
// abort, and at an abort with the acknowledge in the cycles around it.
task automatic test_pf_counters_record();
  needs = NeedWrites | NeedRecord | NeedErrors;
  for (int scenario = 0; scenario < 3; scenario++) begin
    record_t record;
    string what;
    what = scenario == 0 ? "pf_i, unreleased writes dropped" : scenario == 1 ?
        "discard in the stop step" : "deadline with writes in flight";
    apb_write(RegCommitWait, 8);
    apb_write(RegRecordWait, 64);
    set_rule_energy(16, 1, 1);
    if (scenario == 2) begin
      apb_write(RegPfDeadline, 60);
      apb_write(RegRecordReserve, 0);
      u_media.hold = 1'b1;
    end else u_media.set_ready_pace(PaceNever);
    for (int i = 0; i < 6; i++) write(line_at(32 * scenario + i));
    commit();
    for (int i = 0; i < 3; i++) write(line_at(32 * scenario + 20 + i));
    wait_requests(what);
    if (scenario == 2) while (u_media.pending() < 6) tick();
    if (scenario == 0) begin
      charge_supply();
      power_fail();
      sequence_wait_active();
    end else sequence_start();
    if (scenario == 1) discard();
    if (scenario != 2) u_media.set_ready_pace(PaceAlways);
    wait_done(what);
    cycles(10);
    record = sequence_record();
    $display("counters: %s: %s", what, record_text(record));
    check(scenario == 2 ? record.status == RecordDeadline && record.unwritten == 6
          && record.dropped == 3 : record.status == RecordClean && record.written == 6
          && record.dropped == 3, $sformatf("%s: record %s", what, record_text(record)));
    u_media.hold = 1'b0;
    sequence_check_counters(what, record);
    sequence_round_end(what);
  end
  test_pf_abort_after_drain(1'b1);
endtask

// The stop step lasts COMMIT_WAIT cycles, 0 meaning one, with no commit
// offered, started by COMMAND.PF_START and by pf_i. A wait or deadline lowered
// below the cycles its step has spent ends the step at the end of the cycle
// after the access phase.
task automatic test_pf_commit_wait();
  int waits[5] = '{0, 1, 2, 5, 64};
  needs = NeedWrites | NeedRecord;
  for (int pin = 0; pin < 2; pin++)
  foreach (waits[w]) begin
    record_t record;
    string what;
    int expected;
    what = $sformatf("COMMIT_WAIT %0d, %s", waits[w], pin ? "pf_i" : "COMMAND.PF_START");
    expected = waits[w] == 0 ? 1 : waits[w];
    apb_write(RegCommitWait, waits[w]);
    set_rule_energy(8, 0, 1);
    for (int i = 0; i < 4; i++) write(line_at(8 * (5 * pin + w) + i));
    wait_requests(what);
    if (pin) begin
      charge_supply();
      power_fail();
    end else apb_write(RegCommand, CommandPfStart);
    wait_done(what);
    cycles(10);
    record = sequence_record();
    $display("commit wait: %s: commit_ready_o high for %0d cycles of the stop step from cycle %0d (expected %0d), %s",
             what, seq_stop_ready_cycles, seq_pf_start, expected, record_text(record));
    check(seq_stop_ready_cycles == expected, $sformatf(
          "%s: commit_ready_o high for %0d cycles of the stop step, expected %0d", what,
          seq_stop_ready_cycles, expected));
    check(record.dropped == 4, $sformatf("%s: record %s, expected 4 lines dropped", what,
                                         record_text(record)));
    sequence_round_end(what);
  end

  // COMMIT_WAIT lowered in the stop step
  begin
    longint access;
    apb_write(RegCommitWait, 64);
    set_rule_energy(8, 0, 1);
    for (int i = 0; i < 4; i++) write(line_at(100 + i));
    wait_requests("lowered wait");
    sequence_start();
    cycles(10);
    apb_write(RegCommitWait, 2);
    access = seq_access[RegCommitWait];
    wait_done("COMMIT_WAIT lowered");
    $display("commit wait: COMMIT_WAIT 2 written in cycle %0d of the stop step from cycle %0d, commit_ready_o last high in cycle %0d (expected %0d)",
             access, seq_pf_start, seq_stop_ready_last, access + 1);
    check(seq_stop_ready_last == access + 1, $sformatf(
          "COMMIT_WAIT lowered in the access phase of cycle %0d: commit_ready_o last high in cycle %0d, expected %0d",
          access, seq_stop_ready_last, access + 1));
    sequence_round_end("lowered wait");
  end

  // PF_DEADLINE lowered in the drain step, with a record step of one cycle
  begin
    longint access;
    apb_write(RegPfDeadline, 100000);
    apb_write(RegRecordReserve, 0);
    apb_write(RegRecordWait, 1);
    set_rule_energy(8, 0, 1);
    u_media.set_ready_pace(PaceNever);
    write(line_at(110));
    commit();
    wait_requests("lowered deadline");
    sequence_start();
    commit();
    cycles(20);
    apb_write(RegPfDeadline, 5);
    access = seq_access[RegPfDeadline];
    wait_done("PF_DEADLINE lowered");
    cycles(2);
    $display("commit wait: PF_DEADLINE 5 written in cycle %0d of the sequence from cycle %0d, pf_done_o first high in cycle %0d (expected %0d)",
             access, seq_pf_start, seq_done, access + 3);
    check(seq_done == access + 3, $sformatf(
          "PF_DEADLINE lowered in the access phase of cycle %0d: with a record step of one cycle pf_done_o first high in cycle %0d, expected %0d",
          access, seq_done, access + 3));
    u_media.set_ready_pace(PaceAlways);
    while (!seq_record_taken) tick();
    cycles(10);
    check(sequence_record().status == RecordDeadline, "PF_DEADLINE lowered: record status not deadline");
    sequence_round_end("lowered deadline");
  end

  // RECORD_WAIT lowered in the record step, with the record's acknowledge held
  begin
    longint access;
    apb_write(RegRecordWait, 1000);
    set_rule_energy(8, 0, 1);
    write(line_at(120));
    wait_requests("lowered record wait");
    sequence_start();
    commit();
    while (!seq_record_taken) tick();
    u_media.hold = 1'b1;
    cycles(10);
    apb_write(RegRecordWait, 3);
    access = seq_access[RegRecordWait];
    wait_done("RECORD_WAIT lowered");
    cycles(2);
    $display("commit wait: RECORD_WAIT 3 written in cycle %0d, record first offered in cycle %0d, pf_done_o first high in cycle %0d (expected %0d)",
             access, seq_record_offer, seq_done, access + 2);
    check(seq_done == access + 2, $sformatf(
          "RECORD_WAIT lowered in the access phase of cycle %0d: pf_done_o first high in cycle %0d, expected %0d",
          access, seq_done, access + 2));
    sequence_round_end("lowered record wait");
  end
endtask

// CAPACITY 0, 1 and 3 with 30 released writes held at a stalled port, which
// then frees with a media latency of 60 while COMMAND.PF_START starts the
// sequence 3 cycles before, 2 after or 10 after. Exactly CAPACITY writes first
// offered in the sequence are taken before the first acknowledge.
task automatic test_pf_capacity_count();
  int capacities[3] = '{0, 1, 3};
  int offsets[3] = '{-3, 2, 10};
  int round;
  needs = NeedWrites | NeedRecord;
  round = 0;
  foreach (capacities[c])
  foreach (offsets[o]) begin
    longint ready_at;
    int counted;
    int early;
    int remaining;
    string what;
    what = $sformatf("CAPACITY %0d, sequence %0d cycles after the port frees", capacities[c],
                     offsets[o]);
    apb_write(RegCommitWait, 4);
    set_energy(10 * capacities[c], 10, 0, 0);
    apb_check(RegCapacity, 32'(capacities[c]));
    u_media.set_latency(60, 60);
    u_media.set_ready_pace(PaceNever);
    for (int i = 0; i < 30; i++) write(line_at(32 * round + i));
    commit();
    wait_requests(what);
    cycles(8);

    ready_at = cycle + 10;
    fork
      begin
        wait_until_cycle(ready_at - 1);
        u_media.set_ready_pace(PaceAlways);
      end
      begin
        wait_until_cycle(ready_at + offsets[o] - 2);
        apb_write(RegCommand, CommandPfStart);
      end
    join
    wait_done(what, 10000);
    cycles(10);

    counted = 0;
    early = 0;
    for (int i = 0; i < 30; i++) begin
      logic [ADDR_W-1:0] line;
      line = line_at(32 * round + i);
      if (!seq_take_cycle.exists(line)) continue;
      if (seq_first_offer[line] < seq_pf_start) early++;
      else if (seq_take_cycle[line] < seq_first_ack) counted++;
    end
    remaining = 30 - early;
    $display("capacity count: %s: sequence from cycle %0d, port free from cycle %0d, first acknowledge in cycle %0d, %0d writes first offered before it, %0d first offered in it and taken before the first acknowledge (expected %0d)",
             what, seq_pf_start, ready_at, seq_first_ack, early, counted, capacities[c]);
    check(seq_pf_start == ready_at + offsets[o], $sformatf(
          "%s: sequence started in cycle %0d, planned for %0d", what, seq_pf_start,
          ready_at + offsets[o]));
    check(remaining > capacities[c], $sformatf(
          "%s: only %0d writes left for the sequence, the test needs more than %0d", what,
          remaining, capacities[c]));
    check(counted == capacities[c], $sformatf(
          "%s: %0d writes first offered in the sequence were taken before any acknowledge, expected exactly %0d",
          what, counted, capacities[c]));
    sequence_round_end(what);
    round++;
  end
endtask

// Commands on mc_* for the abort tests, each with the cycle of its first
// offer or of its take. A command is first offered in a cycle with mc_valid_o
// high that follows a take or a cycle with no offer.
typedef struct {
  longint cycle;
  logic [1:0] kind;
  logic [ADDR_W-1:0] addr;
} port_command_t;

port_command_t abort_offers[$];
port_command_t abort_takes[$];
longint abort_ready_rise;
bit abort_port_held;
bit abort_ready_before;

function automatic void abort_probe_clear();
  abort_offers.delete();
  abort_takes.delete();
  abort_ready_rise = -1;
endfunction

initial begin
  abort_probe_clear();
  abort_port_held = 1'b0;
  abort_ready_before = 1'b0;
end

always @(posedge clk) begin
  port_command_t command;
  if (rst_n === 1'b1) begin
    command.cycle = cycle;
    command.kind = mc_id[ID_W-1-:2];
    command.addr = mc_addr;
    if (mc_valid === 1'b1 && !abort_port_held) abort_offers.push_back(command);
    if (mc_valid === 1'b1 && mc_ready === 1'b1) abort_takes.push_back(command);
    abort_port_held = mc_valid === 1'b1 && mc_ready !== 1'b1;
  end else abort_port_held = 1'b0;
  if (mc_ready === 1'b1 && !abort_ready_before) abort_ready_rise = cycle;
  abort_ready_before = mc_ready === 1'b1;
end

function automatic string abort_cycle_text(longint at, longint abort_at);
  return $sformatf("A %s %0d", at < abort_at ? "-" : "+",
                   at < abort_at ? abort_at - at : at - abort_at);
endfunction

// Checks common to the abort tests: no write first offered after A + 1, every
// offered write taken, the record after the last of them with the model's
// counts and the deadline status, pf_done_o after the record, and the stop
// step ending in A, which commit_ready_o shows by being high in every cycle
// from s to A.
task automatic abort_check_port(string what, longint abort_at, longint ready_at, int released,
                                output int write_takes);
  int write_offers;
  int record_offers;
  longint last_take;
  longint last_offer;
  longint record_offer;
  longint record_take;
  record_t record;
  record_t expected;

  write_offers = 0;
  record_offers = 0;
  last_offer = -1;
  record_offer = -1;
  record_take = -1;
  foreach (abort_offers[i]) begin
    if (abort_offers[i].kind == fer_pdc_pkg::ID_WRITE) begin
      write_offers++;
      last_offer = abort_offers[i].cycle;
      check(abort_offers[i].cycle <= abort_at + 1, $sformatf(
            "%s: write to %h first offered in cycle %0d (%s), after the cycle following the abort in cycle %0d",
            what, abort_offers[i].addr, abort_offers[i].cycle,
            abort_cycle_text(abort_offers[i].cycle, abort_at), abort_at));
    end else if (abort_offers[i].kind == fer_pdc_pkg::ID_RECORD) begin
      record_offers++;
      if (record_offer < 0) record_offer = abort_offers[i].cycle;
    end else fail($sformatf("%s: command of kind %0d to %h offered", what, abort_offers[i].kind,
                            abort_offers[i].addr));
  end
  write_takes = 0;
  last_take = -1;
  foreach (abort_takes[i]) begin
    if (abort_takes[i].kind == fer_pdc_pkg::ID_WRITE) begin
      write_takes++;
      last_take = abort_takes[i].cycle;
    end else if (abort_takes[i].kind == fer_pdc_pkg::ID_RECORD && record_take < 0)
      record_take = abort_takes[i].cycle;
  end

  $display("abort: %s: sequence from cycle %0d, abort in cycle %0d, mc_ready_i high from cycle %0d (%s), %0d write commands first offered in the sequence, the last in cycle %0d (%s), %0d writes taken, the last in cycle %0d, record first offered in cycle %0d, pf_done_o from cycle %0d",
           what, seq_pf_start, abort_at, abort_ready_rise,
           abort_cycle_text(abort_ready_rise, abort_at), write_offers, last_offer,
           last_offer < 0 ? "none" : abort_cycle_text(last_offer, abort_at), write_takes,
           last_take, record_offer, seq_done);
  check(abort_ready_rise == ready_at, $sformatf(
        "%s: mc_ready_i rose in cycle %0d, the test needs it high from cycle %0d", what,
        abort_ready_rise, ready_at));
  check(seq_stop_ready_last == abort_at && seq_stop_ready_cycles == abort_at - seq_pf_start + 1,
        $sformatf(
        "%s: commit_ready_o high in %0d cycles of the stop step up to cycle %0d, expected every cycle from %0d to the abort in cycle %0d",
        what, seq_stop_ready_cycles, seq_stop_ready_last, seq_pf_start, abort_at));
  check(write_takes == write_offers + 1, $sformatf(
        "%s: %0d writes taken for the held write and %0d first offered in the sequence", what,
        write_takes, write_offers));
  check(record_offers == 1 && record_offer > last_take, $sformatf(
        "%s: %0d records offered, the first in cycle %0d, after the last write taken in cycle %0d",
        what, record_offers, record_offer, last_take));
  check(seq_done >= 0 && record_take >= 0 && seq_done > record_take, $sformatf(
        "%s: pf_done_o first high in cycle %0d, the record taken in cycle %0d", what, seq_done,
        record_take));

  record = sequence_record();
  expected = u_model.record_expected;
  $display("abort: %s: record %s, the model predicts %s", what, record_text(record),
           record_text(expected));
  check(u_model.records_checked > 0 && record.status == RecordDeadline
        && record.written == expected.written && record.failed == expected.failed
        && record.dropped == expected.dropped && record.unwritten == expected.unwritten
        && record.written + record.failed + record.unwritten == released, $sformatf(
        "%s: record %s, expected status %0d with the model's counts %s and %0d released writes counted once",
        what, record_text(record), RecordDeadline, record_text(expected), released));
endtask

// Twelve released writes of separate lines wait behind the first, which the
// stalled port holds, when COMMAND.PF_START starts the sequence in cycle s,
// the first with pf_active_o high. The deadline counter starts in s, so with
// RECORD_RESERVE 0 the deadline fires in A = s + PF_DEADLINE, and the stop
// step, which COMMIT_WAIT would keep open far longer, ends in A.
// mc_ready_i rises in A - 1, A, A + 1 or A + 2 (+ready=before, at, after or
// late) and stays high. A command loaded in the abort cycle is offered in A + 1
// and none is loaded later, so the writes taken are the first lines of the
// drain and none of them is first offered after A + 1.
task automatic test_pf_abort_held();
  localparam int Lines = 12;
  localparam int Deadline = 60;
  localparam int Latency = 20;
  string ready;
  int offset;
  int taken;
  longint abort_at;
  longint ready_at;
  string what;
  needs = NeedWrites | NeedRecord | NeedAbortOffers;
  if (!$value$plusargs("ready=%s", ready)) ready = "at";
  case (ready)
    "before": offset = -1;
    "at": offset = 0;
    "after": offset = 1;
    "late": offset = 2;
    default: $fatal(1, "unknown +ready=%s", ready);
  endcase
  what = $sformatf("mc_ready_i high from A %s %0d", offset < 0 ? "-" : "+",
                   offset < 0 ? -offset : offset);

  apb_write(RegCommitWait, 1000);
  apb_write(RegPfDeadline, Deadline);
  apb_write(RegRecordReserve, 0);
  apb_write(RegRecordWait, 200);
  set_rule_energy(16, 0, 1);
  u_media.set_latency(Latency, Latency);
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < Lines; i++) write(line_at(i));
  commit();
  wait_requests(what);
  cycles(8);
  check(mc_valid === 1'b1 && mc_write === 1'b1 && mc_addr == line_at(0) && mc_ready !== 1'b1,
        $sformatf("%s: mc_valid_o %b with %h on the stalled port, expected the first write to %h",
                  what, mc_valid, mc_addr, line_at(0)));
  abort_probe_clear();

  sequence_start();
  abort_at = seq_pf_start + Deadline;
  ready_at = abort_at + offset;
  wait_until_cycle(ready_at - 1);
  u_media.set_ready_pace(PaceAlways);
  wait_done(what);
  cycles(Latency + 10);

  abort_check_port(what, abort_at, ready_at, Lines, taken);
  for (int i = 0; i < taken; i++)
  check(abort_takes[i].kind == fer_pdc_pkg::ID_WRITE && abort_takes[i].addr == line_at(i),
        $sformatf("%s: command %0d taken is of kind %0d to %h, expected the write to %h", what, i,
                  abort_takes[i].kind, abort_takes[i].addr, line_at(i)));
  check(abort_takes.size() > 0 && abort_takes[0].cycle == ready_at, $sformatf(
        "%s: the held write was not taken in cycle %0d, the first with mc_ready_i high", what,
        ready_at));
endtask

// A retry waits in the drain when a deadline with RECORD_RESERVE equal to
// PF_DEADLINE fires at once, in the first cycle s of the stop step, so A = s.
// One or two writes fail once each while a write of another line is held on
// the stalled port, and their retries wait behind it. PF_RETRIES 2 covers
// them, so only the abort stops them. COMMAND.PF_START is written two cycles
// before s, and mc_ready_i rises in A, A + 1 or A + 2. No retry may be first
// offered after A + 1.
task automatic test_pf_abort_waiting_retry();
  int round;
  needs = NeedWrites | NeedRecord | NeedErrors | NeedAbortOffers;
  round = 0;
  for (int waiting = 1; waiting <= 2; waiting++)
  for (int offset = 0; offset <= 2; offset++) begin
    logic [ADDR_W-1:0] other;
    longint abort_at;
    longint ready_at;
    int taken;
    int retries_taken;
    string what;
    what = $sformatf("%0d retries waiting, mc_ready_i high from A + %0d", waiting, offset);
    other = line_at(16 * round + 8);

    apb_write(RegRetryLimit, 3);
    apb_write(RegCommitWait, 1000);
    apb_write(RegPfDeadline, 8);
    apb_write(RegRecordReserve, 8);
    apb_write(RegRecordWait, 200);
    set_rule_energy(8, 2, 1);
    u_media.set_latency(6, 6);
    for (int i = 0; i < waiting; i++) u_media.fail_plan[line_at(16 * round + i)] = '{1'b1, 1'b0};
    u_media.take_left = waiting;
    for (int i = 0; i < waiting; i++) write(line_at(16 * round + i));
    write(other);
    commit();
    wait_requests(what);
    for (int waited = 0; waited < 200 && u_model.retry_q.size() < waiting; waited++) tick();
    cycles(4);
    check(u_model.retry_q.size() == waiting && mc_valid === 1'b1 && mc_addr == other
          && mc_ready !== 1'b1,
          $sformatf("%s: %0d retries waiting with %h on the stalled port, expected %0d behind %h",
                    what, u_model.retry_q.size(), mc_addr, waiting, other));
    abort_probe_clear();

    // the sequence starts in the cycle after the access phase
    abort_at = cycle + 2;
    ready_at = abort_at + offset;
    fork
      apb_write(RegCommand, CommandPfStart);
      begin
        wait_until_cycle(ready_at - 1);
        u_media.take_left = -1;
      end
    join
    sequence_wait_active();
    check(seq_pf_start == abort_at && seq_access[RegCommand] + 1 == seq_pf_start, $sformatf(
          "%s: COMMAND.PF_START written in cycle %0d and the sequence started in cycle %0d, planned for %0d",
          what, seq_access[RegCommand], seq_pf_start, abort_at));
    wait_done(what);
    cycles(20);

    abort_check_port(what, abort_at, ready_at, waiting + 1, taken);
    check(abort_takes.size() > 0 && abort_takes[0].addr == other
          && abort_takes[0].cycle == ready_at, $sformatf(
          "%s: the held write to %h was not the first command taken, in cycle %0d", what, other,
          ready_at));
    retries_taken = 0;
    foreach (abort_takes[i])
    if (abort_takes[i].kind == fer_pdc_pkg::ID_WRITE && abort_takes[i].addr != other)
      retries_taken++;
    $display("abort: %s: %0d retries taken after the abort", what, retries_taken);
    sequence_round_end(what);
    round++;
  end
endtask
