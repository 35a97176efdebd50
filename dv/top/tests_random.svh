// random mixed events under saturated traffic

typedef enum int {
  MixBurstIn,
  MixBurstOut,
  MixUncorrectableIn,
  MixUncorrectableOut,
  MixCrcIn,
  MixCrcOut,
  MixGapIn,
  MixGapOut,
  MixLockLoss,
  MixValidLow,
  MixElecIdle,
  MixSkew,
  MixSwitchHost,
  MixSwitchSoftware,
  MixSwitchBoth,
  MixHealth,
  MixRecovery,
  MixLimits,
  MixShrinkFull,
  MixGrow,
  MixHostLimits,
  MixSoftContain,
  MixHostViral,
  MixBackPressure,
  MixApbRead,
  MixReset,
  MixEventCount
} mix_event_e;

typedef enum int {
  MixBringUp,
  MixActive,
  MixSwitching,
  MixRepartition,
  MixContain,
  MixSync,
  MixStateCount
} mix_state_e;

localparam int MixFenceTimeout = 2000;
localparam int MixResyncTimeout = 4000;
localparam int MixEpisodeBound = MixFenceTimeout + MixResyncTimeout;
localparam int MixSwitchBound = 8000;
localparam int MixQuietCycles = MixEpisodeBound + 1000;
localparam int MixExplainWindow = 3000;
localparam int MixRecoveryHold = 4000;
localparam int MixBurstSpacing = 40;
// A lane that loses a few words stays locked, and its reader waits, until
// the third bad marker, which comes up to three x4 marker periods later.
localparam int MixLaneFaultReach = 2000;
localparam int MixRepartitionWindow = 1500;
localparam int MixIrqTimeouts = 32'h0000_000C;
localparam logic [11:0] RegFenceTimeout = 12'h028;
localparam logic [11:0] RegResyncTimeout = 12'h02C;
localparam logic [11:0] RegIrqEnable = 12'h0C4;

bit mix_on;
int mix_weight[MixEventCount];
int mix_hits[MixEventCount][MixStateCount][2];
int mix_running;
bit mix_apb_busy;
longint mix_quiet_since;
longint mix_hold_until;
longint mix_episode_start;
int mix_restarts_seen;
longint mix_explained_until;
longint mix_fault_until_in;
longint mix_viral_since;
longint mix_host_down_since;
longint mix_switch_since;
longint mix_last_burst[2];
longint mix_last_commit;
longint mix_fence_cycle;
bit mix_episode_flagged;
bit mix_host_flagged;
bit mix_switch_flagged;
bit mix_irq_q;
int mix_irqs;
int mix_host_episodes_seen;
bit mix_viral_q;
int mix_returns_seen;
int mix_returns[NumClasses];
int mix_received_seen;
int mix_arrival_seen;
int mix_arrival_q[$];
int mix_received[NumClasses];
int mix_limits[NumClasses];
int mix_frozen[NumClasses];
typedef int mix_limits_t[NumClasses];
mix_limits_t mix_unseen_limits[$];
bit mix_deferred_on;
bit mix_host_active_q;
int mix_poisoned_seen;
int mix_dropped_seen;
int mix_poison_checks;
int mix_activations_before;
int mix_resets;
int mix_resets_with_words;
bit mix_stuck[8];
bit mix_dump_due;
bit mix_poison_due;
logic [7:0] mix_host_tx_map;
logic [7:0] mix_host_rx_map;
int unsigned mix_rejects_seen;
int unsigned mix_switches_seen;
int unsigned mix_recoveries_seen;

covergroup mix_cg with function sample (int kind, int state, int wide);
  event_kind: coverpoint kind {bins kind[] = {[0 : MixEventCount - 1]};}
  link_state: coverpoint state {bins state[] = {[0 : MixStateCount - 1]};}
  link_width: coverpoint wide {bins x4 = {0}; bins x8 = {1};}
  event_state: cross event_kind, link_state;
  event_width: cross event_kind, link_width;
  event_state_width: cross event_kind, link_state, link_width;
endgroup

mix_cg mix_cover = new();

function automatic string mix_event_name(int kind);
  mix_event_e value;
  value = mix_event_e'(kind);
  return value.name();
endfunction

function automatic string mix_state_name(int state);
  mix_state_e value;
  value = mix_state_e'(state);
  return value.name();
endfunction

// link state as seen at the ports and from the host
function automatic int mix_state();
  if (!rst_n || u_invariant.bring_up) return MixBringUp;
  if (viral) return u_invariant.fence_taken ? MixSync : MixContain;
  if (u_host.switch_state != fer_tb_pkg::SWITCH_IDLE) return MixSwitching;
  if (mix_last_commit >= 0 && u_timing.cycle - mix_last_commit < MixRepartitionWindow)
    return MixRepartition;
  return MixActive;
endfunction

function automatic void mix_record(int kind);
  int state;
  int wide;
  state = mix_state();
  wide  = $countones(u_host.tx_map) == 8;
  $display("mix: cycle %0d, %s in %s at x%0d", u_timing.cycle, mix_event_name(kind),
           mix_state_name(state), wide ? 8 : 4);
  mix_hits[kind][state][wide]++;
  mix_cover.sample(kind, state, wide);
endfunction

// a fault that can trigger containment keeps episodes explained until it ends
function automatic void mix_disturb(longint last_cycle);
  if (last_cycle > mix_quiet_since) mix_quiet_since = last_cycle;
  if (last_cycle > mix_explained_until) mix_explained_until = last_cycle;
endfunction

// the end of an episode explains the next one for a while, but is no fault
function automatic void mix_settle(longint last_cycle);
  if (last_cycle > mix_explained_until) mix_explained_until = last_cycle;
endfunction

// A lane fault, a stuck lane or a reset can keep an episode from ending
// until it is over. A bad flit cannot, unless it starts an episode of its own.
function automatic void mix_hold(longint last_cycle);
  if (last_cycle > mix_hold_until) mix_hold_until = last_cycle;
endfunction

// the episode bound runs from the later of the last start of an episode at
// either end, a restart included, and the end of the last lane fault or reset
function automatic longint mix_bound_from();
  return mix_episode_start > mix_hold_until ? mix_episode_start : mix_hold_until;
endfunction

function automatic void mix_fault_in(longint last_cycle);
  if (last_cycle > mix_fault_until_in) mix_fault_until_in = last_cycle;
  mix_disturb(last_cycle);
endfunction

// Episode and switch watchdogs, episodes without a fault, time-outs, the
// block's transmit credits, poisoning at each activation of the host, and
// the model's window for triggers it cannot place.
// The block's transmit credits are checked in every test, and a host that
// loses its alignment may frame any flit next.
bit host_aligned_q;

always @(negedge clk) begin
  int frozen[NumClasses];
  int built[NumClasses];
  int held[NumClasses];
  int pending[NumClasses];
  int owned[NumClasses];
  if (host_aligned_q && !u_host.aligned) u_model.module_lanes_lost_after(u_host.recv_flit_q.size());
  host_aligned_q = u_host.aligned;
  while (mix_returns_seen < u_host.sent_flit_q.size()) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.sent_flit_q[mix_returns_seen].flit);
    if (fields.kind != FlitControl)
      for (int c = 0; c < NumClasses; c++) mix_returns[c] += fields.credit_return[c];
    mix_returns_seen++;
  end
  while (mix_received_seen < u_host.recv_flit_q.size()) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.recv_flit_q[mix_received_seen].flit);
    u_model.module_flit_returns(
        u_host.recv_flit_q[mix_received_seen].flit,
        u_host.recv_flit_q[mix_received_seen].verdict != fer_tb_pkg::VERDICT_UNCORRECTABLE
          && u_host.recv_flit_q[mix_received_seen].verdict != fer_tb_pkg::VERDICT_CRC,
        u_host.recv_flit_q[mix_received_seen].map);
    if (u_host.recv_flit_q[mix_received_seen].accepted && fields.kind == FlitPayload)
      for (int k = 0; k < SlotsPerFlit; k++)
      if (fields.slot_valid[k] && fields.slot_class[k] < NumClasses)
        mix_received[fields.slot_class[k]]++;
    mix_received_seen++;
  end

  // register writes and host flit arrivals for the block's receive credits
  if (psel && penable && pwrite && pready) u_model.apb_write_seen(paddr, pwdata, u_timing.cycle);
  // Each flit is placed as soon as its last word is on the pins. A flit
  // with words lost on a lane never arrives whole, and must not hold up the
  // flits behind it.
  while (mix_arrival_seen < u_host.sent_flit_q.size()) begin
    mix_arrival_q.push_back(mix_arrival_seen);
    mix_arrival_seen++;
  end
  for (int i = 0; i < mix_arrival_q.size(); i++) begin
    longint last;
    last = mix_arrival(u_host.sent_flit_q[mix_arrival_q[i]]);
    if (last >= 0)
      u_model.host_flit_arrived(mix_arrival_q[i], last, u_host.sent_flit_q[mix_arrival_q[i]].map);
    if (last >= 0 || u_host.sent_flit_q[mix_arrival_q[i]].cycle + 200 <= u_host.cycle) begin
      mix_arrival_q.delete(i);
      i--;
    end
  end

  // returns already taken from the pending count but not yet sent
  built = mix_returns;
  foreach (u_host.tx_flight_q[i]) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.tx_flight_q[i].flit);
    if (fields.kind != FlitControl)
      for (int c = 0; c < NumClasses; c++) built[c] += fields.credit_return[c];
  end
  for (int c = 0; c < NumClasses; c++) begin
    frozen[c]  = u_host.rx_frozen[c];
    held[c]    = u_host.rx_held[c];
    pending[c] = u_host.rx_pending[c];
    owned[c]   = u_host.rx_owned[c];
  end
  u_invariant.host_sample(host_active(), frozen, mix_returns, built, mix_received, held, pending,
                          owned, u_host.rx_depth);
end

always @(negedge clk) begin
  if (mix_on) begin
    longint now;
    bit host_up;
    now = u_timing.cycle;
    host_up = host_active();

    u_model.allow_early_trigger(now <= mix_fault_until_in);
    if (u_host.tx_map != mix_host_tx_map || u_host.rx_map != mix_host_rx_map)
      $display("mix: cycle %0d, host sends on %b and receives on %b", now, u_host.tx_map,
               u_host.rx_map);
    mix_host_tx_map = u_host.tx_map;
    mix_host_rx_map = u_host.rx_map;
    if (u_host.switch_rejects != mix_rejects_seen || u_host.switches != mix_switches_seen
        || u_host.recoveries != mix_recoveries_seen)
      $display("mix: cycle %0d, host counts %0d switches, %0d rejects, %0d recoveries", now,
               u_host.switches, u_host.switch_rejects, u_host.recoveries);
    mix_rejects_seen = u_host.switch_rejects;
    mix_switches_seen = u_host.switches;
    mix_recoveries_seen = u_host.recoveries;

    // viral bounded from its rise or from the end of the last fault
    if (rst_n && viral != mix_viral_q)
      $display("mix: cycle %0d, viral %s", now, viral ? "rises" : "falls");
    if (rst_n && viral && !mix_viral_q) begin
      mix_viral_since = now;
      mix_episode_start = now;
      mix_episode_flagged = 1'b0;
      if (!u_invariant.bring_up && now > mix_explained_until + MixExplainWindow) begin
        mix_dump_due = 1'b1;
        fail($sformatf("viral rose in cycle %0d with no fault since cycle %0d", now,
                       mix_explained_until));
      end
    end
    if (rst_n && !viral && mix_viral_q) begin
      mix_settle(now);
      mix_unseen_limits.delete();
      mix_unseen_limits.push_back(mix_limits);
    end
    mix_viral_q = rst_n && viral;
    if (u_model.restarts != mix_restarts_seen) begin
      mix_restarts_seen = u_model.restarts;
      mix_episode_start = now;
    end
    if (rst_n && viral && !mix_episode_flagged && now - mix_bound_from() > MixEpisodeBound) begin
      mix_episode_flagged = 1'b1;
      mix_dump_due = 1'b1;
      fail($sformatf(
           "viral high since cycle %0d, %0d cycles past the last episode start or lane fault (%0d)",
           mix_viral_since,
           MixEpisodeBound,
           mix_bound_from()
           ));
    end

    // the host comes back within the same bound
    if (host_up) begin
      mix_host_down_since = -1;
      mix_host_flagged = 1'b0;
    end else if (mix_host_down_since < 0) mix_host_down_since = now;
    if (u_host.episodes != mix_host_episodes_seen) mix_episode_start = now;
    if (!host_up && !mix_host_flagged
        && now - (mix_host_down_since > mix_bound_from() ? mix_host_down_since : mix_bound_from())
           > MixEpisodeBound) begin
      mix_host_flagged = 1'b1;
      mix_dump_due = 1'b1;
      fail($sformatf("host in %s since cycle %0d, %0d cycles past the last episode start or lane fault (%0d)",
                     u_host.state.name(), mix_host_down_since, MixEpisodeBound, mix_bound_from()));
    end
    if (u_host.episodes != mix_host_episodes_seen) begin
      mix_host_episodes_seen = u_host.episodes;
      if (now > mix_explained_until + MixExplainWindow && !viral)
        fail($sformatf("host entered containment (%s) in cycle %0d with no fault since %0d",
                       u_host.last_trigger, now, mix_explained_until));
    end

    // every switch ends
    if (u_host.switch_state == fer_tb_pkg::SWITCH_IDLE) begin
      mix_switch_since = -1;
      mix_switch_flagged = 1'b0;
    end else if (mix_switch_since < 0) mix_switch_since = now;
    if (mix_switch_since >= 0 && !mix_switch_flagged
        && now - (mix_switch_since > mix_quiet_since ? mix_switch_since : mix_quiet_since)
           > MixSwitchBound) begin
      mix_switch_flagged = 1'b1;
      fail($sformatf("host switch to %b in %s since cycle %0d", u_host.switch_map,
                     u_host.switch_state.name(), mix_switch_since));
    end

    // a time-out far from any fault
    if (rst_n && irq && !mix_irq_q) begin
      mix_irqs++;
      if (now > mix_quiet_since + MixEpisodeBound)
        fail($sformatf("time-out interrupt in cycle %0d with no fault since %0d", now,
                       mix_quiet_since));
    end
    mix_irq_q = rst_n && irq;

    // Limits committed in sync follow the grant as a repartition once both
    // ends are active, after the model has taken the grant as its baseline.
    if (mix_deferred_on && host_up && rst_n && !viral && mix_host_active_q) begin
      mix_deferred_on = 1'b0;
      foreach (mix_unseen_limits[i]) u_model.allow_growth(mix_unseen_limits[i]);
      if (mix_limits != mix_frozen) u_model.repartition(mix_limits);
    end
    // poisoning is compared a cycle after the activation, once the model
    // has settled what the block dropped
    if (mix_poison_due) begin
      mix_poison_due = 1'b0;
      mix_check_poisoned();
    end
    if (host_up && !mix_host_active_q) begin
      mix_settle(now);
      mix_poison_due = 1'b1;
      mix_deferred_on = 1'b1;
    end
    mix_host_active_q = host_up;

    if (mix_dump_due) begin
      mix_dump_due = 1'b0;
      fork
        begin
          mix_apb_take();
          mix_dump();
          mix_apb_give();
        end
      join_none
    end
  end
end

// cycle 0 of a host flit at the block's pins, the last word of the last lane
// to deliver it, or -1 while a lane has not delivered its last word
function automatic longint mix_arrival(fer_tb_pkg::sent_flit_t sent);
  int width;
  longint last;
  width = $countones(sent.map);
  last  = -1;
  for (int lane = 0; lane < width; lane++) begin
    int physical;
    longint seen;
    physical = physical_lane(sent.map, lane);
    seen = u_timing.rx_word_cycle(
        physical, mix_delivered_word(physical, sent.first_word) + words_per_lane(width) - 1);
    if (seen < 0) return -1;
    if (seen > last) last = seen;
  end
  return last;
endfunction

// At each activation the host has poisoned exactly the slots the block
// dropped since the last one, or a superset after a cold start, which
// poisons every outstanding slot. The cold start counts even when a later
// episode came before the activation, so it is counted in the host.
int mix_cold_resolves_seen;

function automatic void mix_check_poisoned();
  bit poisoned[logic [SlotMetaBits-1:0]];
  bit dropped[logic [SlotMetaBits-1:0]];
  int missing;
  int extra;
  for (int i = mix_poisoned_seen; i < u_host.poisoned_q.size(); i++)
    poisoned[u_host.poisoned_q[i].slot.meta] = 1'b1;
  for (int i = mix_dropped_seen; i < u_model.dropped_meta.size(); i++)
    dropped[u_model.dropped_meta[i]] = 1'b1;
  missing = 0;
  extra = 0;
  foreach (dropped[meta]) if (!poisoned.exists(meta)) missing++;
  foreach (poisoned[meta]) if (!dropped.exists(meta)) extra++;
  if (missing != 0)
    fail($sformatf("%0d slots dropped by the block were not poisoned at the host", missing));
  if (extra != 0 && u_host.cold_resolves == mix_cold_resolves_seen)
    fail($sformatf("the host poisoned %0d slots that the block did not drop", extra));
  mix_cold_resolves_seen = u_host.cold_resolves;
  mix_poisoned_seen = u_host.poisoned_q.size();
  mix_dropped_seen = u_model.dropped_meta.size();
  mix_poison_checks++;
endfunction

// register accesses of concurrent events take turns
task automatic mix_apb_take();
  while (mix_apb_busy) tick();
  mix_apb_busy = 1'b1;
endtask

task automatic mix_apb_give();
  mix_apb_busy = 1'b0;
endtask

// the block's settings for the mix, again after every reset
task automatic mix_program();
  apb_write(RegFenceTimeout, MixFenceTimeout);
  apb_write(RegResyncTimeout, MixResyncTimeout);
  apb_write(RegIrqEnable, MixIrqTimeouts);
  apb_write(RegHealthThreshold, $urandom_range(1) ? 16 : 32);
  apb_write(RegBucketFlits, $urandom_range(64, 16));
  apb_write(RegCommand, CommandCommit);
endtask

function automatic logic [7:0] mix_random_map();
  logic [7:0] map;
  if (NUM_LANES < 8 || $urandom_range(2) == 0) return FullMap;
  do map = 8'($urandom_range(255)); while ($countones(map) != 4);
  return map;
endfunction

function automatic int mix_random_lane();
  return $urandom_range(NUM_LANES - 1);
endfunction

// Limits take effect at once in the active state, where the model follows
// them as a repartition. Outside it they wait for the next entry to sync,
// the cycle after a fence is accepted, where the grant is frozen. A commit
// that meets a fence acceptance within a few cycles leaves the order open,
// so the next grant is not checked.
localparam int MixCommitSettle = 16;

task automatic mix_commit_limits(int limits[NumClasses]);
  int resets_before;
  resets_before = mix_resets;
  mix_apb_take();
  if (mix_resets != resets_before) begin
    mix_apb_give();
    return;
  end
  for (int c = 0; c < NumClasses; c++) apb_write(RegLimit + 12'(4 * c), 32'(limits[c]));
  apb_write(RegCommand, CommandCommit);
  mix_apb_give();
  mix_last_commit = u_timing.cycle;
  mix_limits = limits;
  $display("mix: cycle %0d, limits %0d %0d %0d committed", u_timing.cycle, limits[0], limits[1],
           limits[2]);
  if (u_invariant.bring_up) u_model.owned_set = 1'b0;
  if (mix_fence_cycle >= 0 && u_timing.cycle - mix_fence_cycle < MixCommitSettle)
    u_model.owned_set = 1'b0;
  if (!viral && host_active() && rst_n) u_model.repartition(limits);
  if (!viral && !host_active() && rst_n) mix_unseen_limits.push_back(limits);
endtask

// where each fence's sequence lies among the host's flits, for triage
bit mix_fence_shown;

always @(posedge clk) begin
  if (mix_on && rst_n && commit_valid && commit_fence && !commit_cold && !mix_fence_shown) begin
    int found;
    found = -1;
    for (int i = u_host.sent_flit_q.size() - 1; i >= 0 && found < 0; i--)
      if (u_host.sent_flit_q[i].seq == commit_seq) found = i;
    if (found >= 0)
      $display("mix: cycle %0d, fence at %0d, host flit %0d of %0d sent in cycle %0d, type %0d",
               u_timing.cycle, commit_seq, found, u_host.sent_flit_q.size(),
               u_host.sent_flit_q[found].cycle,
               decode_flit(u_host.sent_flit_q[found].flit).kind);
    else $display("mix: cycle %0d, fence at %0d, never sent by the host", u_timing.cycle,
                  commit_seq);
    if (found > 0)
      $display("mix: host flits around it have sequences %0d, %0d and %0d",
               u_host.sent_flit_q[found-1].seq, commit_seq,
               found + 1 < u_host.sent_flit_q.size() ? u_host.sent_flit_q[found+1].seq : -1);
  end
  mix_fence_shown = commit_valid && commit_fence;
end

// the grant frozen at each entry to sync
always @(posedge clk)
  if (mix_on && rst_n && commit_valid && commit_ready && commit_fence) begin
    mix_fence_cycle = u_timing.cycle;
    mix_frozen = mix_limits;
    $display("mix: cycle %0d, fence accepted, grant %0d %0d %0d expected", u_timing.cycle,
             mix_limits[0], mix_limits[1], mix_limits[2]);
    u_model.sync_entered(mix_limits, u_timing.cycle + 1);
    if (mix_last_commit >= 0 && u_timing.cycle - mix_last_commit < MixCommitSettle)
      u_model.owned_set = 1'b0;
  end

task automatic mix_random_limits(output int limits[NumClasses]);
  int rest;
  limits[0] = $urandom_range(SLOT_DEPTH - 16, 8);
  rest = SLOT_DEPTH - limits[0];
  limits[1] = $urandom_range(rest - 8, 4);
  rest -= limits[1];
  limits[2] = $urandom_range(rest, 4);
endtask

// Burst positions count the words a lane has delivered, so a host word
// index is moved back by the words the lane has lost.
function automatic longint mix_delivered_word(int lane, longint word);
  return word - longint'(u_to_module.words_lost[lane]);
endfunction

// correctable burst on a lane of the current map, anywhere in the stream or
// straddling the end of a host flit
task automatic mix_burst(bit to_host);
  int lane;
  int length;
  longint start;
  int direction;
  direction = to_host;
  if (u_timing.cycle - mix_last_burst[direction] < MixBurstSpacing) return;
  mix_last_burst[direction] = u_timing.cycle;
  length = $urandom_range(57, 1);
  if (to_host) begin
    lane  = physical_lane(tx_map, $urandom_range($countones(tx_map) - 1));
    start = u_to_host.next_bit(lane) + 64 * $urandom_range(6, 4) + $urandom_range(63);
    u_to_host.inject_burst(lane, start, length);
  end else if ($urandom_range(1)) begin
    lane  = physical_lane(u_host.tx_map, $urandom_range($countones(u_host.tx_map) - 1));
    start = u_to_module.next_bit(lane) + 64 * $urandom_range(6, 4) + $urandom_range(63);
    u_to_module.inject_burst(lane, start, length);
  end else begin
    int index;
    int head;
    fer_tb_pkg::sent_flit_t started;
    next_host_flit(index, started);
    lane  = physical_lane(started.map, $urandom_range($countones(started.map) - 1));
    head  = $urandom_range(length > 1 ? length - 1 : 1, 1);
    start = 64 * (mix_delivered_word(lane, started.first_word)
                  + words_per_lane($countones(started.map))) - head;
    u_to_module.inject_burst(lane, start, length);
  end
endtask

// two lanes in one word of a host flit, named to the model when nothing else
// can have triggered first
task automatic mix_uncorrectable_in();
  int index;
  fer_tb_pkg::sent_flit_t started;
  next_host_flit(index, started);
  if (u_model.host_is_active && u_model.fence_done && !u_model.trigger_expected
      && !u_model.viral_q && !u_model.bring_up && rst_n && !viral)
    u_model.expect_trigger(index, index);
  for (int logical = 0; logical < 2; logical++) begin
    int lane;
    lane = physical_lane(started.map, logical);
    u_to_module.inject_burst(lane, 64 * (mix_delivered_word(lane, started.first_word) + 1), 8);
  end
  mix_disturb(u_timing.cycle + 200);
endtask

task automatic mix_uncorrectable_out();
  longint word;
  int first;
  int second;
  first = physical_lane(tx_map, 0);
  second = physical_lane(tx_map, 1);
  word = u_to_host.word_count[first] > u_to_host.word_count[second] ?
      u_to_host.word_count[first] : u_to_host.word_count[second];
  word += 6;
  u_to_host.inject_burst(first, 64 * word, 8);
  u_to_host.inject_burst(second, 64 * word, 8);
  mix_disturb(u_timing.cycle + 200);
endtask

// one lane or both directions of it lose lock, go idle or hold valid low
task automatic mix_lane_fault(int kind);
  int lane;
  int length;
  int direction;
  lane = mix_random_lane();
  direction = $urandom_range(2);
  length = kind == MixValidLow ? $urandom_range(24, 1) : $urandom_range(600, 1);
  if (direction != 1) begin
    case (kind)
      MixLockLoss: u_to_module.lock_drop(lane, length);
      MixElecIdle: u_to_module.elec_idle(lane, length);
      default: u_to_module.valid_low(lane, length);
    endcase
    mix_fault_in(u_timing.cycle + length + MixLaneFaultReach);
  end
  mix_hold(u_timing.cycle + length + MixLaneFaultReach);
  if (direction != 0) begin
    case (kind)
      MixLockLoss: u_to_host.lock_drop(lane, length);
      MixElecIdle: u_to_host.elec_idle(lane, length);
      default: u_to_host.valid_low(lane, length);
    endcase
  end
  mix_disturb(u_timing.cycle + length + MixLaneFaultReach);
endtask

// Skew within the specification's 128 UI is no fault.
task automatic mix_skew();
  if ($urandom_range(1)) u_to_module.set_skew(mix_random_lane(), $urandom_range(128));
  else u_to_host.set_skew(mix_random_lane(), $urandom_range(128));
endtask

task automatic mix_switch(int kind);
  logic [7:0] map;
  map = mix_random_map();
  if (kind != MixSwitchHost) begin
    mix_apb_take();
    apb_write(RegRcfgMap, 32'(mix_random_map()));
    apb_write(RegCommand, CommandRcfg);
    mix_apb_give();
    cycles($urandom_range(4));
  end
  // a side asks only for a map whose lanes its own receiver has locked
  if (kind != MixSwitchSoftware && u_host.switch_state == fer_tb_pkg::SWITCH_IDLE
      && u_host.map_locked(map))
    u_host.request_switch(map);
endtask

// bursts on one lane take its window count over the threshold
task automatic mix_health();
  int lane;
  lane = physical_lane(u_host.tx_map, $urandom_range($countones(u_host.tx_map) - 1));
  repeat (40) begin
    if (u_timing.cycle - mix_last_burst[0] >= MixBurstSpacing) begin
      mix_last_burst[0] = u_timing.cycle;
      u_to_module.inject_burst(lane, u_to_module.next_bit(lane) + 64 * 4 + $urandom_range(63),
                               $urandom_range(57, 17));
    end
    cycles(MixBurstSpacing);
  end
endtask

// a lane stuck both ways is left through the recovery remap, then released
task automatic mix_recovery();
  int lane;
  lane = physical_lane(u_host.tx_map, $urandom_range($countones(u_host.tx_map) - 1));
  foreach (mix_stuck[other]) if (mix_stuck[other]) return;
  mix_stuck[lane] = 1'b1;
  u_to_module.stuck_lane(lane, 64'hDEAD_BEEF_0BAD_F00D);
  u_to_host.stuck_lane(lane, 64'hDEAD_BEEF_0BAD_F00D);
  mix_fault_in(u_timing.cycle + MixRecoveryHold);
  mix_hold(u_timing.cycle + MixRecoveryHold);
  cycles($urandom_range(2 * MixRecoveryHold, MixRecoveryHold));
  u_to_module.release_lane(lane);
  u_to_host.release_lane(lane);
  mix_stuck[lane] = 1'b0;
  mix_fault_in(u_timing.cycle + 1000);
  mix_hold(u_timing.cycle + 1000);
endtask

// the request class fills while the media side takes nothing, then is cut
task automatic mix_shrink_full();
  int limits[NumClasses];
  int waited;
  u_media.set_request_pace(PaceNever);
  waited = 0;
  while (waited < 1500 && !(host_active() && u_host.tx_credits[ClassRequest] == 0)) begin
    tick();
    waited++;
  end
  limits = mix_limits;
  limits[0] = limits[0] / 3 > 4 ? limits[0] / 3 : 4;
  mix_commit_limits(limits);
  u_media.set_request_pace(PaceRandom, $urandom_range(90, 40));
endtask

task automatic mix_grow();
  int limits[NumClasses];
  int total;
  int cls;
  limits = mix_limits;
  cls = $urandom_range(NumClasses - 1);
  total = limits[0] + limits[1] + limits[2];
  if (total >= SLOT_DEPTH) begin
    int other;
    other = (cls + 1) % NumClasses;
    if (limits[other] > 8) limits[other] -= limits[other] / 2;
    total = limits[0] + limits[1] + limits[2];
  end
  if (total < SLOT_DEPTH) limits[cls] += $urandom_range(SLOT_DEPTH - total, 1);
  mix_commit_limits(limits);
endtask

task automatic mix_host_limits();
  int request;
  int response;
  request  = $urandom_range(80, 16);
  response = $urandom_range(112 - request, 16);
  u_host.set_limits(128, request, response, $urandom_range(128 - request - response, 8));
endtask

task automatic mix_back_pressure();
  random_back_pressure();
  case ($urandom_range(2))
    0: begin
      u_media.commit_delay_min = 0;
      u_media.commit_delay_max = 4;
    end
    1: begin
      u_media.commit_delay_min = 20;
      u_media.commit_delay_max = 80;
    end
    default: begin
      u_media.commit_delay_min = 100;
      u_media.commit_delay_max = 300;
    end
  endcase
endtask

// status, maps, credits and counters; the episode counter never falls
// between resets
logic [31:0] mix_episodes_read;
int mix_resets_at_read;

task automatic mix_apb_read();
  logic [31:0] data;
  longint first;
  mix_apb_take();
  apb_read(RegLinkStatus, data);
  apb_read(RegMapStatus, data);
  first = u_invariant.cycle;
  apb_read(RegTxCredit, data);
  u_invariant.check_credit_read(first, u_invariant.cycle, data,
                                u_timing.cycle <= mix_fault_until_in + MixLaneFaultReach);
  apb_read(RegErrorLog, data);
  apb_read(RegCauseLog, data);
  apb_read(RegCountEpisodes, data);
  if (mix_resets_at_read == mix_resets)
    check(data >= mix_episodes_read, $sformatf("episode counter fell from %0d to %0d",
                                               mix_episodes_read, data));
  mix_episodes_read = data;
  mix_resets_at_read = mix_resets;
  for (int c = 0; c < NumClasses; c++) apb_read(RegCountRxSlots + 12'(4 * c), data);
  apb_read(RegCountCorrected + 12'(4 * mix_random_lane()), data);
  apb_read(RegIrqStatus, data);
  if (data != 0) apb_write(RegIrqStatus, data);
  mix_apb_give();
endtask

// A reset pulse, after which the first cycle carries an APB access, a slot
// on the media response stream, request and commit ready, and words on the
// PHY.
task automatic mix_reset();
  int defaults[NumClasses];
  int dead_lane;
  mix_apb_take();
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  u_media.originate = 1'b1;
  mix_resets++;
  rst_n <= 1'b0;
  mix_dead_lane_begin(dead_lane);
  if (dead_lane >= 0) mix_hold(u_timing.cycle + BringActiveBound);
  mix_disturb(u_timing.cycle + 2000);
  mix_hold(u_timing.cycle + 2000);
  u_media.commit_eager = 1'b1;
  cycles($urandom_range(20, 3));
  for (int c = 0; c < NumClasses; c++) defaults[c] = default_limit(SLOT_DEPTH, c);
  mix_limits = defaults;
  u_model.set_owned(defaults);
  mix_deferred_on = 1'b0;
  mix_last_commit = -1;

  // A switch the host was granting or announcing is abandoned, because the
  // block forgot it and the host would wait for its part for good.
  if (u_host.switch_state == fer_tb_pkg::SWITCH_GRANTING
      || u_host.switch_state == fer_tb_pkg::SWITCH_ANNOUNCING)
    u_host.switch_state = fer_tb_pkg::SWITCH_IDLE;

  // events that ran during the reset may have slowed the streams
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  u_media.commit_eager = 1'b1;
  tick();
  rst_n <= 1'b1;
  fork
    u_apb.read_check(RegId, IdValue);
  join_none
  @(posedge clk);
  check(
      psel === 1'b1 && penable === 1'b0 && media_rsp_valid === 1'b1 && media_req_ready === 1'b1
        && commit_ready === 1'b1,
      $sformatf("first cycle after reset: psel %b penable %b, response valid %b, request ready %b, commit ready %b",
                psel, penable, media_rsp_valid, media_req_ready, commit_ready));
  if (phy_rx_valid !== '0) mix_resets_with_words++;
  tick();
  check(pready === 1'b1, "the APB access of the first cycle after reset waited");
  u_media.commit_eager = 1'b0;
  cycles(2);
  mix_program();
  mix_apb_give();
  mix_back_pressure();
  mix_disturb(u_timing.cycle + 2000);
  mix_hold(u_timing.cycle + 2000);
  mix_dead_lane_end(dead_lane);
  if (dead_lane >= 0) mix_hold(u_timing.cycle + MixLaneFaultReach);
endtask

task automatic mix_apply(int kind);
  mix_record(kind);
  case (kind)
    MixBurstIn: mix_burst(1'b0);
    MixBurstOut: mix_burst(1'b1);
    MixUncorrectableIn: mix_uncorrectable_in();
    MixUncorrectableOut: mix_uncorrectable_out();
    MixCrcIn: begin
      u_host.inject_bad_crc_next();
      mix_disturb(u_timing.cycle + 200);
    end
    MixCrcOut: begin
      u_host.lose_rx_flits = 1;
      mix_disturb(u_timing.cycle + 200);
    end
    MixGapIn: begin
      u_host.skip_seq_next();
      mix_disturb(u_timing.cycle + 200);
    end
    MixGapOut: begin
      u_host.drop_rx_flits = 1;
      mix_disturb(u_timing.cycle + 200);
    end
    MixLockLoss, MixValidLow, MixElecIdle: mix_lane_fault(kind);
    MixSkew: mix_skew();
    MixSwitchHost, MixSwitchSoftware, MixSwitchBoth: mix_switch(kind);
    MixHealth: mix_health();
    MixRecovery: mix_recovery();
    MixLimits: begin
      int limits[NumClasses];
      mix_random_limits(limits);
      mix_commit_limits(limits);
    end
    MixShrinkFull: mix_shrink_full();
    MixGrow: mix_grow();
    MixHostLimits: mix_host_limits();
    MixSoftContain: begin
      mix_fault_in(u_timing.cycle + 300);
      mix_apb_take();
      apb_write(RegCommand, CommandContain);
      mix_apb_give();
      mix_fault_in(u_timing.cycle + 300);
    end
    MixHostViral: begin
      u_host.force_viral();
      mix_disturb(u_timing.cycle + 200);
    end
    MixBackPressure: mix_back_pressure();
    MixApbRead: mix_apb_read();
    MixReset: mix_reset();
    default: ;
  endcase
endtask

// Events that take time run beside the scheduler, so they meet later ones.
task automatic mix_launch(int kind);
  mix_running++;
  fork
    begin
      mix_apply(kind);
      mix_running--;
    end
  join_none
endtask

// +mix_events=<mask> draws only the events whose bits are set, to narrow a
// failure down
int unsigned mix_event_mask = '1;

function automatic bit mix_allowed(int kind);
  if (!mix_event_mask[kind]) return 1'b0;
  if (NUM_LANES < 8 && (kind == MixSwitchHost || kind == MixSwitchSoftware
                        || kind == MixSwitchBoth || kind == MixRecovery || kind == MixHealth))
    return 1'b0;
  if (kind == MixReset && mix_apb_busy) return 1'b0;
  return 1'b1;
endfunction

// events that cannot trigger containment, drawn alone in the quiet phases
function automatic bit mix_benign(int kind);
  return kind inside {MixBurstIn, MixBurstOut, MixSkew, MixSwitchHost, MixSwitchSoftware,
                      MixSwitchBoth, MixHealth, MixLimits, MixShrinkFull, MixGrow, MixHostLimits,
                      MixBackPressure, MixApbRead};
endfunction

function automatic int mix_draw(bit quiet);
  int total;
  int pick;
  total = 0;
  foreach (mix_weight[kind])
  if (mix_allowed(kind) && (!quiet || mix_benign(kind))) total += mix_weight[kind];
  if (total == 0) return MixApbRead;
  pick = $urandom_range(total - 1);
  foreach (mix_weight[kind]) begin
    if (!mix_allowed(kind) || (quiet && !mix_benign(kind))) continue;
    if (pick < mix_weight[kind]) return kind;
    pick -= mix_weight[kind];
  end
  return MixApbRead;
endfunction

task automatic test_random_mix();
  int mix_cycles;
  int mean_gap;
  longint start;
  int waited;
  if (!$value$plusargs("mix_cycles=%d", mix_cycles)) mix_cycles = 40000;
  if ($value$plusargs("mix_events=%h", mix_event_mask))
    $display("note: events limited to the mask %h", mix_event_mask);
  mean_gap = $urandom_range(400, 40);
  foreach (mix_weight[kind]) mix_weight[kind] = $urandom_range(4);
  mix_weight[MixBurstIn] += 4;
  mix_weight[MixBurstOut] += 4;
  mix_weight[MixApbRead] += 1;
  mix_weight[MixReset] = $urandom_range(1);
  $display("note: mean gap %0d cycles, weights %p", mean_gap, mix_weight);

  // +mix_spare_markers keeps bursts off alignment markers, to tell a marker
  // fault from another one
  u_to_module.spare_markers = $test$plusargs("mix_spare_markers");
  u_to_host.spare_markers = $test$plusargs("mix_spare_markers");
  wait_link_up("random mix");
  mix_on = 1'b1;
  mix_quiet_since = u_timing.cycle;
  mix_hold_until = u_timing.cycle;
  mix_episode_start = u_timing.cycle;
  mix_restarts_seen = u_model.restarts;
  mix_explained_until = u_timing.cycle;
  mix_host_episodes_seen = u_host.episodes;
  mix_host_active_q = host_active();
  mix_poisoned_seen = u_host.poisoned_q.size();
  mix_cold_resolves_seen = u_host.cold_resolves;
  mix_dropped_seen = u_model.dropped_meta.size();
  mix_activations_before = u_model.host_activation;
  mix_apb_take();
  mix_program();
  mix_apb_give();
  if (NUM_LANES == 8) u_host.recovery_delay = 512;
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  mix_back_pressure();
  cycles(500);

  // Storms of every kind of event alternate with quiet phases of benign
  // ones, in which every episode must end within its bound.
  start = u_timing.cycle;
  while (u_timing.cycle - start < mix_cycles && errors == 0 && u_model.errors == 0
         && u_invariant.errors == 0) begin
    longint phase_end;
    bit quiet;
    quiet = 1'b0;
    phase_end = u_timing.cycle + $urandom_range(8000, 1000);
    repeat (2) begin
      $display("mix: cycle %0d, %s phase, last fault ends %0d", u_timing.cycle,
               quiet ? "quiet" : "storm", mix_quiet_since);
      while ((u_timing.cycle < phase_end || quiet && u_timing.cycle < mix_quiet_since
              + MixQuietCycles) && errors == 0 && u_model.errors == 0
             && u_invariant.errors == 0) begin
        cycles($urandom_range(2 * mean_gap, 1));
        mix_launch(mix_draw(quiet));
      end
      quiet = 1'b1;
      phase_end = (mix_quiet_since > u_timing.cycle ? mix_quiet_since : u_timing.cycle)
          + MixQuietCycles;
    end
  end

  // let running events end, release every lane and open the streams
  waited = 0;
  while (mix_running > 0 && waited < 20000) begin
    tick();
    waited++;
  end
  check(mix_running == 0, $sformatf("%0d events still running", mix_running));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    u_to_module.release_lane(lane);
    u_to_host.release_lane(lane);
  end
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  mix_disturb(u_timing.cycle + 2000);
  mix_hold(u_timing.cycle + 2000);
  waited = 0;
  while (!(host_active() && rst_n && !viral) && waited < 2 * MixEpisodeBound) begin
    tick();
    waited++;
  end
  check(host_active() && !viral, "link not up after the events ended");
  if (!(host_active() && !viral)) mix_dump();
  cycles(2000);
  u_model.allow_early_trigger(1'b0);
  mix_report();
  if (host_active() && !viral) begin
    drain_both_ways();
    mix_wait_repartition();
    cycles(500);
    mix_end_credits();
  end
  mix_on = 1'b0;
endtask

// Once idle the block holds what the host owns. A class of the host that was
// cut and has freed too few entries since still owns more than its limit, so
// the block sends slots of that class until the host's shrink has ended, and
// only then are the credits compared with the limits.
task automatic mix_end_credits();
  logic [31:0] data;
  int weights[NumClasses];
  int waited;
  bit shrinking;
  apb_read(RegTxCredit, data);
  shrinking = 1'b0;
  for (int c = 0; c < NumClasses; c++) begin
    int room;
    room = u_host.rx_owned[c] - u_host.rx_held[c] - u_host.rx_pending[c];
    check(int'(data[10*c+:9]) == room, $sformatf(
          "after the mix: block holds %0d credits of class %0d, the host owns %0d with %0d held and %0d pending",
          data[10*c+:9],
          c,
          u_host.rx_owned[c],
          u_host.rx_held[c],
          u_host.rx_pending[c]
          ));
    if (u_host.rx_owned[c] > u_host.rx_limit[c]) shrinking = 1'b1;
  end
  if (!shrinking) begin
    check_quiet_credits(mix_limits, "after the mix");
    return;
  end

  $display("mix: cycle %0d, host still owns %p against limits %p", u_timing.cycle, u_host.rx_owned,
           u_host.rx_limit);
  weights = u_media.class_weight;
  for (int c = 0; c < NumClasses; c++)
    u_media.class_weight[c] = u_host.rx_owned[c] > u_host.rx_limit[c] ? 1 : 0;
  u_media.originate = 1'b1;
  waited = 0;
  while (waited < DrainCycles && !mix_host_settled()) begin
    tick();
    waited++;
  end
  u_media.originate = 1'b0;
  u_media.class_weight = weights;
  check(mix_host_settled(), $sformatf("the host's shrink did not end: owns %p against limits %p",
                                      u_host.rx_owned, u_host.rx_limit));
  drain_both_ways();
  cycles(500);
  check_quiet_credits(mix_limits, "after the mix and the host's shrink");
endtask

function automatic bit mix_host_settled();
  for (int c = 0; c < NumClasses; c++) if (u_host.rx_owned[c] > u_host.rx_limit[c]) return 1'b0;
  return 1'b1;
endfunction

// both ends as they stand, for a run that did not come back up
task automatic mix_dump();
  logic [31:0] status;
  logic [31:0] maps;
  logic [31:0] cause;
  apb_read(RegLinkStatus, status);
  apb_read(RegMapStatus, maps);
  apb_read(RegCauseLog, cause);
  $display("dump: block status %h, maps %h, cause log %h, viral %b", status, maps, cause, viral);
  apb_read(RegErrorLog, cause);
  $display("dump: block error log %h", cause);
  $display("dump: bursts on markers %0d toward the block (last in cycle %0d), %0d toward the host",
           u_to_module.markers_hit, u_to_module.last_marker_hit, u_to_host.markers_hit);
  $display("dump: host %s, episode %0d, held %b, ack sent %b, switch %s to %b, rx map %b, tx map %b",
           u_host.state.name(), u_host.episode, u_host.held, u_host.ack_sent,
           u_host.switch_state.name(), u_host.switch_map, u_host.rx_map, u_host.tx_map);
  $display("dump: host aligned %b, %0d flits received, verdicts %p, expects %0d, partner errors %0d",
           u_host.aligned, u_host.rx_flits, u_host.rx_verdicts, u_host.rx_expected,
           u_host.partner_errors);
  for (int lane = 0; lane < NUM_LANES; lane++)
    for (int i = u_timing.rx_history[lane].size() - 1; i >= 0; i--)
      if (u_timing.rx_history[lane][i].word[63:32] == 32'h4F1D_B7A2) begin
        $display("dump: block lane %0d last marker %h in cycle %0d", lane,
                 u_timing.rx_history[lane][i].word, u_timing.rx_history[lane][i].cycle);
        break;
      end
  for (int lane = 0; lane < NUM_LANES; lane++)
    $display("dump: host lane %0d locked %b late %b map %b, recovery asked %b %b, partner %b %b",
             lane, u_host.lane_locked[lane], u_host.lane_late[lane], u_host.lane_map[lane],
             u_host.recovery_req,
             u_host.recovery_map, u_host.partner_recovery, u_host.partner_recovery_map);
endtask

task automatic mix_wait_repartition();
  logic [31:0] status;
  int reads;
  reads = 0;
  do begin
    cycles(20);
    apb_read(RegLinkStatus, status);
    reads++;
  end while ((status[StatusRepartition] || status[StatusSwitch]) && reads < 500);
  check(!status[StatusRepartition] && !status[StatusSwitch], $sformatf(
        "status %h once idle, a repartition or switch still shown (limits %0d %0d %0d)",
        status, mix_limits[0], mix_limits[1], mix_limits[2]));
  if (status[StatusRepartition] || status[StatusSwitch]) mix_dump();
endtask

task automatic mix_report();
  for (int kind = 0; kind < MixEventCount; kind++)
    for (int state = 0; state < MixStateCount; state++)
      for (int wide = 0; wide < 2; wide++)
        $display("COVER %s %s x%0d %0d", mix_event_name(kind), mix_state_name(state),
                 wide ? 8 : 4, mix_hits[kind][state][wide]);
  $display("summary: %0d resets, %0d time-out interrupts, %0d poison checks, %0d fences checked",
           mix_resets, mix_irqs, mix_poison_checks, u_invariant.fences_checked);
  $display("summary: %0d credit checks of the host, %0d of the block's transmit credits",
           u_model.credit_checks, u_invariant.credit_checks);
  $display("summary: %0d balance checks toward the host, %0d TX_CREDIT reads checked, %0d not",
           u_invariant.balance_checks, u_invariant.credit_reads, u_invariant.credit_reads_skipped);
  u_model.returns_close();
  $display("summary: returns of %0d module flits checked, not placed: %s", u_model.return_checks,
           u_model.unplaced_summary());
  check(u_model.credit_checks > 0 && u_invariant.credit_checks > 0
          && u_invariant.balance_checks > 0 && u_model.return_checks > 0, "no credit check ran");
  check(mix_poison_checks > 0 || u_model.host_activation == mix_activations_before,
        "the host came up again in the mix, but poisoning was never compared");
  check(mix_resets == 0 || mix_resets_with_words > 0, $sformatf(
        "no reset of %0d had words on the receive lanes in its first cycle", mix_resets));
endtask

initial begin
  mix_on = 1'b0;
  mix_running = 0;
  mix_apb_busy = 1'b0;
  mix_quiet_since = 0;
  mix_hold_until = 0;
  mix_episode_start = 0;
  mix_restarts_seen = 0;
  mix_explained_until = 0;
  mix_fault_until_in = -1;
  mix_viral_since = 0;
  mix_host_down_since = -1;
  mix_switch_since = -1;
  mix_last_burst = '{-1000, -1000};
  mix_last_commit = -1;
  mix_fence_cycle = -1;
  mix_episode_flagged = 1'b0;
  mix_host_flagged = 1'b0;
  mix_switch_flagged = 1'b0;
  mix_irq_q = 1'b0;
  mix_irqs = 0;
  mix_host_episodes_seen = 0;
  mix_viral_q = 1'b0;
  mix_returns_seen = 0;
  mix_received_seen = 0;
  mix_arrival_seen = 0;
  mix_deferred_on = 1'b0;
  mix_unseen_limits.delete();
  mix_host_active_q = 1'b0;
  mix_poisoned_seen = 0;
  mix_cold_resolves_seen = 0;
  mix_dropped_seen = 0;
  mix_poison_checks = 0;
  mix_activations_before = 0;
  mix_resets = 0;
  mix_resets_with_words = 0;
  mix_dump_due = 1'b0;
  mix_poison_due = 1'b0;
  mix_episodes_read = 0;
  mix_resets_at_read = 0;
  foreach (mix_stuck[lane]) mix_stuck[lane] = 1'b0;
  for (int c = 0; c < NumClasses; c++) begin
    mix_returns[c] = 0;
    mix_received[c] = 0;
    mix_limits[c] = default_limit(SLOT_DEPTH, c);
    mix_frozen[c] = default_limit(SLOT_DEPTH, c);
  end
  foreach (mix_hits[kind, state, wide]) mix_hits[kind][state][wide] = 0;
end
