// energy costs of the hold-up model, in the budget's unit
localparam int CostWrite = 4;
localparam int CostCycle = 1;
localparam int PowerDownCycles = 8;

// COST_LINE and COST_FIXED by the energy rule, for a media taking a
// line every `line_cycles` cycles at worst and acknowledging within its latency
function automatic longint rule_cost_line(int line_cycles);
  return CostWrite + longint'(line_cycles) * CostCycle;
endfunction

function automatic longint rule_cost_fixed();
  longint cycles_fixed;
  cycles_fixed = 3 + (u_model.pf_filter < 1 ? 1 : u_model.pf_filter) + 2 + u_model.commit_wait
               + READS + u_media.latency_max + u_model.record_wait + PowerDownCycles;
  return cycles_fixed * CostCycle + CostWrite * (READS + 1);
endfunction

// budget for a capacity of `lines` with the reserve, by the rule
task automatic set_rule_energy(int lines, int retries, int line_cycles);
  longint cost_line;
  longint cost_fixed;
  cost_line = rule_cost_line(line_cycles);
  cost_fixed = rule_cost_fixed();
  set_energy(cost_fixed + longint'(lines + retries) * cost_line, cost_line, cost_fixed, retries);
  check(u_model.capacity == lines, $sformatf("budget for %0d lines gave a capacity of %0d", lines,
                                             u_model.capacity));
endtask

task automatic charge_supply();
  u_supply.charge(u_model.budget, CostWrite, CostCycle);
endtask

// The store must last until every promised write is durable and the record
// is acknowledged.
task automatic check_ledger(string what);
  longint needed_until;
  needed_until = u_model.record_ack_cycle;
  $display("ledger: %s, store %0d at pf_i, %0d left at least, %0d cycles and %0d writes drawn, empty at %0d, record acknowledged at %0d",
           what, u_model.budget, u_supply.min_store, u_supply.drawn_cycles, u_supply.drawn_writes,
           u_supply.empty_cycle, needed_until);
  check(needed_until >= 0, $sformatf("%s: the record was never acknowledged", what));
  check(u_supply.empty_cycle < 0 || u_supply.empty_cycle > needed_until,
        $sformatf("%s: the hold-up store ran out at cycle %0d, before the record at %0d", what,
                  u_supply.empty_cycle, needed_until));
endtask

task automatic power_fail_and_wait(string what);
  charge_supply();
  power_fail();
  wait_done(what);
  cycles(20);
endtask

// Write errors in the power-fail drain up to the reserve and past it, with
// the hold-up ledger. Each round ends in reset.
task automatic test_p4_retry_reserve();
  needs = NeedWrites | NeedRecord | NeedErrors;
  for (int round = 0; round < 3; round++) begin
    int failing;
    failing = round == 0 ? 5 : round == 1 ? 8 : 2;
    apb_write(RegCommitWait, 16);
    apb_write(RegRecordWait, 64);
    apb_write(RegRetryLimit, round == 2 ? 1 : 3);
    set_rule_energy(64, 5, 1);
    u_media.set_ready_pace(PaceNever);
    for (int i = 0; i < 48; i++) write(line_at(100 * round + i));
    commit();
    wait_requests("writes before the power failure");
    cycles(4);
    // one failure on each of the first lines, and in the last round repeated ones
    for (int i = 0; i < failing; i++) u_media.fail_writes(line_at(100 * round + 4 * i), round == 2 ? 3 : 1);
    u_media.set_ready_pace(PaceAlways);
    power_fail_and_wait($sformatf("round %0d", round));
    check_ledger($sformatf("round %0d, %0d lines failing", round, failing));
    apb_check(RegCntPfDrained, 32'(u_model.record_expected.written));
    check(u_model.record_expected.status == (round == 0 ? RecordClean : RecordMediaError),
          $sformatf("round %0d: record status %0d", round, u_model.record_expected.status));
    u_supply.restore();
    reset_block();
    apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  end
endtask

// Reset alone with a read and writes in flight at the media, and an access on
// every port in the first cycle after it.
task automatic test_p5_reset_inflight();
  logic [31:0] status;
  needs = NeedReads | NeedWrites;
  set_capacity(64);
  for (int round = 0; round < 3; round++) begin
    logic [ADDR_W-1:0] fresh;
    fresh = line_at(500 + 10 * round);
    for (int i = 0; i < 4; i++) write(line_at(10 * round + i));
    commit();
    read(line_at(400 + round));
    wait_requests("traffic before the reset");
    u_media.hold = 1'b1;
    while (u_media.writes + u_media.reads < 5 * (round + 1)) tick();
    cycles(round);

    rst_n <= 1'b0;
    cycles(3);
    u_req.clear();
    tag_busy.delete();
    write(fresh);
    read(fresh);
    read(line_at(10 * round));
    commit();
    @(posedge clk);
    rst_n <= 1'b1;
    if (round > 0) u_media.hold = 1'b0;
    fork
      apb_read(RegStatus, status);
      begin
        tick();
        if (round == 0) begin
          cycles(30);
          u_media.hold = 1'b0;
        end
      end
    join
    check((status & StatusMediaIdleSeen) == 0 && (status & StatusStepMask) == StepIdle,
          $sformatf("STATUS %h in the first cycle after reset", status));
    apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    set_capacity(64);
    wait_settled($sformatf("after reset %0d", round));
    for (int i = 0; i < 4; i++) read(line_at(10 * round + i));
    read(fresh);
    write(fresh);
    commit();
    read(fresh);
    wait_settled("reads after reset");
    apb_check(RegStatus, StatusMediaIdleSeen, StatusMediaIdleSeen);
  end
endtask

// a power failure during each other activity, chosen by +pf_case
task automatic test_pf_during();
  string pf_case;
  needs = NeedWrites | NeedRecord;
  if (!$value$plusargs("pf_case=%s", pf_case)) pf_case = "unreleased";
  apb_write(RegCommitWait, 24);
  set_rule_energy(48, 4, 2);
  for (int i = 0; i < 24; i++) write(line_at(i));
  commit();
  for (int i = 0; i < 8; i++) read(line_at(200 + i));
  wait_requests("traffic");
  case (pf_case)
    "compute": begin
      apb_write(RegBudget, 32'(u_model.budget / 2));
      apb_write(RegCommand, CommandShadowCommit);
      power_fail();
      cycles(24);
      apb_check(RegCapacity, 32'(u_model.capacity));
      apb_write(RegBudget, 32'(u_model.budget * 2));
      apb_write(RegCommand, CommandShadowCommit);
      cycles(24);
      apb_check(RegCapacity, 32'(u_model.capacity));
    end
    "discard": begin
      for (int i = 0; i < 6; i++) write(line_at(40 + i));
      flush();
      wait_requests("unreleased writes");
      charge_supply();
      power_fail();
      while (!pf_active) tick();
      discard();
      needs |= NeedFailed;
    end
    "retry": begin
      u_media.set_latency(8, 8);
      u_media.fail_writes(line_at(60), 2);
      write(line_at(60));
      commit();
      wait_requests("failing write");
      while (u_media.write_errors == 0) tick();
      charge_supply();
      power_fail();
      needs |= NeedErrors;
    end
    "stall": begin
      u_media.set_ready_pace(PaceNever);
      for (int i = 0; i < 8; i++) write(line_at(70 + i));
      commit();
      wait_requests("writes held at the media");
      charge_supply();
      power_fail();
      cycles(60);
      u_media.set_ready_pace(PaceRandom, 40);
    end
    "rsp_stall": begin
      u_req.set_response_pace(PaceNever);
      for (int i = 0; i < 8; i++) read(line_at(i));
      flush();
      wait_requests("reads held at the response port");
      charge_supply();
      power_fail();
      wait_done("stalled response port");
      u_req.set_response_pace(PaceAlways);
      needs |= NeedReads;
    end
    default: begin
      for (int i = 0; i < 6; i++) write(line_at(80 + i));
      flush();
      wait_requests("unreleased writes");
      charge_supply();
      power_fail();
      needs |= NeedFailed;
    end
  endcase
  wait_done(pf_case);
  cycles(40);
  check(u_model.record_acked, "the record was not acknowledged");
  if (pf_case == "discard" || pf_case == "default" || pf_case == "unreleased")
    check(u_model.record_expected.dropped == 6, $sformatf("%0d lines dropped, expected 6",
                                                          u_model.record_expected.dropped));
  apb_check(RegStatus, StepDone, StatusStepMask);
  apb_check(RegCntPfDropped, 32'(u_model.record_expected.dropped));
  wait_pending_responses();
endtask

task automatic wait_pending_responses();
  int waited;
  waited = 0;
  while (u_model.pending_requests() > 0 && waited < idle_limit) begin
    tick();
    waited++;
  end
  check(u_model.pending_requests() == 0, $sformatf("%0d responses never offered after the power failure",
                                                   u_model.pending_requests()));
endtask

// the deadline and hold-up low aborts, with the drain held at the media
task automatic test_pf_abort();
  string abort;
  needs = NeedWrites | NeedRecord;
  if (!$value$plusargs("abort=%s", abort)) abort = "deadline";
  apb_write(RegCommitWait, 16);
  apb_write(RegPfDeadline, 400);
  apb_write(RegRecordReserve, 100);
  apb_write(RegRecordWait, 64);
  set_rule_energy(64, 2, 1);
  for (int i = 0; i < 16; i++) write(line_at(i));
  commit();
  wait_requests("writes");
  cycles(40);
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < 32; i++) write(line_at(100 + i));
  commit();
  for (int i = 0; i < 5; i++) write(line_at(300 + i));
  wait_requests("writes held at the media");
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  commit();
  cycles(20);
  u_media.set_ready_pace(PaceBursty, 50, 8);
  cycles(20);
  u_media.set_ready_pace(PaceNever);
  while (u_media.pending() > 0) tick();
  if (abort == "holdup") begin
    u_supply.set_holdup_low(1'b1);
    u_model.holdup_low_at(filtered_at(cycle));
  end
  if (abort == "both") begin
    while (cycle < u_model.pf_start_cycle + 300 - 3 - u_model.pf_filter) tick();
    u_supply.set_holdup_low(1'b1);
    u_model.holdup_low_at(filtered_at(cycle));
  end
  // the record waits behind the stalled port until RECORD_WAIT runs out
  cycles(500);
  check(pf_done === 1'b1, "pf_done_o not high after RECORD_WAIT with the port stalled");
  u_media.set_ready_pace(PaceAlways);
  cycles(100);
  check(u_model.records_checked == 1, "the record was never taken");
  if (abort != "both")
    check(u_model.record_expected.status == (abort == "deadline" ? RecordDeadline : RecordHoldupLow),
          $sformatf("record status %0d", u_model.record_expected.status));
  check(u_model.record_expected.unwritten > 0, "no line left unwritten by the abort");
  apb_check(RegStatus, StepDone, StatusStepMask);
  apb_check(RegErrLog, 1 | (ErrKindRecordFailed << 1), 32'h7);
endtask

// pf_i glitches shorter than the filter start nothing, pf_i falling in the
// sequence changes nothing, and software starts one alone
task automatic test_pf_fall();
  needs = NeedWrites | NeedRecord;
  set_rule_energy(32, 2, 1);
  for (int i = 0; i < 16; i++) write(line_at(i));
  commit();
  wait_requests("writes");
  for (int width = 1; width < 4; width++) begin
    u_supply.glitch(width);
    cycles(20);
    check(!pf_active, $sformatf("a glitch of %0d cycles started a sequence", width));
  end
  apb_check(RegStatus, StepIdle, StatusStepMask);
  if ($test$plusargs("software")) begin
    for (int i = 0; i < 8; i++) write(line_at(40 + i));
    commit();
    wait_requests("writes");
    charge_supply();
    apb_write(RegCommand, CommandPfStart);
  end else begin
    u_media.set_ready_pace(PaceRandom, 30);
    for (int i = 0; i < 8; i++) write(line_at(40 + i));
    commit();
    wait_requests("writes");
    power_fail_and_wait("pf_i");
    u_supply.set_pf(1'b0);
    cycles(3);
    u_supply.set_pf(1'b1);
    cycles(2);
    u_supply.set_pf(1'b0);
  end
  wait_done("sequence");
  cycles(50);
  check(u_model.records_checked == 1, $sformatf("%0d records written", u_model.records_checked));
  check(pf_active && pf_done, "pf_active_o or pf_done_o fell after pf_i fell");
endtask

// budget shrinks and grows under traffic
task automatic test_budget_change();
  int line;
  needs = NeedFlushes | NeedWrites | NeedReads;
  line = 0;
  u_media.set_ready_pace(PaceRandom, 40);
  u_media.set_latency(4, 30);
  for (int step = 0; step < 12; step++) begin
    int lines;
    lines = step % 4 == 0 ? 0 : step % 4 == 1 ? DEPTH / 2 : step % 4 == 2 ? 8 : DEPTH;
    for (int burst = 0; burst < 6; burst++) begin
      for (int i = 0; i < 12; i++) write(line_at(line++ % 300));
      flush();
      read(line_at($urandom_range(300)));
      commit();
    end
    cycles($urandom_range(30, 5));
    set_capacity(lines);
    apb_check(RegCapacity, 32'(lines));
  end
  wait_settled("budget changes");
endtask

// PROTECT and AUTO_COMMIT changed under traffic
task automatic test_mode_live();
  int line;
  needs = NeedFlushes | NeedWrites;
  set_capacity(DEPTH / 2);
  line = 0;
  u_media.set_ready_pace(PaceRandom, 60);
  for (int step = 0; step < 16; step++) begin
    for (int burst = 0; burst < 4; burst++) begin
      for (int i = 0; i < 8; i++) write(line_at(line++ % 200), $urandom_range(1));
      flush();
      commit($urandom_range(3));
    end
    cycles($urandom_range(12));
    set_ctrl(step % 3 != 1, step % 4 >= 2);
  end
  set_ctrl(1'b1, 1'b0);
  commit();
  wait_settled("mode changes");
endtask

// probes of the record after the last acknowledge, by the rising edge that
// samples each signal
longint record_probe_stop;
longint record_probe_drain;
longint record_probe_take;
longint record_probe_ack;
longint record_probe_offer;
longint record_probe_record_ack;
longint record_probe_done;

initial begin
  record_probe_stop = -1;
  record_probe_drain = -1;
  record_probe_take = -1;
  record_probe_ack = -1;
  record_probe_offer = -1;
  record_probe_record_ack = -1;
  record_probe_done = -1;
end

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (pf_active === 1'b1 && record_probe_stop < 0) record_probe_stop = cycle;
    if (pf_active === 1'b1 && commit_ready === 1'b0 && !(commit_valid && commit_discard)
        && record_probe_drain < 0)
      record_probe_drain = cycle;
    if (mc_valid === 1'b1 && mc_write === 1'b1) begin
      if (mc_addr != RecordLine && mc_ready) record_probe_take = cycle;
      if (mc_addr == RecordLine && pf_active === 1'b1 && record_probe_offer < 0)
        record_probe_offer = cycle;
    end
    if (ma_valid === 1'b1) begin
      if (ma_id[ID_W-1-:2] == 2'd2) record_probe_record_ack = cycle;
      else record_probe_ack = cycle;
    end
    if (pf_done === 1'b1 && record_probe_done < 0) record_probe_done = cycle;
  end
end

// One released write held on the stalled port through a stop step of
// COMMIT_WAIT cycles with no commit, taken 8 cycles before the drain step and
// acknowledged in the last stop cycle, the first drain cycle or the second
// (+ack_at=stop_end, drain_first, drain_second), durable or lost (+lost).
// The record must be offered at most 4 cycles after the acknowledge, counted
// from the first drain cycle for an earlier one.
task automatic test_pf_record_ack();
  localparam int CommitWait = 12;
  localparam int TakeBefore = 8;
  localparam int RecordAckLatency = 5;
  string ack_at;
  string what;
  bit lost;
  int offset;
  logic [ADDR_W-1:0] line;
  longint stop_first;
  longint drain_first;
  longint take_at;
  longint planned_ack;
  longint counted_from;
  record_t record;

  if (!$value$plusargs("ack_at=%s", ack_at)) ack_at = "drain_first";
  lost = $test$plusargs("lost");
  case (ack_at)
    "stop_end": offset = -1;
    "drain_first": offset = 0;
    "drain_second": offset = 1;
    default: $fatal(1, "unknown +ack_at=%s", ack_at);
  endcase
  if (lost) what = {"pdc_pf_record_ack_", ack_at, "_lost"};
  else what = {"pdc_pf_record_ack_", ack_at, "_durable"};
  needs = NeedWrites | NeedRecord | NeedMeasure | NeedRecordLatency | (lost ? NeedErrors : 0);

  apb_write(RegRetryLimit, 0);
  apb_write(RegCommitWait, CommitWait);
  apb_write(RegPfDeadline, 4000);
  apb_write(RegRecordReserve, 0);
  apb_write(RegRecordWait, 64);
  set_rule_energy(8, 0, 1);
  line = line_at(7);
  u_media.set_ready_pace(PaceNever);
  if (lost) u_media.fail_plan[line] = '{1'b1};
  write(line);
  commit();
  wait_requests(what);
  while (mc_valid !== 1'b1) tick();
  cycles(4);

  // The stop step starts in the first cycle that samples pf_active_o high
  // and, with no commit or discard, lasts exactly COMMIT_WAIT cycles, so the
  // drain step starts in d = s + COMMIT_WAIT. The port shows d as the first
  // cycle of the sequence with commit_ready_o low.
  apb_write(RegCommand, CommandPfStart);
  while (pf_active !== 1'b1) tick();
  stop_first = cycle;
  drain_first = stop_first + CommitWait;
  check(mc_valid === 1'b1 && mc_write === 1'b1 && mc_addr == line, $sformatf(
        "%s: the write to %h is not offered on the stalled port at the start of the stop step",
        what, line));

  // A port that turns ready in cycle c - 1 lets the media take the write in
  // cycle c, and a latency of L brings its acknowledge in c + L.
  take_at = drain_first - TakeBefore;
  planned_ack = drain_first + offset;
  u_media.set_latency(int'(planned_ack - take_at), int'(planned_ack - take_at));
  wait_until_cycle(take_at - 1);
  u_media.set_ready_pace(PaceAlways);
  wait_until_cycle(take_at + 1);
  u_media.set_latency(RecordAckLatency, RecordAckLatency);
  wait_done(what);
  cycles(20);

  counted_from = record_probe_ack > record_probe_drain ? record_probe_ack : record_probe_drain;
  record = sequence_record();
  $display("record ack: %s: stop step from cycle %0d, drain step from cycle %0d (expected %0d), write taken in cycle %0d, acknowledged in cycle %0d, record expected by cycle %0d, first offered in cycle %0d, acknowledged in cycle %0d, pf_done_o from cycle %0d, %s",
           what, record_probe_stop, record_probe_drain, drain_first, record_probe_take,
           record_probe_ack, counted_from + 4, record_probe_offer, record_probe_record_ack,
           record_probe_done, record_text(record));
  check(record_probe_stop == stop_first && record_probe_drain == drain_first, $sformatf(
        "%s: stop step from cycle %0d and drain step from cycle %0d, expected %0d and %0d",
        what, record_probe_stop, record_probe_drain, stop_first, drain_first));
  check(record_probe_take == take_at && record_probe_ack == planned_ack, $sformatf(
        "%s: write taken in cycle %0d and acknowledged in cycle %0d, the test needs %0d and %0d",
        what, record_probe_take, record_probe_ack, take_at, planned_ack));
  record_expect(what, record, lost ? RecordMediaError : RecordClean, !lost, lost);
  check(record_probe_record_ack >= 0 && record_probe_done == record_probe_record_ack + 1,
        $sformatf("%s: record acknowledged in cycle %0d, pf_done_o first high in cycle %0d",
                  what, record_probe_record_ack, record_probe_done));
  check(record_probe_offer > record_probe_ack, $sformatf(
        "%s: record first offered in cycle %0d, not after the acknowledge in cycle %0d", what,
        record_probe_offer, record_probe_ack));
  measure($sformatf("%s record latency cycles", what), record_probe_offer - counted_from, 4);
endtask

// port watch of the record rounds, filled by record_watch
longint watch_ack_q[$];
longint watch_offer_cycle[$];
logic watch_offer_write[$];
logic [ADDR_W-1:0] watch_offer_addr[$];

function automatic void record_probe_clear();
  record_probe_stop = -1;
  record_probe_drain = -1;
  record_probe_take = -1;
  record_probe_ack = -1;
  record_probe_offer = -1;
  record_probe_record_ack = -1;
  record_probe_done = -1;
  watch_ack_q.delete();
  watch_offer_cycle.delete();
  watch_offer_write.delete();
  watch_offer_addr.delete();
endfunction

// Watches the command and acknowledge ports from the current cycle until
// pf_done_o is high, listing every write acknowledge but the record's and
// every command at its first offer. With ready_at set, mc_ready_i first
// samples high in that cycle, and the media latency drops to 5 once the
// command then taken has its latency.
task automatic record_watch(longint ready_at, int limit, bit offered);
  bit previous_valid;
  bit previous_ready;
  longint last;
  previous_valid = offered;
  previous_ready = 1'b0;
  last = cycle + limit;
  while (pf_done !== 1'b1 && cycle < last) begin
    if (ma_valid === 1'b1 && ma_id[ID_W-1-:2] != 2'd2) watch_ack_q.push_back(cycle);
    if (mc_valid === 1'b1 && (!previous_valid || previous_ready)) begin
      watch_offer_cycle.push_back(cycle);
      watch_offer_write.push_back(mc_write);
      watch_offer_addr.push_back(mc_addr);
    end
    previous_valid = mc_valid === 1'b1;
    previous_ready = mc_ready === 1'b1;
    if (ready_at >= 0 && cycle == ready_at - 1) u_media.set_ready_pace(PaceAlways);
    if (ready_at >= 0 && cycle == ready_at + 1) u_media.set_latency(5, 5);
    tick();
  end
  check(pf_done === 1'b1, $sformatf("pf_done_o not high %0d cycles into the watch", limit));
endtask

// Writes a register and returns its access cycle, the one that samples
// pready_o high, counted from the call.
task automatic apb_access_offset(input logic [11:0] addr, input logic [31:0] data,
                                 output int offset);
  longint call_at;
  longint access_at;
  call_at = cycle;
  access_at = -1;
  fork
    apb_write(addr, data);
  join_none
  for (int waited = 0; waited < 70 && access_at < 0; waited++) begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && paddr == addr) access_at = cycle;
    tick();
  end
  wait fork;
  check(access_at >= 0, $sformatf("no access phase seen for the write of %h", addr));
  offset = int'(access_at - call_at);
endtask

function automatic string cycle_list(longint list[$]);
  string text;
  text = "";
  foreach (list[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", list[i])};
  return text;
endfunction

// The record against the model's prediction and the expected counts
function automatic void record_expect(string what, record_t record, int status, int written,
                                      int failed);
  check(record.status == u_model.record_expected.status
        && record.written == u_model.record_expected.written
        && record.failed == u_model.record_expected.failed
        && record.dropped == u_model.record_expected.dropped
        && record.unwritten == u_model.record_expected.unwritten, $sformatf(
        "%s: record %s, the model predicts %s", what, record_text(record),
        record_text(u_model.record_expected)));
  check(record.status == status && record.written == written && record.failed == failed
        && record.dropped == 0 && record.unwritten == 0, $sformatf(
        "%s: record %s, expected status %0d, written %0d, failed %0d and none dropped or unwritten",
        what, record_text(record), status, written, failed));
endfunction

// A write made durable well before the sequence, READS - 1 misses held at
// the media, miss M1 on the stalled port and M2 accepted behind it, then
// COMMAND.PF_START with COMMIT_WAIT 1, so that the drain step starts in
// d = s + 1. mc_ready_i first samples high in d + 1, d + 2 or d + 3, one round
// each. The earlier acknowledge counts as one in d, so the drain step ends
// with d + 2, the record is due from d + 3, nothing but the record may be
// first offered from then until the record, and the record must be offered
// by d + 4.
task automatic test_pf_record_before_waiting_miss();
  needs = NeedReads | NeedWrites | NeedRecord | NeedMeasure | NeedRecordLatency;
  for (int round = 0; round < 3; round++) begin
    logic [ADDR_W-1:0] line;
    logic [ADDR_W-1:0] first_miss;
    logic [ADDR_W-1:0] second_miss;
    longint stop_first;
    longint drain_first;
    longint ready_at;
    longint counted_from;
    longint due;
    record_t record;
    string what;
    what = $sformatf("pdc_pf_record_before_waiting_miss round %0d, mc_ready_i from d + %0d",
                     round, round + 1);
    record_probe_clear();

    apb_write(RegCommitWait, 1);
    apb_write(RegPfDeadline, 4000);
    apb_write(RegRecordReserve, 0);
    apb_write(RegRecordWait, 64);
    set_rule_energy(8, 0, 1);
    line = line_at(100 * round);
    first_miss = line_at(100 * round + READS);
    second_miss = line_at(100 * round + READS + 1);
    u_media.set_latency(2, 6);
    write(line);
    commit();
    wait_settled($sformatf("%s: durable write", what));
    cycles(20);

    // misses held at the media, then two more on the stalled port
    u_media.set_latency(400, 400);
    for (int i = 1; i < READS; i++) read(line_at(100 * round + i));
    wait_requests(what);
    for (int waited = 0; waited < 200 && u_media.reads_in_flight < READS - 1; waited++) tick();
    u_media.set_ready_pace(PaceNever);
    cycles(2);
    read(first_miss);
    read(second_miss);
    wait_requests(what);
    for (int waited = 0; waited < 200 && mc_valid !== 1'b1; waited++) tick();
    cycles(4);
    check(u_media.reads_in_flight == READS - 1 && mc_valid === 1'b1 && mc_write === 1'b0
          && mc_addr == first_miss && mc_ready !== 1'b1, $sformatf(
          "%s: %0d reads at the media and mc_valid_o %b with %h on the port, the test needs %0d and a read of %h on the stalled port",
          what, u_media.reads_in_flight, mc_valid, mc_addr, READS - 1, first_miss));

    apb_write(RegCommand, CommandPfStart);
    while (pf_active !== 1'b1) tick();
    stop_first = cycle;
    drain_first = stop_first + 1;
    ready_at = drain_first + round + 1;
    record_watch(ready_at, 400, 1'b1);
    cycles(20);

    counted_from = record_probe_ack > record_probe_drain ? record_probe_ack : record_probe_drain;
    due = counted_from + 3;
    record = sequence_record();
    $display("record before waiting miss: %s: stop step from cycle %0d, drain step from cycle %0d (expected %0d), last write acknowledge in cycle %0d, mc_ready_i from cycle %0d, record due from cycle %0d, limit %0d, first offered in cycle %0d, acknowledged in cycle %0d, pf_done_o from cycle %0d, %s",
             what, record_probe_stop, record_probe_drain, drain_first, record_probe_ack, ready_at,
             due, counted_from + 4, record_probe_offer, record_probe_record_ack, record_probe_done,
             record_text(record));
    foreach (watch_offer_cycle[i])
    $display("record before waiting miss: %s: first offer in cycle %0d, %s %h", what,
             watch_offer_cycle[i], watch_offer_write[i] ? "write" : "read", watch_offer_addr[i]);
    check(record_probe_drain == drain_first && record_probe_ack >= 0
          && record_probe_ack < stop_first, $sformatf(
          "%s: drain step from cycle %0d and last acknowledge in cycle %0d, the test needs %0d and one before %0d",
          what, record_probe_drain, record_probe_ack, drain_first, stop_first));
    foreach (watch_offer_cycle[i])
    if (watch_offer_cycle[i] >= due && watch_offer_cycle[i] < record_probe_offer)
      fail($sformatf("%s: %s of %h first offered in cycle %0d, after the record was due in cycle %0d and before the record in cycle %0d",
                     what, watch_offer_write[i] ? "write" : "read", watch_offer_addr[i],
                     watch_offer_cycle[i], due, record_probe_offer));
    record_expect(what, record, RecordClean, 0, 0);
    check(record_probe_record_ack >= 0 && record_probe_done == record_probe_record_ack + 1,
          $sformatf("%s: record acknowledged in cycle %0d, pf_done_o first high in cycle %0d",
                    what, record_probe_record_ack, record_probe_done));
    measure($sformatf("%s record latency cycles", what), record_probe_offer - counted_from, 4);
    wait_pending_responses();
    sequence_round_end(what);
  end
endtask

// Writes on separate lines, taken by the media with PF_RETRIES 0,
// RETRY_LIMIT 3 and COMMIT_WAIT 1, each failing once with its acknowledge
// placed in a run around the start of the sequence (s - 1 to d, s - 1 to
// d + 1, and s to d + 1, d = s + 1). The first of a run in s - 1 has its
// retry decided before the sequence, and the spent reserve loses it. The
// record must be offered at most 4 cycles after the last acknowledge,
// counted from d for an earlier one, show every write failed with status
// RECORD_MEDIA_ERROR, and pf_done_o must follow its acknowledge.
task automatic test_pf_record_after_spent_reserve();
  int runs[3][2];
  needs = NeedWrites | NeedRecord | NeedErrors | NeedMeasure;
  runs = '{'{-1, 3}, '{-1, 4}, '{0, 3}};
  for (int round = 0; round < 3; round++) begin
    int first;
    int count;
    int writes;
    int apb_offset;
    longint call_at;
    longint stop_planned;
    longint stop_first;
    longint drain_first;
    longint counted_from;
    longint planned[$];
    bit same;
    record_t record;
    string what;
    first = runs[round][0];
    count = runs[round][1];
    what = $sformatf("pdc_pf_record_after_spent_reserve round %0d, failing acknowledges from s %0s %0d to d + %0d",
                     round, first < 0 ? "-" : "+", first < 0 ? -first : first, first + count - 2);
    record_probe_clear();

    apb_write(RegRetryLimit, 3);
    apb_write(RegPfDeadline, 4000);
    apb_write(RegRecordReserve, 0);
    set_rule_energy(8, 0, 1);
    writes = u_media.writes;
    u_media.set_latency(2000, 2000);
    for (int i = 0; i < count; i++) begin
      u_media.fail_plan[line_at(20 * round + i)] = '{1'b1};
      write(line_at(20 * round + i));
    end
    commit();
    wait_requests(what);
    for (int waited = 0; waited < 200 && (u_media.writes < writes + count || mc_valid === 1'b1);
         waited++)
      tick();
    cycles(4);
    check(u_media.writes == writes + count && u_media.pending() == count, $sformatf(
          "%s: %0d writes taken and %0d held at the media, the test needs %0d", what,
          u_media.writes - writes, u_media.pending(), count));
    u_media.set_latency(5, 5);

    apb_access_offset(RegCommitWait, 1, apb_offset);

    // COMMAND.PF_START is accepted in its access cycle, s - 1
    call_at = cycle;
    stop_planned = call_at + apb_offset + 1;
    planned.delete();
    for (int i = 0; i < count; i++) begin
      int moved;
      planned.push_back(stop_planned + first + i);
      moved = u_media.set_due(1'b1, line_at(20 * round + i), stop_planned + first + i - 1);
      check(moved == 1, $sformatf("%s: %0d held writes to %h", what, moved, line_at(20 * round + i)));
    end
    fork
      apb_write(RegCommand, CommandPfStart);
    join_none
    record_watch(-1, 400, 1'b0);
    wait fork;
    cycles(20);

    stop_first = record_probe_stop;
    drain_first = stop_first + 1;
    counted_from = record_probe_ack > record_probe_drain ? record_probe_ack : record_probe_drain;
    record = sequence_record();
    $display("record after spent reserve: %s: stop step from cycle %0d (planned %0d), drain step from cycle %0d (expected %0d), write acknowledges in cycles %s (planned %s), last in cycle %0d, limit %0d, record first offered in cycle %0d, acknowledged in cycle %0d, pf_done_o from cycle %0d, %s",
             what, stop_first, stop_planned, record_probe_drain, drain_first, cycle_list(watch_ack_q),
             cycle_list(planned), record_probe_ack, counted_from + 4, record_probe_offer, record_probe_record_ack,
             record_probe_done, record_text(record));
    same = watch_ack_q.size() == planned.size();
    foreach (planned[i]) if (same && watch_ack_q[i] != planned[i]) same = 1'b0;
    check(stop_first == stop_planned && record_probe_drain == drain_first && same, $sformatf(
          "%s: stop step from cycle %0d, drain step from cycle %0d and acknowledges in cycles %s, the test needs %0d, %0d and %s",
          what, stop_first, record_probe_drain, cycle_list(watch_ack_q), stop_planned, drain_first,
          cycle_list(planned)));
    record_expect(what, record, RecordMediaError, 0, count);
    check(record_probe_record_ack >= 0 && record_probe_done == record_probe_record_ack + 1,
          $sformatf("%s: record acknowledged in cycle %0d, pf_done_o first high in cycle %0d",
                    what, record_probe_record_ack, record_probe_done));
    measure($sformatf("%s record latency cycles", what), record_probe_offer - counted_from, 4);
    sequence_round_end(what);
  end
endtask
