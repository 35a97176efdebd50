// Probes of the power-fail rounds below, by the rising edge that samples each
// signal. The shutdown record is told from a drain write by its signature.
longint settings_pf_start;
longint settings_drain_start;
longint settings_record_offer;
longint settings_record_take;
longint settings_done;
logic [ADDR_W-1:0] settings_record_offer_addr;
logic [ADDR_W-1:0] settings_record_take_addr;
bit settings_record_moved;
longint settings_access[logic [11:0]];

function automatic void settings_probe_clear();
  settings_pf_start = -1;
  settings_drain_start = -1;
  settings_record_offer = -1;
  settings_record_take = -1;
  settings_done = -1;
  settings_record_offer_addr = '0;
  settings_record_take_addr = '0;
  settings_record_moved = 1'b0;
  settings_access.delete();
endfunction

initial settings_probe_clear();

function automatic bit settings_is_record(logic [DataBits-1:0] data);
  return data[31:0] == RecordSignature && data[47:32] == RecordVersion;
endfunction

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (psel && penable && pready && pwrite) settings_access[paddr] = cycle;
    if (pf_active === 1'b1 && settings_pf_start < 0) settings_pf_start = cycle;
    if (pf_active === 1'b1 && commit_ready === 1'b0 && !(commit_valid && commit_discard)
        && settings_drain_start < 0)
      settings_drain_start = cycle;
    if (pf_active === 1'b1 && mc_valid === 1'b1 && mc_write === 1'b1 && settings_is_record(mc_data))
    begin
      if (settings_record_offer < 0) begin
        settings_record_offer = cycle;
        settings_record_offer_addr = mc_addr;
      end else if (settings_record_take < 0 && mc_addr != settings_record_offer_addr)
        settings_record_moved = 1'b1;
      if (mc_ready && settings_record_take < 0) begin
        settings_record_take = cycle;
        settings_record_take_addr = mc_addr;
      end
    end
    if (pf_done === 1'b1 && settings_done < 0) settings_done = cycle;
  end
end

// lines that hold no data, for the record
localparam logic [ADDR_W-1:0] RecordLineOther = ADDR_W'(64'h3F_FE00);
localparam logic [ADDR_W-1:0] RecordLineLate = ADDR_W'(64'h3F_FD00);
localparam logic [ADDR_W-1:0] RecordLineHigh = ADDR_W'(64'h1_003F_FF00);
localparam logic [ADDR_W-1:0] RecordLineOtherHigh = ADDR_W'(64'h1_003F_FE00);

// cycles from the filtered pf_i rise to the first cycle of the stop step, as
// the first round of each test measures it
int settings_stop_delay;

// Each round starts from a reset of the block, with the media idle, and
// returns the first cycle with rst_ni high. With pf_high set, pf_i is high
// through the reset.
task automatic settings_reset(output longint reset_end, input bit pf_high = 1'b0);
  int waited;
  u_media.take_left = -1;
  u_media.hold = 1'b0;
  u_media.set_ready_pace(PaceAlways);
  waited = 0;
  while ((u_media.pending() > 0 || mc_valid === 1'b1) && waited < idle_limit) begin
    tick();
    waited++;
  end
  check(u_media.pending() == 0, $sformatf("%0d media commands still open before a reset",
                                          u_media.pending()));
  cycles(4);
  u_supply.restore();
  if (pf_high) u_supply.pf = 1'b1;
  reset_block();
  reset_end = cycle;
  u_media.set_latency(2, 12);
  u_media.fail_writes_at.delete();
  u_media.fail_plan.delete();
  settings_probe_clear();
endtask

// register write whose access phase is in cycle `at`, checked at the port
task automatic settings_write_at(longint at, logic [11:0] addr, logic [31:0] data, string what);
  check(cycle < at, $sformatf("%s: the write of %h for cycle %0d is due in cycle %0d, too late",
                              what, addr, at, cycle));
  wait_until_cycle(at - 1);
  apb_write(addr, data);
  check(settings_access.exists(addr) && settings_access[addr] == at, $sformatf(
        "%s: access phase of the write of %h in cycle %0d, the test needs cycle %0d", what, addr,
        settings_access.exists(addr) ? settings_access[addr] : -1, at));
endtask

task automatic settings_wait_done(string what);
  wait_done(what);
  cycles(10);
  check(settings_done >= 0 && u_model.record_seen, $sformatf(
        "%s: pf_done_o from cycle %0d, record taken by the model %b", what, settings_done,
        u_model.record_seen));
endtask

// Waits for the first cycle of the stop step after pf_i rose in cycle
// `raised`, and checks it against the filter rule with `filter`: no earlier
// than the cycle the filtered level rises and at most 2 cycles after. The
// first round keeps its delay, from which the record rounds place their
// register writes.
task automatic settings_expect_start(string what, longint raised, int filter);
  longint filtered;
  filtered = filtered_at(raised, filter);
  while (pf_active !== 1'b1 && cycle <= filtered + 40) tick();
  // the thread steps at the falling edge, inside the first cycle it sees
  if (pf_active === 1'b1 && settings_pf_start < 0) settings_pf_start = cycle;
  $display("pf filter: %s: pf_i raised in cycle %0d, PF_FILTER %0d, filtered level due in cycle %0d, stop step from cycle %0d",
           what, raised, filter, filtered, settings_pf_start);
  check(settings_pf_start >= filtered && settings_pf_start <= filtered + 2, $sformatf(
        "%s: stop step from cycle %0d for pf_i raised in cycle %0d with PF_FILTER %0d, expected cycle %0d to %0d",
        what, settings_pf_start, raised, filter, filtered, filtered + 2));
  if (settings_stop_delay < 0 && settings_pf_start >= filtered)
    settings_stop_delay = int'(settings_pf_start - filtered);
endtask

// Released writes held on the stalled port, so that the sequence drains them.
task automatic settings_stage_writes(int count, int base, string what);
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < count; i++) write(line_at(base + i));
  commit();
  wait_requests(what);
endtask

// PF_FILTER raised after the controller armed and before the low run of
// pf_i reached the new length. One round per case, from a reset: pf_i low
// from reset with the reset value of 4, the new value written with its
// access phase in cycle `write_at` after the end of reset, then pf_i raised
// and held. The sequence must start by the new filter length and run to its
// record.
task automatic filter_round(string what, int filter, int write_at, bit before_run);
  longint reset_end;
  longint raised;
  longint effect;
  settings_reset(reset_end);
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegCommitWait, 8);
  settings_stage_writes(8, 32, what);
  settings_write_at(reset_end + write_at, RegPfFilter, 32'(filter), what);
  effect = settings_access[RegPfFilter] + 1;
  u_supply.set_pf(1'b1);
  raised = cycle;

  // the synchronized input is low from the end of reset until raised + 2
  $display("pf filter: %s: reset ended in cycle %0d, PF_FILTER %0d in effect from cycle %0d, pf_i low for %0d cycles when synchronized",
           what, reset_end, filter, effect, raised + 2 - reset_end);
  check(effect - reset_end > 4 + 4, $sformatf(
        "%s: PF_FILTER written %0d cycles after reset, before the reset value could arm",
        what, effect - reset_end));
  if (before_run)
    check(raised + 2 - reset_end < filter, $sformatf(
          "%s: pf_i low for %0d cycles, the case needs fewer than PF_FILTER %0d", what,
          raised + 2 - reset_end, filter));
  else
    check(effect - reset_end > filter, $sformatf(
          "%s: PF_FILTER %0d written %0d cycles after reset, the case needs a longer low run",
          what, filter, effect - reset_end));

  settings_expect_start(what, raised, filter);
  u_media.set_ready_pace(PaceAlways);
  if (pf_active === 1'b1) settings_wait_done(what);
endtask

// pf_i high when reset ends, a low pulse shorter than PF_FILTER, then a low
// run of PF_FILTER and more before the rise that must start the sequence
task automatic filter_round_high_at_reset(string what, int filter);
  longint reset_end;
  longint fell;
  longint raised;
  settings_reset(reset_end, 1'b1);
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegCommitWait, 8);
  apb_write(RegPfFilter, filter);
  settings_stage_writes(8, 64, what);
  cycles(60);
  check(pf_active === 1'b0 && settings_pf_start < 0, $sformatf(
        "%s: a sequence started in cycle %0d from pf_i high at the end of reset in cycle %0d",
        what, settings_pf_start, reset_end));

  u_supply.set_pf(1'b0);
  fell = cycle;
  wait_until_cycle(fell + filter / 2);
  u_supply.set_pf(1'b1);
  raised = cycle;
  $display("pf filter: %s: pf_i low from cycle %0d to %0d, %0d cycles against PF_FILTER %0d",
           what, fell, raised, raised - fell, filter);
  cycles(filter + 40);
  check(pf_active === 1'b0 && settings_pf_start < 0, $sformatf(
        "%s: a sequence started in cycle %0d after pf_i was low for %0d cycles, fewer than PF_FILTER %0d",
        what, settings_pf_start, raised - fell, filter));

  u_supply.set_pf(1'b0);
  fell = cycle;
  wait_until_cycle(fell + filter + 10);
  u_supply.set_pf(1'b1);
  raised = cycle;
  $display("pf filter: %s: pf_i low from cycle %0d to %0d, %0d cycles against PF_FILTER %0d",
           what, fell, raised, raised - fell, filter);
  settings_expect_start(what, raised, filter);
  u_media.set_ready_pace(PaceAlways);
  if (pf_active === 1'b1) settings_wait_done(what);
endtask

// Hold-up low in the stop step, with PF_FILTER raised from 20 to 60 after
// holdup_low_i has been high for 6 synchronized cycles. The abort must wait
// for 60, so commit_ready_o falls in the cycle after the filtered rise by
// the new length, and the record has status HOLDUP_LOW.
task automatic filter_round_holdup(string what);
  localparam int FilterFirst = 20;
  localparam int FilterRaised = 60;
  longint reset_end;
  longint changed;
  longint filtered;
  longint seen;
  settings_reset(reset_end);
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegCommitWait, 400);
  apb_write(RegPfFilter, FilterFirst);
  set_rule_energy(16, 2, 1);
  for (int i = 0; i < 8; i++) write(line_at(96 + i));
  commit();
  wait_settled("released writes");
  for (int i = 0; i < 4; i++) write(line_at(112 + i));
  wait_requests("unreleased writes");
  charge_supply();
  apb_write(RegCommand, CommandPfStart);
  wait_pf_active(what);
  cycles(10);

  u_supply.set_holdup_low(1'b1);
  changed = cycle;
  settings_write_at(changed + 7, RegPfFilter, FilterRaised, what);
  check(settings_access[RegPfFilter] + 1 < filtered_at(changed, FilterFirst), $sformatf(
        "%s: PF_FILTER %0d in effect from cycle %0d, after the filtered level rose by %0d in cycle %0d",
        what, FilterRaised, settings_access[RegPfFilter] + 1, FilterFirst,
        filtered_at(changed, FilterFirst)));
  filtered = filtered_at(changed, FilterRaised);
  u_model.holdup_low_at(filtered);
  seen = -1;
  while (seen < 0 && cycle < filtered + 20) begin
    tick();
    if (commit_ready !== 1'b1) seen = cycle;
  end
  $display("pf filter: %s: holdup_low_i raised in cycle %0d, PF_FILTER %0d from cycle %0d, commit_ready_o first low in cycle %0d, expected %0d",
           what, changed, FilterRaised, settings_access[RegPfFilter] + 1, seen, filtered + 1);
  check(seen == filtered + 1, $sformatf(
        "%s: commit_ready_o first low in cycle %0d for holdup_low_i raised in cycle %0d, expected %0d by PF_FILTER %0d (%0d by the old %0d)",
        what, seen, changed, filtered + 1, FilterRaised,
        filtered_at(changed, FilterFirst) + 1, FilterFirst));
  settings_wait_done(what);
  check(u_model.record_expected.status == RecordHoldupLow && u_model.record_expected.dropped == 4,
        $sformatf("%s: record status %0d with %0d lines dropped, expected %0d and 4", what,
                  u_model.record_expected.status, u_model.record_expected.dropped,
                  RecordHoldupLow));
endtask

task automatic test_pf_filter_raised();
  needs = NeedWrites | NeedRecord | NeedAbortOffers;
  settings_stop_delay = -1;
  filter_round("filter 4 from reset", 4, 24, 1'b0);
  filter_round("filter 100 written before the low run reached it", 100, 24, 1'b1);
  filter_round("filter 255 written before the low run reached it", 255, 40, 1'b1);
  filter_round("filter 100 written after the low run passed it", 100, 150, 1'b0);
  filter_round("filter 255 written after the low run passed it", 255, 300, 1'b0);
  filter_round_high_at_reset("pf_i high at the end of reset, filter 20", 20);
  filter_round_high_at_reset("pf_i high at the end of reset, filter 100", 100);
  filter_round_holdup("hold-up low with the filter raised from 20 to 60");
  u_supply.restore();
endtask

// The record must be offered and taken at `expected` and nowhere else, and
// the model must have compared it there.
function automatic void record_addr_check(string what, logic [ADDR_W-1:0] expected, int records);
  $display("record addr: %s: stop step from cycle %0d, drain step from cycle %0d, record first offered in cycle %0d at %h, taken in cycle %0d at %h, pf_done_o from cycle %0d, expected at %h",
           what, settings_pf_start, settings_drain_start, settings_record_offer,
           settings_record_offer_addr, settings_record_take, settings_record_take_addr,
           settings_done, expected);
  check(settings_record_offer >= 0 && settings_record_take >= 0,
        $sformatf("%s: record offered in cycle %0d and taken in cycle %0d", what,
                  settings_record_offer, settings_record_take));
  check(settings_record_offer_addr == expected && settings_record_take_addr == expected
        && !settings_record_moved, $sformatf(
        "%s: record offered at %h and taken at %h%s, expected at %h, the RECORD_ADDR in use in cycle %0d",
        what, settings_record_offer_addr, settings_record_take_addr,
        settings_record_moved ? ", its address changed while stalled" : "", expected,
        settings_pf_start));
  check(u_model.records_checked == records + 1, $sformatf(
        "%s: the model compared %0d records in the round, expected 1", what,
        u_model.records_checked - records));
endfunction

task automatic record_addr_setup(int lines, int base, int record_wait, string what);
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegRecordAddrHi, 32'(64'(RecordLine) >> 32));
  apb_write(RegCommitWait, 8);
  apb_write(RegRecordWait, record_wait);
  apb_check(RegErrLog, 0, 32'h7);
  settings_stage_writes(lines, base, what);
endtask

// A sequence started by pf_i with PF_FILTER 4 and a write of `addr` whose
// access phase is `offset` cycles from the first cycle of the sequence, or
// none where `addr` is 0. The first round measures the stop step's delay.
task automatic record_addr_round_pin(string what, logic [11:0] addr, logic [31:0] data, int offset,
                                     logic [ADDR_W-1:0] expected, int base);
  longint reset_end;
  longint raised;
  longint first;
  int records;
  settings_reset(reset_end);
  record_addr_setup(8, base, 1024, what);
  records = u_model.records_checked;
  u_supply.set_pf(1'b1);
  raised = cycle;
  first = filtered_at(raised, 4) + settings_stop_delay;
  if (addr != '0) begin
    check(settings_stop_delay >= 0, $sformatf("%s: the stop step's delay is not measured", what));
    settings_write_at(first + offset, addr, data, what);
  end
  settings_expect_start(what, raised, 4);
  if (addr != '0)
    check(settings_pf_start == first && settings_access[addr] == first + offset, $sformatf(
          "%s: write of %h in cycle %0d, sequence from cycle %0d, the case needs %0d and %0d",
          what, addr, settings_access[addr], settings_pf_start, first + offset, first));
  u_media.set_ready_pace(PaceAlways);
  settings_wait_done(what);
  record_addr_check(what, expected, records);
endtask

// RECORD_ADDR_LO written with its access phase 2 cycles before the one of
// COMMAND.PF_START and again 2 cycles after it, so in the cycle before the
// sequence and in its second cycle
task automatic record_addr_round_software(string what);
  longint reset_end;
  longint written_first;
  longint start;
  int records;
  settings_reset(reset_end);
  record_addr_setup(8, 200, 1024, what);
  records = u_model.records_checked;
  apb_write(RegRecordAddrLo, 32'(64'(RecordLineOther)));
  written_first = settings_access[RegRecordAddrLo];
  apb_write(RegCommand, CommandPfStart);
  start = settings_access[RegCommand];
  apb_write(RegRecordAddrLo, 32'(64'(RecordLineLate)));
  $display("record addr: %s: RECORD_ADDR_LO written in cycles %0d and %0d, COMMAND.PF_START in cycle %0d",
           what, written_first, settings_access[RegRecordAddrLo], start);
  check(written_first == start - 2 && settings_access[RegRecordAddrLo] == start + 2
        && settings_pf_start == start + 1, $sformatf(
        "%s: RECORD_ADDR_LO in cycles %0d and %0d, COMMAND.PF_START in cycle %0d, sequence from cycle %0d, the case needs the sequence in the cycle after the start and the writes 2 cycles around it",
        what, written_first, settings_access[RegRecordAddrLo], start, settings_pf_start));
  u_media.set_ready_pace(PaceAlways);
  settings_wait_done(what);
  record_addr_check(what, RecordLineOther, records);
endtask

// RECORD_ADDR_LO and _HI written in the drain step of a sequence started by
// COMMAND.PF_START, with sixteen writes held on the stalled port. With
// `error` the record's acknowledge carries an error at either line, and the
// error log must hold the line in use in the first cycle.
task automatic record_addr_round_drain(string what, bit error);
  longint reset_end;
  longint waited;
  int records;
  int write_errors;
  settings_reset(reset_end);
  record_addr_setup(16, 300, 1024, what);
  records = u_model.records_checked;
  write_errors = u_media.write_errors;
  if (error) begin
    u_media.fail_writes(RecordLine, 1);
    u_media.fail_writes(RecordLineOther, 1);
    u_media.fail_writes(RecordLineOtherHigh, 1);
  end
  apb_write(RegCommand, CommandPfStart);
  wait_pf_active(what);
  waited = 0;
  while (settings_drain_start < 0 && waited < 40) begin
    tick();
    waited++;
  end
  apb_write(RegRecordAddrLo, 32'(64'(RecordLineOther)));
  if (ADDR_W > 32) apb_write(RegRecordAddrHi, 32'(64'(RecordLineHigh) >> 32));
  apb_check(RegStatus, StepDrain, StatusStepMask);
  $display("record addr: %s: drain step from cycle %0d, RECORD_ADDR_LO written in cycle %0d, RECORD_ADDR_HI in cycle %0d",
           what, settings_drain_start, settings_access[RegRecordAddrLo],
           settings_access.exists(RegRecordAddrHi) ? settings_access[RegRecordAddrHi] : -1);
  check(settings_drain_start >= 0 && settings_access[RegRecordAddrLo] > settings_drain_start
        && settings_record_offer < 0, $sformatf(
        "%s: RECORD_ADDR_LO written in cycle %0d, the case needs it in the drain step, from cycle %0d, before the record (offered in cycle %0d)",
        what, settings_access[RegRecordAddrLo], settings_drain_start, settings_record_offer));
  u_media.set_ready_pace(PaceAlways);
  settings_wait_done(what);
  record_addr_check(what, RecordLine, records);
  if (error) begin
    check(u_media.write_errors == write_errors + 1, $sformatf(
          "%s: %0d error acknowledges in the round, the case needs the record's alone", what,
          u_media.write_errors - write_errors));
    apb_check(RegErrLog, 1 | (ErrKindRecordFailed << 1), 32'h7);
    apb_check(RegErrAddrLo, 32'(64'(RecordLine)));
    apb_check(RegErrAddrHi, 32'(64'(RecordLine) >> 32));
  end
endtask

// RECORD_ADDR_LO and _HI written while the record is offered on the stalled
// port, in a sequence started by pf_i. The offered record must keep its line.
task automatic record_addr_round_stalled(string what);
  longint reset_end;
  longint raised;
  longint waited;
  int records;
  settings_reset(reset_end);
  record_addr_setup(8, 400, 1024, what);
  u_media.set_ready_pace(PaceAlways);
  wait_settled(what);
  u_media.set_ready_pace(PaceNever);
  records = u_model.records_checked;
  u_supply.set_pf(1'b1);
  raised = cycle;
  settings_expect_start(what, raised, 4);
  waited = 0;
  while (settings_record_offer < 0 && waited < 200) begin
    tick();
    waited++;
  end
  apb_write(RegRecordAddrLo, 32'(64'(RecordLineOther)));
  if (ADDR_W > 32) apb_write(RegRecordAddrHi, 32'(64'(RecordLineHigh) >> 32));
  cycles(4);
  apb_check(RegStatus, StepRecord, StatusStepMask);
  $display("record addr: %s: record first offered in cycle %0d, RECORD_ADDR_LO written in cycle %0d, port freed in cycle %0d",
           what, settings_record_offer, settings_access[RegRecordAddrLo], cycle);
  check(settings_record_offer >= 0 && settings_record_take < 0
        && settings_access[RegRecordAddrLo] > settings_record_offer, $sformatf(
        "%s: record offered in cycle %0d and taken in cycle %0d, RECORD_ADDR_LO written in cycle %0d, the case needs the write while the record waits",
        what, settings_record_offer, settings_record_take, settings_access[RegRecordAddrLo]));
  u_media.set_ready_pace(PaceAlways);
  settings_wait_done(what);
  record_addr_check(what, RecordLine, records);
endtask

// No acknowledge of the record within RECORD_WAIT. RECORD_ADDR_LO is written
// in the cycle before the sequence and again, with _HI, in the record step.
// The record and the log must use the first of these.
task automatic record_addr_round_timeout(string what);
  localparam int RecordWait = 24;
  longint reset_end;
  longint raised;
  longint first;
  longint waited;
  int records;
  settings_reset(reset_end);
  record_addr_setup(8, 500, RecordWait, what);
  records = u_model.records_checked;
  u_supply.set_pf(1'b1);
  raised = cycle;
  first = filtered_at(raised, 4) + settings_stop_delay;
  settings_write_at(first - 1, RegRecordAddrLo, 32'(64'(RecordLineOther)), what);
  settings_expect_start(what, raised, 4);
  check(settings_pf_start == first, $sformatf(
        "%s: sequence from cycle %0d, the case needs cycle %0d", what, settings_pf_start, first));
  u_media.set_ready_pace(PaceAlways);

  // hold every completion from the cycle the record is offered
  waited = 0;
  while (!(mc_valid === 1'b1 && mc_write === 1'b1 && settings_is_record(mc_data)) && waited < 400)
  begin
    tick();
    waited++;
  end
  u_media.hold = 1'b1;
  apb_write(RegRecordAddrLo, 32'(64'(RecordLineLate)));
  if (ADDR_W > 32) apb_write(RegRecordAddrHi, 32'(64'(RecordLineHigh) >> 32));
  check(pf_done !== 1'b1 && settings_access[RegRecordAddrLo] > settings_record_offer, $sformatf(
        "%s: RECORD_ADDR_LO written in cycle %0d, the case needs it in the record step, from the record offered in cycle %0d",
        what, settings_access[RegRecordAddrLo], settings_record_offer));
  settings_wait_done(what);
  check(!u_model.record_acked && settings_done > settings_record_take
        && settings_done <= settings_record_take + RecordWait + 1, $sformatf(
        "%s: record taken in cycle %0d and acknowledged %b, pf_done_o from cycle %0d, expected within RECORD_WAIT %0d with no acknowledge",
        what, settings_record_take, u_model.record_acked, settings_done, RecordWait));
  record_addr_check(what, RecordLineOther, records);
  apb_check(RegErrLog, 1 | (ErrKindRecordFailed << 1), 32'h7);
  apb_check(RegErrAddrLo, 32'(64'(RecordLineOther)));
  apb_check(RegErrAddrHi, 32'(64'(RecordLineOther) >> 32));
  u_media.hold = 1'b0;
endtask

task automatic test_pf_record_addr_write();
  needs = NeedWrites | NeedRecord;
  settings_stop_delay = -1;
  record_addr_round_pin("pf_i, no write", '0, '0, 0, RecordLine, 0);
  record_addr_round_pin("pf_i, RECORD_ADDR_LO in the cycle before the sequence", RegRecordAddrLo,
                        32'(64'(RecordLineOther)), -1, RecordLineOther, 20);
  record_addr_round_pin("pf_i, RECORD_ADDR_LO in the first cycle", RegRecordAddrLo,
                        32'(64'(RecordLineOther)), 0, RecordLine, 40);
  if (ADDR_W > 32) begin
    record_addr_round_pin("pf_i, RECORD_ADDR_HI in the cycle before the sequence",
                          RegRecordAddrHi, 32'(64'(RecordLineHigh) >> 32), -1, RecordLineHigh, 60);
    record_addr_round_pin("pf_i, RECORD_ADDR_HI in the first cycle", RegRecordAddrHi,
                          32'(64'(RecordLineHigh) >> 32), 0, RecordLine, 80);
  end
  record_addr_round_software("COMMAND.PF_START, RECORD_ADDR_LO around it");
  record_addr_round_drain("COMMAND.PF_START, RECORD_ADDR in the drain step", 1'b0);
  record_addr_round_stalled("pf_i, RECORD_ADDR while the record waits at the stalled port");
  record_addr_round_drain("COMMAND.PF_START, RECORD_ADDR in the drain step, record error", 1'b1);
  record_addr_round_timeout("pf_i, RECORD_ADDR before the sequence and in the record step, no acknowledge");
endtask
