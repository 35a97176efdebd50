// Random mixed events on a fixed seed: traffic over a small set of lines so
// that requests meet, commits after bursts or coalesced, discards after a
// cold start, media latency, reordering, back-pressure and errors, response
// port stalls, budget and mode changes, resets and power failures.
int random_episodes;
int random_resets;
int random_power_fails;

// Aborts are drawn only with +abort_mix, so that the plain random test and
// its kept seeds draw the same streams as before.
bit abort_mix;
int random_aborts[string];

task automatic random_media();
  u_media.set_latency($urandom_range(4, 1), $urandom_range(40, 4));
  u_media.in_order = $urandom_range(3) == 0;
  case ($urandom_range(3))
    0: u_media.set_ready_pace(PaceRandom, $urandom_range(90, 20));
    1: u_media.set_ready_pace(PaceBursty, 50, $urandom_range(30, 1));
    default: u_media.set_ready_pace(PaceAlways);
  endcase
  u_media.write_error_percent = $urandom_range(3) == 0 ? $urandom_range(8) : 0;
  u_media.read_error_percent = $urandom_range(3) == 0 ? $urandom_range(5) : 0;
  case ($urandom_range(3))
    0: u_req.set_response_pace(PaceRandom, $urandom_range(90, 30));
    1: u_req.set_response_pace(PaceBursty, 50, $urandom_range(40, 2));
    default: u_req.set_response_pace(PaceAlways);
  endcase
endtask

task automatic random_registers();
  apb_write(RegRetryLimit, $urandom_range(3));
  apb_write(RegDrainHigh, $urandom_range(DEPTH));
  apb_write(RegCommitWait, $urandom_range(40, 4));
  if ($urandom_range(1)) set_rule_energy($urandom_range(DEPTH), $urandom_range(6), $urandom_range(3, 1));
  else set_capacity($urandom_range(DEPTH));
  set_ctrl($urandom_range(4) != 0, $urandom_range(5) == 0);
endtask

task automatic random_traffic(int requests, int lines);
  int burst;
  burst = 0;
  for (int i = 0; i < requests; i++) begin
    int pick;
    int gap;
    logic [ADDR_W-1:0] line;
    pick = $urandom_range(99);
    gap = $urandom_range(3) == 0 ? $urandom_range(4) : 0;
    line = line_at($urandom_range(lines - 1));
    if (pick < 55) begin
      write(line, gap);
      burst++;
    end else if (pick < 85) read(line, gap);
    else flush(gap);
    if (burst >= $urandom_range(24, 1) && $urandom_range(3) != 0) begin
      if ($urandom_range(30) == 0) discard($urandom_range(2));
      else commit($urandom_range(2));
      burst = 0;
    end
    if ($urandom_range(200) == 0) begin
      wait_requests("burst");
      random_media();
    end
    if (u_req.request_q.size() > 64) wait_requests("queue");
  end
  commit();
endtask

// Responses that must still come after an abort: every read, each flush
// failed by a loss or a drop, and each flush whose writes are all durable or
// lost. A flush that the protected rule only allowed may wait for good.
function automatic int abort_responses_owed();
  int owed;
  owed = u_model.reads.num();
  foreach (u_model.flushes[tag])
  if (u_model.flushes[tag].bad_cycle >= 0 || u_model.pending_from >= u_model.flushes[tag].barrier)
    owed++;
  return owed;
endfunction

function automatic string abort_place_text(int place);
  case (place)
    0: return "stop step";
    1: return "drain";
    default: return "drain end";
  endcase
endfunction

// A power failure with no abort, a deadline abort or a hold-up low abort.
// The abort is aimed at the stop step, into the drain, or near the drain's
// end, from the lines waiting and the media's pace. A hold-up low aimed at
// the end rises a drawn number of cycles after the usage falls to a drawn
// level. With at_once set, the deadline fires at once.
task automatic random_abort_power_fail(string what, bit at_once);
  int kind;
  int place;
  int line_cycles;
  int stop_guess;
  int drain_guess;
  int offset;
  int reserve;
  int filter;
  int low_usage;
  int low_delay;
  longint start;
  longint low_seen;
  bit raised;
  int waited;
  string label;
  string landed;
  int reserve_lost;
  int reserve_kept;
  int stall;
  pacer_t pacer;

  kind = at_once ? 1 : $urandom_range(2);
  if (kind == 0) begin
    random_aborts["none"]++;
    power_fail_and_wait(what);
    return;
  end

  // Retries wait at the start of the sequence, some of them past the
  // reserve, where errors come back while the command port is held.
  if ($urandom_range(1)) u_media.write_error_percent = $urandom_range(40, 10);
  cycles($urandom_range(30));
  pacer = u_media.ready_pacer;
  stall = $urandom_range(1) ? $urandom_range(40, 5) : 0;
  if (stall > 0) begin
    u_media.set_ready_pace(PaceNever);
    cycles(stall);
  end

  case (u_media.ready_pacer.mode)
    PaceRandom: line_cycles = 100 / (u_media.ready_pacer.percent < 1 ? 1 : u_media.ready_pacer.percent);
    PaceBursty: line_cycles = 2;
    default: line_cycles = 1;
  endcase
  stop_guess = u_model.commit_wait < u_req.stall_commit ? u_model.commit_wait : u_req.stall_commit;
  drain_guess = (u_model.usage + u_req.request_q.size()) * line_cycles + u_media.latency_max + stall;
  place = at_once ? 0 : $urandom_range(2);
  case (place)
    0: offset = $urandom_range(stop_guess);
    1: offset = stop_guess + $urandom_range(drain_guess);
    default: offset = stop_guess + drain_guess * $urandom_range(110, 50) / 100;
  endcase
  filter = u_model.pf_filter < 1 ? 1 : u_model.pf_filter;
  low_usage = -1;
  low_delay = 0;

  if (kind == 1) begin
    reserve = $urandom_range(64);
    if (at_once || place == 0 && $urandom_range(2) == 0) begin
      // RECORD_RESERVE at least PF_DEADLINE fires in the first cycle
      offset = 0;
      apb_write(RegPfDeadline, $urandom_range(reserve));
    end else apb_write(RegPfDeadline, offset + reserve);
    apb_write(RegRecordReserve, reserve);
    label = $sformatf("deadline aimed at the %s, %0d cycles in", abort_place_text(place), offset);
  end else begin
    if (place == 2) begin
      low_usage = $urandom_range(10);
      low_delay = $urandom_range(6);
      label = $sformatf("hold-up low %0d cycles after the usage falls to %0d", low_delay,
                        low_usage);
    end else
      label = $sformatf("hold-up low aimed at the %s, %0d cycles in", abort_place_text(place),
                        offset);
  end

  charge_supply();
  power_fail();
  start = -1;
  low_seen = -1;
  raised = 1'b0;
  waited = 0;
  while (pf_done !== 1'b1 && waited <= idle_limit) begin
    if (pf_active === 1'b1 && start < 0) start = cycle;
    if (stall > 0 && start >= 0 && cycle >= start + stall) begin
      u_media.ready_pacer = pacer;
      stall = 0;
    end
    if (kind == 2 && !raised && start >= 0) begin
      if (low_usage >= 0 && low_seen < 0 && u_model.usage <= low_usage) low_seen = cycle;
      if (low_usage < 0 ? cycle >= start + offset - 3 - filter
          : low_seen >= 0 && cycle >= low_seen + low_delay) begin
        u_supply.set_holdup_low(1'b1);
        u_model.holdup_low_at(filtered_at(cycle));
        raised = 1'b1;
      end
    end
    tick();
    waited++;
  end
  check(pf_done === 1'b1, $sformatf("%s: pf_done_o not high after %0d cycles", what, idle_limit));
  cycles(20);

  if (u_model.dirty_status < 0) landed = "after the drain";
  else if (u_invariant.drain_start < 0 || u_model.abort_cycle < u_invariant.drain_start)
    landed = "in the stop step";
  else landed = "in the drain";
  random_aborts[$sformatf("%s %s", kind == 1 ? "deadline" : "hold-up low", landed)]++;
  // retries past the reserve, and those an abort came before
  reserve_lost = 0;
  reserve_kept = u_model.pf_retry_excess;
  for (int i = u_model.epoch_start; i < u_model.writes.size(); i++)
  if (u_model.writes[i].reserve_lost) begin
    if (u_model.dirty_status >= 0 && u_model.writes[i].loss_cycle > u_model.abort_cycle)
      reserve_kept++;
    else reserve_lost++;
  end
  if (reserve_kept > 0) random_aborts["retries past the reserve left unwritten by the abort"]++;
  $display("random: %s: %s, sequence from cycle %0d, drain step from cycle %0d, abort in cycle %0d (%s), record %s, %0d retries past the reserve lost, %0d left unwritten by the abort",
           what, label, start, u_invariant.drain_start, u_model.dirty_status < 0 ? -1 :
           u_model.abort_cycle, landed, record_text(u_model.record_expected), reserve_lost,
           reserve_kept);

  // flushes behind a write that the abort left unwritten may never complete
  u_media.write_error_percent = 0;
  u_req.set_response_pace(PaceAlways);
  waited = 0;
  while (abort_responses_owed() > 0 && waited < idle_limit) begin
    tick();
    waited++;
  end
  check(abort_responses_owed() == 0, $sformatf("%s: %0d responses never offered after the abort",
                                               what, abort_responses_owed()));
endtask

task automatic test_random();
  int episodes;
  int lines;
  needs = NeedReads | NeedFlushes | NeedWrites;
  if (!$value$plusargs("episodes=%d", episodes)) episodes = 6;
  idle_limit = 60000;
  u_req.stall_commit = 16;
  random_episodes = 0;
  random_resets = 0;
  random_power_fails = 0;
  abort_mix = $test$plusargs("abort_mix");
  if (abort_mix) needs |= NeedRecord | NeedAbortOffers;
  for (int episode = 0; episode < episodes; episode++) begin
    int ending;
    lines = $urandom_range(3) == 0 ? 8 : $urandom_range(DEPTH * 2, 16);
    random_registers();
    random_media();

    // a discard after a cold start drops what the failed link left unreleased
    if (episode > 0 && $urandom_range(2) == 0) begin
      for (int i = 0; i < $urandom_range(6, 1); i++) write(line_at($urandom_range(lines - 1)));
      discard();
    end
    random_traffic($urandom_range(600, 100), lines);
    wait_requests("episode traffic");
    ending = $urandom_range(9);
    // with aborts, four episodes in ten end in a power failure, and the last
    // one does if no abort has been watched up to the record yet
    if (abort_mix) begin
      ending = ending < 4 ? 0 : ending < 6 ? 6 : 8;
      if (episode == episodes - 1 && u_invariant.abort_checks == 0) ending = 8;
    end
    random_episodes++;
    if (ending < 6) begin
      u_media.write_error_percent = 0;
      u_media.read_error_percent = 0;
      u_media.set_ready_pace(PaceAlways);
      u_req.set_response_pace(PaceAlways);
      set_ctrl(1'b1, 1'b0);
      commit();
      wait_settled($sformatf("episode %0d", episode));
    end else if (ending < 8) begin
      // reset in mid-traffic, the media keeping its commands
      for (int i = 0; i < 40; i++) begin
        if ($urandom_range(1)) write(line_at($urandom_range(lines - 1)));
        else read(line_at($urandom_range(lines - 1)));
      end
      commit();
      cycles($urandom_range(30));
      reset_block($urandom_range(4, 1));
      random_resets++;
      apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    end else begin
      u_media.write_error_percent = $urandom_range(1) ? 0 : 5;
      for (int i = 0; i < 20; i++) write(line_at($urandom_range(lines - 1)));
      if ($urandom_range(1)) commit();
      if (abort_mix)
        random_abort_power_fail($sformatf("episode %0d", episode),
                                episode == episodes - 1 && u_invariant.abort_checks == 0);
      else power_fail_and_wait($sformatf("episode %0d", episode));
      random_power_fails++;
      u_media.write_error_percent = 0;
      u_req.set_response_pace(PaceAlways);
      if (!abort_mix || u_model.dirty_status < 0) wait_pending_responses();
      u_supply.restore();
      reset_block();
      apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    end
  end
  u_req.set_response_pace(PaceAlways);
  u_media.set_ready_pace(PaceAlways);
  $display("random: %0d episodes, %0d resets, %0d power failures", random_episodes, random_resets,
           random_power_fails);
  foreach (random_aborts[kind]) $display("random: %0d power failures with %s", random_aborts[kind], kind);
endtask
