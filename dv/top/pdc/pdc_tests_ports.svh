// flushes from accept until their responses are taken
int port_flush_outstanding;
int port_flush_most;
int port_flush_accepts;
int port_flush_responses;

// cycles in which an error completion was sampled
longint port_write_error_at;
longint port_read_error_at;
// cycle of the access phase of the last clear of ERR_LOG
longint port_clear_at;

// released writes after a probed commit
bit port_commit_armed;
longint port_commit_at;
longint port_first_write_offer;
int port_drain_writes;
longint port_last_drain_write;
longint port_first_read_data;

initial begin
  port_flush_outstanding = 0;
  port_flush_most = 0;
  port_flush_accepts = 0;
  port_flush_responses = 0;
  port_write_error_at = -1;
  port_read_error_at = -1;
  port_clear_at = -1;
  port_commit_armed = 1'b0;
  port_commit_at = -1;
  port_first_write_offer = -1;
  port_drain_writes = 0;
  port_last_drain_write = -1;
  port_first_read_data = -1;
end

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    port_flush_outstanding = 0;
  end else begin
    if (req_valid && req_ready && req_op == OpFlush) begin
      port_flush_outstanding++;
      port_flush_accepts++;
    end
    if (rsp_valid === 1'b1 && rsp_ready && rsp_op == RspFlush) begin
      port_flush_outstanding--;
      port_flush_responses++;
    end
    if (port_flush_outstanding > port_flush_most) port_flush_most = port_flush_outstanding;

    if (ma_valid === 1'b1 && ma_error) port_write_error_at = cycle;
    if (md_valid === 1'b1 && md_error) port_read_error_at = cycle;
    if (psel && penable && pready && pwrite && paddr == RegErrLog && pwdata[0] && pstrb[0])
      port_clear_at = cycle;

    if (port_commit_at >= 0 && mc_valid === 1'b1 && mc_write
        && 64'(mc_addr) != u_model.record_addr) begin
      if (port_first_write_offer < 0) port_first_write_offer = cycle;
      if (mc_ready) begin
        port_drain_writes++;
        port_last_drain_write = cycle;
      end
    end
    if (port_commit_at >= 0 && md_valid === 1'b1 && port_first_read_data < 0)
      port_first_read_data = cycle;
    if (port_commit_armed && commit_valid && commit_ready && !commit_discard) begin
      port_commit_armed = 1'b0;
      port_commit_at = cycle;
    end
  end
end

// rsp_ready_i high for exactly one cycle
task automatic take_one_response();
  u_req.set_response_pace(PaceAlways);
  tick();
  u_req.set_response_pace(PaceNever);
  tick();
endtask

task automatic wait_media_takes(int writes, int reads, string what);
  int waited;
  waited = 0;
  while ((u_media.writes < writes || u_media.reads < reads) && waited < 400) begin
    tick();
    waited++;
  end
  check(u_media.writes >= writes && u_media.reads >= reads,
        $sformatf("%s: the media took %0d writes and %0d reads, expected %0d and %0d", what,
                  u_media.writes, u_media.reads, writes, reads));
endtask

task automatic wait_pf_active(string what);
  int waited;
  waited = 0;
  while (pf_active !== 1'b1 && waited < 100) begin
    tick();
    waited++;
  end
  check(pf_active === 1'b1, $sformatf("%s: pf_active_o did not rise", what));
endtask

// FLUSHES flushes behind an unreleased write with the response port stalled.
// The commit completes them, and no further flush may be accepted until a
// response is taken, then exactly one for each response.
task automatic test_flush_outstanding_limit();
  int waited;
  int completed;
  needs = NeedFlushes | NeedWrites;
  set_capacity(DEPTH);
  u_req.set_response_pace(PaceNever);
  cycles(2);
  write(line_at(0));
  repeat (FLUSHES + 4) flush();
  waited = 0;
  while (port_flush_accepts < FLUSHES && waited < 200) begin
    tick();
    waited++;
  end
  cycles(20);
  check(port_flush_accepts == FLUSHES, $sformatf(
        "%0d flushes accepted behind the unreleased write, expected FLUSHES (%0d)",
        port_flush_accepts, FLUSHES));

  u_req.push_commit_accepted();
  cycles(40);
  completed = 0;
  foreach (u_model.flushes[tag]) if (u_model.flushes[tag].ok_cycle >= 0) completed++;
  check(completed == port_flush_accepts && completed >= FLUSHES && rsp_valid === 1'b1, $sformatf(
        "after the commit %0d of %0d flushes may complete and rsp_valid_o is %b, expected all, at least FLUSHES (%0d), and 1",
        completed, port_flush_accepts, rsp_valid, FLUSHES));
  check(req_valid === 1'b1 && req_op == OpFlush, "no further flush is offered");
  $display("flush_outstanding_limit: cycle %0d, %0d flushes completed, %0d accepted, most outstanding %0d, FLUSHES %0d",
           cycle, completed, port_flush_accepts, port_flush_most, FLUSHES);
  check(port_flush_most <= FLUSHES, $sformatf(
        "%0d flushes accepted with no response taken, at most FLUSHES (%0d) allowed",
        port_flush_most, FLUSHES));

  // each response taken frees one entry
  for (int taken = 1; taken <= 2; taken++) begin
    take_one_response();
    cycles(20);
    $display("flush_outstanding_limit: cycle %0d, %0d responses taken, %0d flushes accepted, %0d outstanding",
             cycle, port_flush_responses, port_flush_accepts, port_flush_outstanding);
    check(port_flush_responses == taken, $sformatf("%0d flush responses taken, expected %0d",
                                                    port_flush_responses, taken));
    check(port_flush_accepts == FLUSHES + taken && port_flush_outstanding == FLUSHES,
          $sformatf("%0d responses taken: %0d flushes accepted, %0d outstanding, expected %0d and %0d",
                    taken, port_flush_accepts, port_flush_outstanding, FLUSHES + taken, FLUSHES));
  end

  u_req.set_response_pace(PaceAlways);
  wait_settled("flushes after the responses are taken");
  check(port_flush_accepts == FLUSHES + 4, $sformatf("%0d flushes accepted in all, expected %0d",
                                                      port_flush_accepts, FLUSHES + 4));
endtask

// Write-through with the media stalled: F0 waits for its write while
// FLUSHES - 1 flushes are failed by discards and their responses taken. A
// flush queue entry is then free, so one more flush must be accepted at once.
task automatic test_flush_free_any_entry();
  int waited;
  int accepts;
  longint offered;
  needs = NeedFlushes | NeedWrites | NeedFailed;
  set_capacity(DEPTH);
  set_ctrl(1'b0, 1'b0);
  u_media.set_ready_pace(PaceNever);
  write(line_at(0));
  commit();
  flush();
  wait_requests("released write and the first flush");
  cycles(10);
  check(port_flush_outstanding == 1, $sformatf("%0d flushes outstanding before the rounds",
                                               port_flush_outstanding));

  for (int round = 1; round < FLUSHES; round++) begin
    int responses;
    responses = port_flush_responses;
    write(line_at(round));
    flush();
    discard();
    waited = 0;
    while (port_flush_responses == responses && waited < 200) begin
      tick();
      waited++;
    end
    check(port_flush_responses == responses + 1,
          $sformatf("round %0d: the flush behind the discarded write got no response", round));
  end
  check(u_model.flushes_failed == FLUSHES - 1 && port_flush_outstanding == 1, $sformatf(
        "%0d flushes failed and %0d outstanding after the rounds, expected %0d and 1",
        u_model.flushes_failed, port_flush_outstanding, FLUSHES - 1));

  // one more flush and a write behind it
  accepts = port_flush_accepts;
  flush();
  write(line_at(100));
  tick();
  offered = cycle;
  waited = 0;
  while (!u_req.idle() && waited < 100) begin
    tick();
    waited++;
  end
  $display("flush_free_any_entry: flush offered in cycle %0d, %0d flushes outstanding, request port idle after %0d cycles, %0d flushes accepted of %0d",
           offered, port_flush_outstanding, waited, port_flush_accepts - accepts, 1);
  check(port_flush_accepts == accepts + 1 && u_req.idle(), $sformatf(
        "a flush offered with %0d of FLUSHES (%0d) entries in use was not accepted within 100 cycles",
        port_flush_outstanding, FLUSHES));

  u_media.set_ready_pace(PaceAlways);
  commit();
  wait_settled("flushes after the media is released");
endtask

// A write lost by its acknowledge in cycle L and read data with md_error_i in
// cycle L + d. The log must hold the loss for every d >= 0 and the read error
// before it.
task automatic test_log_first_by_decision();
  logic [ADDR_W-1:0] bad_line;
  needs = NeedReads | NeedWrites | NeedErrors;
  set_capacity(DEPTH);
  apb_write(RegRetryLimit, 0);

  // a line left in error by a lost write
  bad_line = line_at(500);
  u_media.fail_writes(bad_line, 1);
  write(bad_line);
  commit();
  wait_settled("line in error");

  for (int d = -5; d <= 6; d++) begin
    logic [ADDR_W-1:0] lost_line;
    logic [ADDR_W-1:0] expected_line;
    logic [63:0] seen_line;
    logic [31:0] log;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint loss_at;
    int expected_kind;
    int moved;
    int writes;
    int reads;
    apb_write(RegErrLog, 1);
    apb_check(RegErrLog, 0, 32'h1);
    lost_line = line_at(600 + d + 5);
    writes = u_media.writes;
    reads = u_media.reads;
    u_media.set_latency(400, 400);
    u_media.fail_writes(lost_line, 1);
    write(lost_line);
    commit();
    read(bad_line);
    wait_media_takes(writes + 1, reads + 1, $sformatf("d %0d", d));
    loss_at = cycle + 12;
    moved = u_media.set_due(1'b1, lost_line, loss_at - 1);
    moved += u_media.set_due(1'b0, bad_line, loss_at + d - 1);
    u_media.set_latency(2, 12);
    port_write_error_at = -1;
    port_read_error_at = -1;
    cycles(30);
    check(moved == 2 && port_write_error_at == loss_at && port_read_error_at == loss_at + d,
          $sformatf("d %0d: error acknowledge in cycle %0d and read error in cycle %0d, expected %0d and %0d",
                    d, port_write_error_at, port_read_error_at, loss_at, loss_at + d));
    wait_settled($sformatf("d %0d", d));

    apb_read(RegErrLog, log);
    apb_read(RegErrAddrLo, addr_lo);
    apb_read(RegErrAddrHi, addr_hi);
    seen_line = {addr_hi, addr_lo};
    expected_kind = d >= 0 ? ErrKindWriteLost : ErrKindReadError;
    expected_line = d >= 0 ? lost_line : bad_line;
    $display("log_first_by_decision: loss in cycle %0d, read error in cycle %0d: ERR_LOG %h, ERR_ADDR %h, expected kind %0d line %h",
             loss_at, loss_at + d, log, seen_line, expected_kind, expected_line);
    check(log[0] && int'(log[2:1]) == expected_kind && seen_line == 64'(expected_line),
          $sformatf("d %0d: ERR_LOG valid %b kind %0d line %h, expected kind %0d line %h", d,
                    log[0], log[2:1], seen_line, expected_kind, expected_line));
  end
endtask

// A clear of ERR_LOG wins over an error decided in its cycle, and an error
// decided before it was either logged and cleared or behind an older one. A
// write lost by its acknowledge in cycle L, then read data with md_error_i in
// cycle L, each against a clear in cycle c for L - c from -5 to 6. The log
// must be empty for L <= c and hold the error for L > c.
task automatic test_log_clear_by_decision();
  logic [ADDR_W-1:0] bad_line;
  int round;
  needs = NeedReads | NeedWrites | NeedErrors;
  set_capacity(DEPTH);
  apb_write(RegRetryLimit, 0);

  // a line left in error by a lost write
  bad_line = line_at(700);
  u_media.fail_writes(bad_line, 1);
  write(bad_line);
  commit();
  wait_settled("line in error");

  round = 0;
  for (int read_error = 0; read_error < 2; read_error++)
  for (int offset = -5; offset <= 6; offset++) begin
    logic [ADDR_W-1:0] line;
    logic [63:0] seen_line;
    logic [31:0] log;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    longint decided_at;
    longint error_at;
    bit logged;
    int moved;
    int writes;
    int reads;
    string what;
    what = $sformatf("%s decided %0d cycles after the clear", read_error ? "read error" : "write loss",
                     offset);
    apb_write(RegErrLog, 1);
    apb_check(RegErrLog, 0, 32'h1);

    line = read_error ? bad_line : line_at(720 + round);
    writes = u_media.writes;
    reads = u_media.reads;
    u_media.set_latency(400, 400);
    if (read_error) read(line);
    else begin
      u_media.fail_writes(line, 1);
      write(line);
      commit();
    end
    wait_media_takes(writes + (read_error ? 0 : 1), reads + read_error, what);
    decided_at = cycle + 20;
    moved = u_media.set_due(!read_error, line, decided_at - 1);
    u_media.set_latency(2, 12);
    port_write_error_at = -1;
    port_read_error_at = -1;
    port_clear_at = -1;

    // the access phase follows the setup cycle in which the write is started
    while (cycle < decided_at - offset - 1) tick();
    apb_write(RegErrLog, 1);
    wait_settled(what);
    cycles(10);

    error_at = read_error ? port_read_error_at : port_write_error_at;
    check(moved == 1 && error_at == decided_at && port_clear_at == decided_at - offset,
          $sformatf("%s: error in cycle %0d and clear in cycle %0d, planned for %0d and %0d", what,
                    error_at, port_clear_at, decided_at, decided_at - offset));
    logged = error_at > port_clear_at;
    apb_read(RegErrLog, log);
    apb_read(RegErrAddrLo, addr_lo);
    apb_read(RegErrAddrHi, addr_hi);
    seen_line = {addr_hi, addr_lo};
    $display("log_clear_by_decision: %s: error in cycle %0d, clear in cycle %0d: ERR_LOG %h, ERR_ADDR %h, expected %s",
             what, error_at, port_clear_at, log, seen_line,
             logged ? $sformatf("kind %0d line %h", read_error, line) : "empty");
    if (logged)
      check(log[2:0] == 3'(1 | (read_error ? ErrKindReadError : ErrKindWriteLost) << 1)
            && seen_line == 64'(line), $sformatf(
            "%s: ERR_LOG valid %b kind %0d line %h, expected kind %0d line %h, because the error came after the clear",
            what, log[0], log[2:1], seen_line, read_error, line));
    else
      check(log[0] == 1'b0 && log[2:1] == '0 && seen_line == '0, $sformatf(
            "%s: ERR_LOG valid %b kind %0d line %h, expected empty, because the clear in cycle %0d wins over an error decided in cycle %0d",
            what, log[0], log[2:1], seen_line, port_clear_at, error_at));
    round++;
  end
endtask

// a power failure whose only media error is the record's acknowledge
task automatic test_media_errors_record();
  logic [31:0] count;
  int media_errors;
  needs = NeedWrites | NeedRecord;
  set_capacity(DEPTH);
  for (int i = 0; i < 8; i++) write(line_at(i));
  commit();
  wait_settled("writes before the power failure");
  apb_write(RegCntMediaErrors, '1);
  apb_check(RegCntMediaErrors, 0);
  media_errors = u_media.write_errors + u_media.read_errors;

  for (int i = 0; i < 4; i++) write(line_at(20 + i));
  wait_requests("unreleased writes");
  u_media.fail_writes(RecordLine, 1);
  apb_write(RegCommand, CommandPfStart);
  wait_pf_active("software start");
  u_req.push_commit_accepted();
  wait_done("record with an error acknowledge");
  cycles(10);
  media_errors = u_media.write_errors + u_media.read_errors - media_errors;
  check(u_model.record_acked && u_model.record_error && media_errors == 1, $sformatf(
        "record acknowledged %b with error %b, %0d media errors in the sequence, expected 1 and 1 and 1",
        u_model.record_acked, u_model.record_error, media_errors));
  apb_read(RegCntMediaErrors, count);
  $display("media_errors_record: CNT_MEDIA_ERRORS %0d, %0d error completions presented by the media",
           count, media_errors);
  check(count == 32'(media_errors), $sformatf(
        "CNT_MEDIA_ERRORS %0d after the record's error acknowledge, expected %0d", count,
        media_errors));
  apb_check(RegCntWritesLost, 0);
  apb_check(RegErrLog, 1 | (ErrKindRecordFailed << 1), 32'h7);
  apb_check(RegErrAddrLo, 32'(64'(RecordLine)));
endtask

// CNT_RETRIES counts a retry when its command is taken: none while it waits
// behind mc_ready_i low, and none for a retry that a deadline abort stops.
task automatic test_retries_counted_at_issue();
  logic [ADDR_W-1:0] line;
  logic [31:0] count;
  longint fail_at;
  int moved;
  needs = NeedWrites | NeedErrors | NeedRecord;
  set_capacity(DEPTH);
  apb_write(RegRetryLimit, 3);
  apb_write(RegCntRetries, '1);

  // the retry waits behind a stalled port
  line = line_at(40);
  u_media.set_latency(300, 300);
  u_media.fail_writes(line, 1);
  write(line);
  commit();
  wait_media_takes(1, 0, "write to fail");
  fail_at = cycle + 10;
  moved = u_media.set_due(1'b1, line, fail_at - 1);
  u_media.set_latency(2, 12);
  while (cycle < fail_at - 3) tick();
  u_media.set_ready_pace(PaceNever);
  cycles(40);
  check(moved == 1 && port_write_error_at == fail_at && u_model.retry_q.size() == 1
        && u_model.retries_seen == 0, $sformatf(
        "error acknowledge in cycle %0d, expected %0d, with %0d retries pending and %0d taken, expected 1 and 0",
        port_write_error_at, fail_at, u_model.retry_q.size(), u_model.retries_seen));
  apb_read(RegCntRetries, count);
  $display("retries_counted_at_issue: cycle %0d, port stalled since cycle %0d, CNT_RETRIES %0d, %0d retries taken on the port",
           cycle, fail_at - 2, count, u_model.retries_seen);
  check(count == 32'(u_model.retries_seen), $sformatf(
        "CNT_RETRIES %0d while the retry waits behind mc_ready_i low, %0d retries taken",
        count, u_model.retries_seen));
  cycles(20);
  u_media.set_ready_pace(PaceAlways);
  wait_settled("retry after the stall");
  apb_read(RegCntRetries, count);
  $display("retries_counted_at_issue: cycle %0d, CNT_RETRIES %0d, %0d retries taken on the port",
           cycle, count, u_model.retries_seen);
  check(u_model.retries_seen == 1 && count == 1, $sformatf(
        "CNT_RETRIES %0d after the retry, %0d retries taken, expected 1 and 1", count,
        u_model.retries_seen));

  // A failing acknowledge from the cycle before a deadline abort to the cycle
  // after it. Only one before the abort may be retried.
  for (int offset = -1; offset < 2; offset++) begin
    longint abort_at;
    int retries;
    reset_block();
    apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    apb_write(RegRecordAddrHi, 32'(64'(RecordLine) >> 32));
    set_energy(longint'(DEPTH + 2) * 10, 10, 0, 2);
    apb_write(RegRetryLimit, 3);
    apb_write(RegPfDeadline, 40);
    apb_write(RegRecordReserve, 0);
    wait_settled("media idle after reset");
    retries = u_model.retries_seen;
    line = line_at(50 + offset);
    u_media.set_latency(300, 300);
    u_media.fail_writes(line, 1);
    write(line);
    commit();
    wait_media_takes(u_media.writes + 1, 0, "write to fail at the abort");
    apb_write(RegCommand, CommandPfStart);
    wait_pf_active("software start");
    u_req.push_commit_accepted();
    tick();
    abort_at = u_model.pf_start_cycle + 40 + offset;
    moved = u_media.set_due(1'b1, line, abort_at - 1);
    u_media.set_latency(2, 12);
    wait_done("abort with the failing acknowledge");
    cycles(10);
    apb_read(RegCntRetries, count);
    $display("retries_counted_at_issue: sequence from cycle %0d, deadline abort in cycle %0d, error acknowledge in cycle %0d, CNT_RETRIES %0d, %0d retries taken, record status %0d",
             u_model.pf_start_cycle, u_model.pf_start_cycle + 40, port_write_error_at, count,
             u_model.retries_seen - retries, u_model.record_expected.status);
    check(moved == 1 && port_write_error_at == abort_at, $sformatf(
          "error acknowledge in cycle %0d, expected %0d", port_write_error_at, abort_at));
    check(u_model.record_expected.status == RecordDeadline, $sformatf(
          "record status %0d, expected the deadline", u_model.record_expected.status));
    check(count == 32'(u_model.retries_seen - retries), $sformatf(
          "CNT_RETRIES %0d with %0d retries taken on the port, error acknowledge %0d cycles after the abort",
          count, u_model.retries_seen - retries, offset));
    check(offset < 0 || u_model.retries_seen == retries, $sformatf(
          "%0d retries taken for an error acknowledge %0d cycles after the abort, expected none",
          u_model.retries_seen - retries, offset));
  end
endtask

// 24 unreleased writes, then READS + 1 misses at a media read latency of 400,
// so the last miss waits for room at the media. The commit's writes, all
// accepted before the misses, must not wait for that room.
task automatic drain_past_miss(bit in_power_fail, int base);
  longint waited;
  int reads;
  string mode;
  if (in_power_fail) mode = "power failure";
  else mode = "normal operation";
  reads = u_media.reads;
  u_media.set_latency(400, 400);
  for (int i = 0; i < 24; i++) write(line_at(base + i));
  for (int i = 0; i <= READS; i++) read(line_at(base + 1000 + i));
  wait_requests("writes and misses");
  wait_media_takes(0, reads + READS, "misses");
  cycles(10);
  check(u_media.reads == reads + READS, $sformatf(
        "%0d misses at the media before the commit, expected READS (%0d)", u_media.reads - reads,
        READS));
  if (in_power_fail) begin
    apb_write(RegCommand, CommandPfStart);
    wait_pf_active("software start");
  end

  port_commit_at = -1;
  port_first_write_offer = -1;
  port_drain_writes = 0;
  port_last_drain_write = -1;
  port_first_read_data = -1;
  port_commit_armed = 1'b1;
  u_req.push_commit_accepted();
  waited = 0;
  while (port_drain_writes < 24 && port_first_read_data < 0 && waited < 1000) begin
    tick();
    waited++;
  end
  $display("drain_past_waiting_miss: %s, commit in cycle %0d, first write offered in cycle %0d, %0d writes taken, the last in cycle %0d, first read data in cycle %0d",
           mode, port_commit_at,
           port_first_write_offer, port_drain_writes, port_last_drain_write, port_first_read_data);
  check(port_commit_at >= 0, "the commit was not accepted");
  measure($sformatf("pdc_drain_past_waiting_miss %s commit to mc_valid_o cycles", mode),
          port_first_write_offer < 0 ? cycle - port_commit_at : port_first_write_offer - port_commit_at,
          4);
  check(port_drain_writes == 24, $sformatf(
        "%0d of 24 released writes taken before read data freed room at the media",
        port_drain_writes));
  port_commit_at = -1;
  u_media.set_latency(2, 12);
endtask

task automatic test_drain_past_waiting_miss();
  needs = NeedReads | NeedWrites | NeedRecord | NeedMeasure;
  set_capacity(DEPTH);
  drain_past_miss(1'b0, 0);
  wait_settled("normal operation", 4000);
  drain_past_miss(1'b1, 100);
  wait_done("power failure");
  wait_pending_responses();
endtask
