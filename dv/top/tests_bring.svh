// bring-up with lanes that never lock, the dropped-switch flag and two bad
// markers at a switch

localparam logic [11:0] RegLaneStatus = 12'h08C;
localparam logic [11:0] RegEventStatus = 12'h090;
localparam int LaneStatusLostShift = 8;
localparam int LaneStatusShort = 16;
localparam logic [31:0] EventSwitchDropped = 32'h0000_0001;
localparam logic [31:0] IrqLinkUp = 32'h0000_0400;
localparam logic [31:0] IrqLaneLost = 32'h0000_0800;
localparam logic [31:0] IrqLanesShort = 32'h0000_1000;
localparam logic [31:0] IrqResyncTimeout = 32'h0000_0008;
localparam int StateLocking = 0;
localparam int StateDrain = 1;
localparam int CauseResyncTimeout = 10;

// end of reset to the link active with a lane dead from reset, the
// specification's limit
localparam int BringActiveBound = 3600;
localparam int HostRecoveryDelay = 512;
localparam int RecoveryDelayReset = 512;

// slack for the register read and the interrupt's two register stages
localparam int StatusSlack = 8;

// words by which a slipped lane trails the others, well past the 8-word FIFO
localparam int SlipWords = 14;
localparam logic [31:0] IrqSkewError = 32'h0000_0200;

// lanes dead (block lock low, electrical idle high) or silent (valid low,
// block lock high) from before reset, by +dead_rx, +silent_rx and +dead_tx,
// lanes behind the others past the FIFO by +slip_rx and +slip_tx,
// and lanes whose block lock drops next to their markers by +flap_rx, with
// +flap_every, +flap_offset, +flap_words and +flap_markers as the channel's
// flap_lane takes them
bit [7:0] bring_dead_rx;
bit [7:0] bring_silent_rx;
bit [7:0] bring_dead_tx;
bit [7:0] bring_slip_rx;
bit [7:0] bring_slip_tx;
bit [7:0] bring_flap_rx;
int bring_flap_markers;
int bring_flap_every;
int bring_flap_offset;
int bring_flap_words;
bit bring_together;
longint bring_release_cycle;

// Runs before either reset ends. The bring-up tests release both resets in
// one cycle, as the specification's figure assumes, and turn on the host's
// recovery requests, without which it never asks for a map.
task automatic bring_setup();
  int mask;
  bring_dead_rx   = '0;
  bring_silent_rx = '0;
  bring_dead_tx   = '0;
  bring_slip_rx   = '0;
  bring_slip_tx   = '0;
  bring_flap_rx   = '0;
  bring_flap_markers = 0;
  bring_flap_every = 1;
  bring_flap_offset = -8;
  bring_flap_words = 4;
  bring_together  = test_name.substr(0, 5) == "bring_";
  if (bring_together) u_host.recovery_delay = HostRecoveryDelay;
  if ($value$plusargs("dead_rx=%h", mask)) bring_dead_rx = 8'(mask) & FullMap;
  if ($value$plusargs("silent_rx=%h", mask)) bring_silent_rx = 8'(mask) & FullMap;
  if ($value$plusargs("dead_tx=%h", mask)) bring_dead_tx = 8'(mask) & FullMap;
  if ($value$plusargs("slip_rx=%h", mask)) bring_slip_rx = 8'(mask) & FullMap;
  if ($value$plusargs("slip_tx=%h", mask)) bring_slip_tx = 8'(mask) & FullMap;
  if ($value$plusargs("flap_rx=%h", mask)) bring_flap_rx = 8'(mask) & FullMap;
  void'($value$plusargs("flap_markers=%d", bring_flap_markers));
  void'($value$plusargs("flap_every=%d", bring_flap_every));
  void'($value$plusargs("flap_offset=%d", bring_flap_offset));
  void'($value$plusargs("flap_words=%d", bring_flap_words));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (bring_dead_rx[lane]) u_to_module.kill_lane(lane);
    if (bring_silent_rx[lane]) u_to_module.stop_valid(lane);
    if (bring_dead_tx[lane]) u_to_host.kill_lane(lane);
    if (bring_slip_rx[lane]) u_to_module.slip_lane(lane, SlipWords);
    if (bring_slip_tx[lane]) u_to_host.slip_lane(lane, SlipWords);
    if (bring_flap_rx[lane]) u_to_module.flap_lane(lane, bring_flap_markers, bring_flap_every, bring_flap_offset,
                                                 bring_flap_words);
  end
endtask

// waits until the link is active both ways and gives the cycles since the
// first rising edge out of reset, or -1
task automatic bring_wait_active(string what, longint limit, output longint took);
  took = -1;
  while (!(host_active() && rst_n && !viral) && u_timing.cycle - bring_release_cycle <= limit)
    tick();
  if (host_active() && rst_n && !viral) took = u_timing.cycle - bring_release_cycle;
  else
    fail($sformatf(
         "%s: link not active %0d cycles after reset (host %s, viral %b)",
         what,
         limit,
         u_host.state.name(),
         viral
         ));
endtask

// expected lane status of the block, from the lanes that the channel kept
// dark and the lanes that locked since reset
task automatic check_lane_status(logic [7:0] never_locked, logic [7:0] lost, bit short,
                                 string what);
  logic [31:0] data;
  logic [31:0] expected;
  expected = 32'(never_locked) | (32'(lost) << LaneStatusLostShift) | (32'(short) << LaneStatusShort);
  apb_read(RegLaneStatus, data);
  check(data == expected, $sformatf(
        "%s: lane status %h, expected never locked %b, lost %b, short %b",
        what,
        data,
        never_locked,
        lost,
        short
        ));
endtask

task automatic check_irq_status(logic [31:0] mask, logic [31:0] expected, string what);
  logic [31:0] data;
  apb_read(RegIrqStatus, data);
  check((data & mask) == expected, $sformatf(
        "%s: interrupt status %h, expected %h under the mask %h", what, data, expected, mask));
endtask

// Both directions run on the maps the reference model expects, and the
// block's maps agree with the host's.
task automatic check_bring_maps(logic [7:0] dark_rx, logic [7:0] dark_tx, string what);
  logic [31:0] data;
  logic [7:0] receive;
  logic [7:0] transmit;
  receive  = u_model.bring_map(FullMap & ~dark_rx, FullMap);
  transmit = u_model.bring_map(FullMap & ~dark_tx, FullMap);
  apb_read(RegMapStatus, data);
  check(data[15:8] == receive && data[7:0] == transmit, $sformatf(
        "%s: block receives on %b and sends on %b, expected %b and %b",
        what,
        data[15:8],
        data[7:0],
        receive,
        transmit
        ));
  check(data[16+:NUM_LANES] == NUM_LANES'(FullMap & ~dark_rx), $sformatf(
        "%s: lanes locked %b, expected %b", what, data[16+:NUM_LANES], FullMap & ~dark_rx));
  check(u_host.tx_map == receive && u_host.rx_map == transmit, $sformatf(
        "%s: host sends on %b and receives on %b", what, u_host.tx_map, u_host.rx_map));
endtask

// traffic both ways for a while, with slots delivered in each direction
task automatic bring_traffic(string what);
  int delivered_before;
  int received_before;
  full_load();
  delivered_before = u_model.delivered;
  received_before  = u_model.received_host;
  cycles(3000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "%s: only %0d slots delivered to the media side", what, u_model.delivered - delivered_before
        ));
  check(u_model.received_host > received_before + 100, $sformatf(
        "%s: only %0d slots reached the host", what, u_model.received_host - received_before));
endtask

// waits for the receive lanes of a mask to lock at the block
task automatic wait_locked(logic [7:0] lanes, string what);
  logic [31:0] data;
  int reads;
  reads = 0;
  do begin
    cycles(100);
    apb_read(RegMapStatus, data);
    reads++;
  end while ((data[16+:NUM_LANES] & NUM_LANES'(lanes)) != NUM_LANES'(lanes) && reads < 100);
  check((data[16+:NUM_LANES] & NUM_LANES'(lanes)) == NUM_LANES'(lanes), $sformatf(
        "%s: lanes %b not locked, locked %b", what, lanes, data[16+:NUM_LANES]));
endtask

// back to x8 once every dark lane is released and locked again
task automatic bring_release_all(logic [7:0] dark_rx, logic [7:0] dark_tx, string what);
  int waited;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    u_to_module.release_lane(lane);
    u_to_host.release_lane(lane);
  end
  wait_locked(FullMap, what);
  waited = 0;
  while (!u_host.map_locked(FullMap) && waited < 3000) begin
    tick();
    waited++;
  end
  check(u_host.map_locked(FullMap), $sformatf("%s: host lanes not all locked", what));
  check_lane_status('0, '0, 1'b0, $sformatf("%s, lanes released", what));
  if (NUM_LANES == 8 && (dark_rx | dark_tx) != 0) switch_untimed(FullMap);
endtask

// Lanes toward the host are put back in step. Each loses its place, misses
// three markers and relocks in step at the host, which takes up to three x4
// marker periods and two more.
localparam int BackInStepWait = 8000;

task automatic bring_back_in_step(logic [7:0] lanes);
  int waited;
  for (int lane = 0; lane < NUM_LANES; lane++) if (lanes[lane]) u_to_host.slip_lane(lane, 0);
  waited = 0;
  while (!u_host.map_locked(FullMap) && waited < BackInStepWait) begin
    tick();
    waited++;
  end
  check(u_host.map_locked(FullMap), $sformatf(
        "host lanes %b not all locked in step again", lanes));
endtask

// One or more lanes dark from reset in either direction. The link comes up
// on four lanes without them within the bound, with no episode, the lanes
// that never locked reported, and traffic runs. Released, the lanes lock as
// standby lanes and software takes the link back to x8.
task automatic test_bring_dead();
  logic [7:0] dark_rx;
  logic [7:0] dark_tx;
  longint took;
  logic [31:0] recoveries;
  dark_rx = bring_dead_rx | bring_silent_rx;
  dark_tx = bring_dead_tx | bring_slip_tx;
  bring_wait_active("dark lanes from reset", BringActiveBound, took);
  measure("reset_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  check_bring_maps(dark_rx, dark_tx, "after bring-up");
  check_lane_status(dark_rx, '0, 1'b0, "after bring-up");
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, (dark_rx != 0 ? IrqLaneLost : '0)
                   | IrqLinkUp, "after bring-up");
  apb_read(RegCountRecovery, recoveries);
  check(recoveries == 32'((dark_rx != 0) + (dark_tx != 0)), $sformatf(
        "%0d recovery remaps counted, expected %0d", recoveries, (dark_rx != 0) + (dark_tx != 0)));
  check(dark_tx == 0 || u_host.bring_lost == dark_tx, $sformatf(
        "host counted %b lost, the dead lanes toward it are %b", u_host.bring_lost, dark_tx));
  check(bring_slip_tx == 0 || u_host.late_lanes > 0, "host never found a lane late");
  bring_traffic("after bring-up");
  if (bring_slip_tx != 0) bring_back_in_step(bring_slip_tx);
  bring_release_all(dark_rx, dark_tx, "dark lanes");
  bring_traffic("back at x8");
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

// The cold fence is held so that the drain outlasts the lock of every
// receive lane, and one of them dies in the drain.
task automatic test_bring_die_drain();
  localparam int Lane = 4;
  localparam int FenceHold = 3000;
  logic [31:0] data;
  longint took;
  int waited;
  u_media.commit_delay_min = FenceHold;
  u_media.commit_delay_max = FenceHold;
  wait_locked(FullMap, "drain");
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateDrain && u_model.cold_fences == 0, $sformatf(
        "state %0d with %0d cold fences once the lanes locked, expected the drain",
        data[2:0],
        u_model.cold_fences
        ));
  u_to_module.kill_lane(Lane);
  waited = 0;
  while (u_model.cold_fences == 0 && waited < 2 * FenceHold) begin
    tick();
    waited++;
  end
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  bring_wait_active("lane dead in the drain", FenceHold + BringActiveBound, took);
  measure("reset_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check_bring_maps(8'(1 << Lane), '0, "lane dead in the drain");
  check_lane_status('0, '0, 1'b0, "lane dead in the drain");
  check_irq_status(IrqLaneLost | IrqLanesShort, IrqLaneLost, "lane dead in the drain");
  bring_traffic("lane dead in the drain");
  bring_release_all(8'(1 << Lane), '0, "lane dead in the drain");
endtask

// The lane dies after the first marker that the block can have seen on it
// and before its second, so it never locks while the others do.
task automatic test_bring_die_adopt();
  localparam int Lane = 6;
  longint unsigned marker_at;
  bit marker_seen;
  longint took;
  int waited;
  marker_seen = 1'b0;
  marker_at = 0;
  waited = 0;
  while (waited < 2000) begin
    if (marker_seen && u_to_module.word_count[Lane] > marker_at) break;
    if (!marker_seen && u_to_module.next_word(Lane)[63:32] == fer_tb_pkg::MarkerPattern) begin
      marker_seen = 1'b1;
      marker_at = u_to_module.word_count[Lane];
    end
    tick();
    waited++;
  end
  check(marker_seen && u_to_module.word_count[Lane] > marker_at, $sformatf(
        "no marker delivered on lane %0d", Lane));
  u_to_module.kill_lane(Lane);
  bring_wait_active("lane dead after its first marker", BringActiveBound, took);
  measure("reset_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check_bring_maps(8'(1 << Lane), '0, "lane dead after its first marker");
  check_lane_status(8'(1 << Lane), '0, 1'b0, "lane dead after its first marker");
  check_irq_status(IrqLaneLost | IrqLanesShort, IrqLaneLost, "lane dead after its first marker");
  bring_traffic("lane dead after its first marker");
  bring_release_all(8'(1 << Lane), '0, "lane dead after its first marker");
endtask

// Lanes toward the block that trail the others by more than the FIFO from
// reset, alone or beside a dead lane. They lock on their markers but can
// never be read with the others, so they must count as lost and stay out of
// the recovery map. The link comes up within the bound for a dead lane, the
// status names them while the block waits, and once back in step they join
// as standby lanes for the switch back to x8.
task automatic test_bring_slip();
  logic [7:0] slipped;
  logic [7:0] dark;
  logic [7:0] lost_seen;
  logic [7:0] receive;
  logic [31:0] data;
  longint took;
  slipped = bring_slip_rx;
  dark = bring_dead_rx | bring_slip_rx;
  lost_seen = '0;
  check(slipped != 0, "the test needs a slipped lane");
  while (!(host_active() && !viral) && u_timing.cycle - bring_release_cycle <= BringActiveBound)
  begin
    apb_read(RegLaneStatus, data);
    lost_seen |= data[LaneStatusLostShift+:8];
    cycles(40);
  end
  bring_wait_active("slipped lane from reset", BringActiveBound, took);
  measure("reset_to_active_cycles", took);
  if (took < 0) return;
  check((lost_seen & slipped) == slipped, $sformatf(
        "slipped lanes %b not all reported lost in bring-up, lost seen %b", slipped, lost_seen));
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  receive = u_model.bring_map(FullMap & ~dark, FullMap);
  apb_read(RegMapStatus, data);
  check(data[15:8] == receive && data[7:0] == FullMap, $sformatf(
        "block receives on %b and sends on %b, expected %b and %b",
        data[15:8],
        data[7:0],
        receive,
        FullMap
        ));
  check((data[16+:NUM_LANES] & ~NUM_LANES'(slipped)) == NUM_LANES'(FullMap & ~dark), $sformatf(
        "lanes locked %b, expected %b besides the slipped lanes",
        data[16+:NUM_LANES],
        FullMap & ~dark
        ));
  check(u_host.tx_map == receive, $sformatf("host sends on %b", u_host.tx_map));
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqSkewError | IrqLinkUp,
                   IrqLaneLost | IrqSkewError | IrqLinkUp, "after bring-up");
  bring_traffic("slipped lane");

  for (int lane = 0; lane < NUM_LANES; lane++) if (slipped[lane]) u_to_module.slip_lane(lane, 0);
  bring_release_all(dark, '0, "slipped lanes back in step");
  bring_traffic("back at x8");
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

// Lanes toward the block that drop block lock for a few words before every
// marker from reset, so they never hold two good markers in a row. Each must
// count as lost after the lock bound, as a dead lane does, and the link comes
// up without it within the bound. On the 4-lane build the link cannot come up
// while a lane flaps. Lanes given a marker count stop flapping on their own
// and join as standby lanes, the others are released, and software takes the
// link back to x8.
localparam int FlapMinimum = 3;
localparam int FlapSettleWait = 8000;

// the link active within the bound, waiting past it so that a miss still
// gives its figure
task automatic bring_wait_measured(string what, output longint took);
  took = -1;
  while (!(host_active() && rst_n && !viral) && u_timing.cycle - bring_release_cycle
         <= 2 * BringActiveBound)
    tick();
  if (host_active() && rst_n && !viral) took = u_timing.cycle - bring_release_cycle;
  measure("reset_to_active_cycles", took);
  check(took >= 0, $sformatf(
        "%s: link not active %0d cycles after reset (host %s, viral %b)",
        what,
        2 * BringActiveBound,
        u_host.state.name(),
        viral
        ));
  check(took <= BringActiveBound, $sformatf(
        "%s: link active %0d cycles after reset, the limit is %0d", what, took, BringActiveBound));
endtask

task automatic check_flaps(logic [7:0] lanes, string what);
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (lanes[lane])
      check(u_to_module.flaps[lane] >= FlapMinimum, $sformatf(
            "%s: lane %0d dropped its lock only %0d times", what, lane, u_to_module.flaps[lane]));
endtask

// The 4-lane build cannot come up while a lane flaps. The lane counts as
// lost whenever it is out of lock once the lock bound has passed, which is
// nearly always. It is usable for a few cycles at each relock, so fewer than
// four lanes are never usable for the whole bound and SHORT stays clear.
localparam int FlapStatusReads = 8;

task automatic check_flap_narrow(logic [7:0] dark, logic [7:0] never_locked);
  logic [31:0] data;
  logic [7:0] lost_seen;
  bit short_seen;
  cycles(u_host.lock_bound + 2000);
  check(!host_active() && viral, "flapping lane: the link left bring-up");
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateLocking, $sformatf("flapping lane: link state %0d, expected locking",
                                             data[2:0]));
  lost_seen  = '0;
  short_seen = 1'b0;
  repeat (FlapStatusReads) begin
    apb_read(RegLaneStatus, data);
    check(data[7:0] == never_locked, $sformatf(
          "flapping lane: lane status %h, expected never locked %b", data, never_locked));
    lost_seen |= data[LaneStatusLostShift+:8];
    short_seen |= data[LaneStatusShort];
    cycles(50);
  end
  check(lost_seen == dark, $sformatf("flapping lane: lanes %b seen lost, expected %b", lost_seen,
                                     dark));
  check(!short_seen, "flapping lane: SHORT set with a lane that relocks");
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost, "flapping lane");
  apb_check(RegId, IdValue);
endtask

task automatic test_bring_flap();
  logic [7:0] flapping;
  logic [7:0] dark;
  logic [7:0] never_locked;
  logic [31:0] recoveries;
  longint took;
  int waited;
  flapping = bring_flap_rx;
  dark = bring_dead_rx | flapping;
  check(flapping != 0, "the test needs a flapping lane");

  // a lane that drops its lock before every marker never holds two in a row
  never_locked = bring_dead_rx | (bring_flap_every == 1 && bring_flap_offset < 0 ? flapping : '0);

  if ($countones(FullMap & ~dark) < 4) begin
    check_flap_narrow(dark, never_locked);
    check_flaps(flapping, "flapping lane");
    for (int lane = 0; lane < NUM_LANES; lane++) if (flapping[lane]) u_to_module.release_lane(lane);
    bring_release_cycle = u_timing.cycle;
    bring_wait_active("flapping stopped", BringActiveBound, took);
    measure("relock_to_active_cycles", took);
    if (took < 0) return;
    check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
    check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
    check_bring_maps(bring_dead_rx, '0, "flapping stopped");
    check_lane_status(bring_dead_rx, '0, 1'b0, "flapping stopped");
    bring_traffic("flapping stopped");
    return;
  end

  bring_wait_measured("flapping lane from reset", took);
  if (took < 0) return;
  check_flaps(flapping, "at bring-up");
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  check_bring_maps(dark, '0, "flapping lane");
  check_lane_status(never_locked, '0, 1'b0, "flapping lane");
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost | IrqLinkUp,
                   "flapping lane");
  apb_read(RegCountRecovery, recoveries);
  check(recoveries == 1, $sformatf("%0d recovery remaps counted", recoveries));
  bring_traffic("flapping lane");

  if (bring_flap_markers > 0) begin
    waited = 0;
    while ((flapping & ~bring_dead_rx) != 0 && waited < FlapSettleWait) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
        if (flapping[lane] && !u_to_module.flapping[lane]) flapping[lane] = 1'b0;
      tick();
      waited++;
    end
    check(flapping == 0, $sformatf("lanes %b still flapping", flapping));
    wait_locked(bring_flap_rx, "flapping ended");
    check_lane_status(bring_dead_rx, '0, 1'b0, "flapping ended");
    bring_traffic("flapping ended");
  end
  bring_release_all(dark, '0, "flapping lane");
  bring_traffic("back at x8");
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

// RECOVERY_DELAY at zero turns the recovery remap off, so a lane dead from
// reset holds the link in locking with the lane shown as lost. With the
// delay set again the block asks for a map at once, and the link comes up
// with no reset.
task automatic test_bring_no_recovery();
  logic [7:0] dark;
  logic [31:0] data;
  longint took;
  dark = bring_dead_rx;
  check(dark != 0, "the test needs a dead lane");
  apb_write(RegRecoveryDelay, 0);
  cycles(u_host.lock_bound + 2000);
  check(!host_active() && viral, "the link left bring-up with recovery off");
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateLocking, $sformatf("link state %0d, expected locking", data[2:0]));
  check_lane_status(dark, dark, 1'b0, "recovery off");
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost, "recovery off");

  apb_write(RegRecoveryDelay, RecoveryDelayReset);
  bring_release_cycle = u_timing.cycle;
  bring_wait_active("recovery turned on", BringActiveBound, took);
  measure("recovery_on_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check_bring_maps(dark, '0, "recovery turned on");
  bring_traffic("recovery turned on");
  bring_release_all(dark, '0, "recovery turned on");
endtask

// A lane of the active x8 map slips past its FIFO under traffic. It drops
// out, relocks on its markers behind the others and must then count as lost,
// so the recovery delay remaps around it and the link comes back after one
// episode. Back in step, it joins the switch to x8 again.
task automatic test_slip_active();
  localparam int Lane = 4;
  localparam int SlipRecoveryLimit = 10000;
  logic [31:0] recoveries_before;
  logic [31:0] data;
  int episodes_before;
  int delivered_before;
  int waited;
  wait_link_up("slip on an active lane");
  full_load();
  cycles(2000);
  apb_read(RegCountRecovery, recoveries_before);
  apb_write(RegIrqStatus, IrqSkewError);
  episodes_before = u_model.episodes;
  u_to_module.slip_lane(Lane, SlipWords);

  waited = 0;
  while (waited < SlipRecoveryLimit && !(host_active() && rst_n && !viral && !u_host.tx_map[Lane]))
  begin
    tick();
    waited++;
  end
  measure("slip_recovery_cycles", waited);
  check(!u_host.tx_map[Lane] && $countones(u_host.tx_map) == 4, $sformatf(
        "host still sends on %b after lane %0d slipped", u_host.tx_map, Lane));
  wait_link_up("resync after the recovery");
  apb_read(RegMapStatus, data);
  check(data[15:8] == u_host.tx_map && data[7:0] == u_host.rx_map, $sformatf(
        "block maps %h, host sends on %b and receives on %b",
        data[15:0],
        u_host.tx_map,
        u_host.rx_map
        ));
  check_counter(RegCountRecovery, recoveries_before + 1, "recovery");
  check_irq_status(IrqSkewError, IrqSkewError, "slipped active lane");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one slipped lane", u_model.episodes - episodes_before));
  delivered_before = u_model.delivered;
  cycles(3000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "only %0d slots delivered after the link came back", u_model.delivered - delivered_before));

  u_to_module.slip_lane(Lane, 0);
  wait_locked(FullMap, "slipped lane back in step");
  switch_untimed(FullMap);
  bring_traffic("back at x8 after the slip");
endtask

// Fewer than four receive lanes usable. The link stays in bring-up, and the
// lane status and the interrupt say why while the registers keep working.
// Lanes that lock later bring the link up with no reset.
task automatic check_short(logic [7:0] dark, string what);
  logic [31:0] data;
  cycles(u_host.lock_bound + 2000);
  check(!host_active() && viral, $sformatf("%s: the link left bring-up", what));
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateLocking, $sformatf("%s: link state %0d, expected locking", what,
                                             data[2:0]));
  check_lane_status(dark, dark, 1'b1, what);
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost | IrqLanesShort, what);
  check(irq === 1'b0, $sformatf("%s: interrupt pin high with every cause masked", what));
  apb_write(RegIrqEnable, IrqLanesShort);
  cycles(StatusSlack);
  check(irq === 1'b1, $sformatf("%s: interrupt pin low with the short lanes enabled", what));
  apb_write(RegIrqEnable, 0);
  apb_check(RegId, IdValue);
  apb_write(RegRcfgMap, 32'h0000_00A5);
  apb_check(RegRcfgMap, 32'h0000_00A5);
  apb_write(RegRcfgMap, 0);
endtask

task automatic test_bring_short();
  logic [7:0] dark;
  longint took;
  logic [31:0] data;
  dark = bring_dead_rx | bring_silent_rx;
  check($countones(FullMap & ~dark) < 4, "the test needs fewer than four good lanes");
  check_short(dark, "too few lanes");

  // relock of one lane, or of the only one on the 4-lane build
  for (int lane = 0; lane < NUM_LANES; lane++)
  if (dark[lane] && $countones(FullMap & ~dark) < 4) begin
    u_to_module.release_lane(lane);
    dark[lane] = 1'b0;
  end
  bring_release_cycle = u_timing.cycle;
  bring_wait_active("lanes relocked", BringActiveBound, took);
  measure("relock_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  apb_read(RegMapStatus, data);
  check(data[15:8] == u_model.bring_map(FullMap & ~dark, FullMap), $sformatf(
        "block receives on %b with lanes %b usable", data[15:8], FullMap & ~dark));
  apb_read(RegLaneStatus, data);
  check(!data[LaneStatusShort], "short lanes still reported with four lanes locked");
  bring_traffic("lanes relocked");
  bring_release_all(dark, '0, "too few lanes");
endtask

// Fewer than four lanes toward the host. The block cannot see them, adopts
// the host's map, and waits in sync, where its resync time-out reports the
// wait. A lane that locks later lets the host ask for a map of four, which
// the block answers, and the link comes up with no reset.
task automatic test_bring_short_tx();
  localparam int ResyncWait = 4000;
  logic [7:0] dark;
  logic [31:0] data;
  longint took;
  dark = bring_dead_tx;
  check($countones(FullMap & ~dark) < 4, "the test needs fewer than four good lanes");
  apb_write(RegResyncTimeout, ResyncWait);
  cycles(u_host.lock_bound + ResyncWait + 2000);
  check(!host_active() && viral, "the link left bring-up");
  check(u_host.state == fer_tb_pkg::LINK_LOCKING, $sformatf(
        "host in %s with three lanes locked", u_host.state.name()));
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateSync, $sformatf("block in state %0d, expected sync", data[2:0]));
  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == CauseResyncTimeout, $sformatf(
        "cause log %h, expected the resync time-out", data));
  check_irq_status(IrqResyncTimeout | IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqResyncTimeout,
                   "too few lanes toward the host");
  check_lane_status('0, '0, 1'b0, "too few lanes toward the host");
  apb_check(RegId, IdValue);

  for (int lane = 0; lane < NUM_LANES; lane++)
  if (dark[lane] && $countones(FullMap & ~dark) < 4) begin
    u_to_host.release_lane(lane);
    dark[lane] = 1'b0;
  end
  bring_release_cycle = u_timing.cycle;
  bring_wait_active("lane toward the host relocked", BringActiveBound, took);
  measure("relock_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.cold_fences == 1, $sformatf("%0d cold fences", u_model.cold_fences));
  check(u_model.episodes == 0, $sformatf("%0d episodes in bring-up", u_model.episodes));
  check_bring_maps('0, dark, "lane toward the host relocked");
  bring_traffic("lane toward the host relocked");
  bring_release_all('0, dark, "too few lanes toward the host");
endtask

// software switch request with its map
task automatic software_switch(logic [7:0] map);
  apb_write(RegRcfgMap, 32'(map));
  apb_write(RegCommand, CommandRcfg);
endtask

// the dropped-switch flag a few cycles after the last request
task automatic check_dropped(bit expected, string what);
  logic [31:0] data;
  cycles(StatusSlack);
  apb_read(RegEventStatus, data);
  check(data == 32'(expected), $sformatf(
        "%s: event status %h, expected SWITCH_DROPPED %b", what, data, expected));
endtask

// waits for a switch started by other means to finish at both ends
task automatic wait_switch_done(logic [7:0] target, string what);
  logic [31:0] data;
  int waited;
  waited = 0;
  do begin
    cycles(50);
    apb_read(RegLinkStatus, data);
    waited += 50;
  end while ((data[StatusSwitch] || u_host.tx_map != target || u_host.rx_map != target)
             && waited < 5000);
  check(!data[StatusSwitch] && u_host.tx_map == target && u_host.rx_map == target, $sformatf(
        "%s: switch to %b not done (host sends on %b, receives on %b)",
        what,
        target,
        u_host.tx_map,
        u_host.rx_map
        ));
endtask

// SWITCH_DROPPED is set by a software request for a usable map other than
// the ones in use, on an active link, that meets a switch in progress, and
// by no other request. It stays set until a write of 1.
task automatic test_switch_dropped();
  localparam int FenceHold = 1500;
  logic [31:0] data;
  longint took;
  int waited;
  wait_link_up("dropped switch");
  full_load();
  cycles(1000);
  apb_check(RegEventStatus, 0);

  // refused for the map or the link state
  software_switch(FullMap);
  check_dropped(1'b0, "request for the maps in use");
  software_switch(8'h07);
  check_dropped(1'b0, "request for three lanes");
  u_media.commit_delay_min = FenceHold;
  u_media.commit_delay_max = FenceHold;
  apb_write(RegCommand, CommandContain);
  waited = 0;
  while (!viral && waited < 100) begin
    tick();
    waited++;
  end
  check(viral, "no containment after the software request");
  software_switch(8'h0F);
  check_dropped(1'b0, "request in containment");
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  wait_link_up("after containment");
  check(u_model.episodes == 1, $sformatf("%0d episodes", u_model.episodes));
  check(u_host.tx_map == FullMap && u_host.rx_map == FullMap, "a request in containment was taken");

  // a request that starts a switch sets nothing, a second one while the
  // first waits for its grant is dropped
  software_switch(8'h0F);
  check_dropped(1'b0, "request that starts a switch");
  software_switch(8'hF0);
  check_dropped(1'b1, "request while the block's own request waits");
  wait_switch_done(8'h0F, "block's own request");
  apb_write(RegEventStatus, 0);
  apb_check(RegEventStatus, EventSwitchDropped);
  apb_write(RegEventStatus, EventSwitchDropped);
  apb_check(RegEventStatus, 0);

  // a request in the window after the block's transmitter switched for the
  // host's request, and before its receive map followed
  u_host.switch_margin = WindowHostMargin;
  fork
    switch_link(FullMap, SwitchByHost, took);
    begin
      wait_switch_window(FullMap, 8'h0F, "dropped switch");
      apb_check(RegEventStatus, 0);
      software_switch(8'hF0);
      check_dropped(1'b1, "request in the switch window");
    end
  join
  u_host.switch_margin = 8;
  check(took >= 0, "the switch in progress did not finish");

  // sticky until a write of 1, and no later switch from the dropped request
  cycles(1000);
  apb_check(RegEventStatus, EventSwitchDropped);
  apb_check(RegMapStatus, {16'h0, FullMap, FullMap}, 32'h0000_FFFF);
  apb_write(RegEventStatus, EventSwitchDropped);
  apb_check(RegEventStatus, 0);
  switch_untimed(8'h0F);
  switch_untimed(FullMap);
  check_dropped(1'b0, "requests after the clear");
  check(u_model.episodes == 1, $sformatf("%0d episodes", u_model.episodes));
endtask

// Two bad markers in a row toward the block on a lane of the host's new map:
// the one before the host's switch marker and the switch marker itself. The
// block adopts the map within the specification's bound of the switch
// marker's arrival on the last lane, and the link comes back.
localparam int MarkerPairBound = 1110;
localparam int MarkerPairHostMargin = 72;
localparam int MarkerPairRecoveryDelay = 2000;

// index of the lane word of the marker before the host flit with this
// sequence, from the host's last flit started, with the map of that flit
function automatic longint marker_word_before(seq_t seq);
  fer_tb_pkg::sent_flit_t started;
  int words;
  longint to_next;
  longint periods;
  started = u_host.tx_started;
  words = fer_tb_pkg::FlitBytes / (8 * $countones(started.map));
  to_next = longint'(fer_tb_pkg::FlitsPerMarker - started.position);
  periods = longint'(seq_t'(seq - started.seq - seq_t'(to_next))) / fer_tb_pkg::FlitsPerMarker;
  return longint'(started.first_word) + to_next * words
      + periods * (1 + fer_tb_pkg::FlitsPerMarker * words);
endfunction

task automatic marker_pair_round(logic [7:0] from, logic [7:0] target, int lane);
  string what;
  longint switch_marker;
  longint arrival;
  longint adopted;
  logic [31:0] data;
  int waited;
  what = $sformatf("%b to %b, lane %0d", from, target, lane);
  if (u_host.tx_map != from) switch_untimed(from);
  u_host.request_switch(target);
  wait_host_granted(what);
  check(seq_distance_ok(u_host.tx_seq, u_host.switch_seq, fer_tb_pkg::FlitsPerMarker), $sformatf(
        "%s: the host switches at %0d, less than a marker period after %0d",
        what,
        u_host.switch_seq,
        u_host.tx_seq
        ));
  switch_marker = marker_word_before(u_host.switch_seq);
  check(switch_marker - (1 + fer_tb_pkg::FlitsPerMarker * fer_tb_pkg::FlitBytes / (8 * $countones(
        from))) > longint'(u_to_module.word_count[lane]) + 2, $sformatf(
        "%s: the marker before the switch is already on its way", what));
  u_to_module.inject_burst(lane, 64 * (switch_marker - 1 - fer_tb_pkg::FlitsPerMarker
                                       * fer_tb_pkg::FlitBytes / (8 * $countones(from))) + 40, 1);
  u_to_module.inject_burst(lane, 64 * switch_marker + 40, 1);

  // the switch marker on the last lane, then the adoption
  waited = 0;
  arrival = -1;
  while (arrival < 0 && waited < 20000) begin
    tick();
    waited++;
    arrival = 0;
    for (int other = 0; other < NUM_LANES && arrival >= 0; other++) begin
      longint seen;
      seen = u_timing.rx_word_cycle(other, switch_marker);
      if (seen < 0) arrival = -1;
      else if (seen > arrival) arrival = seen;
    end
  end
  check(arrival >= 0, $sformatf("%s: the switch marker never arrived", what));
  if (arrival < 0) return;
  check(u_to_module.bursts_applied[lane] >= 2, $sformatf(
        "%s: %0d bursts applied on lane %0d", what, u_to_module.bursts_applied[lane], lane));
  check_marker_word((lane + 1) % NUM_LANES, switch_marker, target, what);
  check_marker_word((lane + 1) % NUM_LANES, switch_marker - 1 - fer_tb_pkg::FlitsPerMarker
                    * fer_tb_pkg::FlitBytes / (8 * $countones(from)), from, what);
  adopted = -1;
  while (adopted < 0 && u_timing.cycle - arrival < 3 * MarkerPairBound) begin
    longint read_cycle;
    read_cycle = u_timing.cycle;
    apb_read(RegMapStatus, data);
    if (data[15:8] == target) adopted = read_cycle;
  end
  check(adopted >= 0, $sformatf("%s: the block never received on the new map", what));
  if (adopted < 0) return;
  measure("marker_pair_adoption_cycles", adopted - arrival);
  check(adopted - arrival <= MarkerPairBound, $sformatf(
        "%s: new map adopted %0d cycles after the switch marker arrived, the bound is %0d",
        what,
        adopted - arrival,
        MarkerPairBound
        ));
  wait_switch_done(target, what);
  wait_link_up(what);
  cycles(2000);
endtask

// the word at this index on a lane is a good marker carrying the map
function automatic void check_marker_word(int lane, longint index, logic [7:0] map, string what);
  longint offset;
  fer_tb_pkg::marker_t marker;
  offset = index - u_timing.rx_history[lane][0].index;
  if (offset < 0 || offset >= u_timing.rx_history[lane].size()) begin
    fail($sformatf("%s: word %0d of lane %0d is not in the history", what, index, lane));
    return;
  end
  marker = fer_tb_pkg::marker_t'(u_timing.rx_history[lane][offset].word);
  check(fer_tb_pkg::is_marker(marker) && marker.lane_map == map, $sformatf(
        "%s: word %0d of lane %0d is %h, expected a marker of map %b",
        what,
        index,
        lane,
        u_timing.rx_history[lane][offset].word,
        map
        ));
endfunction

function automatic bit seq_distance_ok(seq_t from, seq_t to, int least);
  return int'(seq_t'(to - from)) >= least && int'(seq_t'(to - from)) < SeqSpace / 2;
endfunction

task automatic test_marker_pair();
  int episodes_before;
  wait_link_up("marker pair");
  apb_write(RegRecoveryDelay, MarkerPairRecoveryDelay);
  u_host.switch_margin = MarkerPairHostMargin;
  full_load();
  cycles(1000);
  episodes_before = u_model.episodes;
  marker_pair_round(FullMap, 8'h0F, 2);
  marker_pair_round(8'h0F, 8'hF0, 5);
  marker_pair_round(8'hF0, FullMap, 1);
  u_host.switch_margin = 8;
  measure("marker_pair_episodes", u_model.episodes - episodes_before);
  cycles(2000);
endtask

// Every other reset of the random mix keeps a receive lane of the host's map
// dead until the link is up again, and every fourth, between those, lets one
// drop its block lock for 3 words after every second marker. The lane is
// picked without a draw, so that the random streams of the seeds do not move.
localparam int MixFlapEvery = 2;
localparam int MixFlapOffset = 1;
localparam int MixFlapWords = 3;

task automatic mix_dead_lane_begin(output int lane);
  bit flap;
  lane = -1;
  if (NUM_LANES < 8 || mix_resets % 4 == 0) return;
  flap = mix_resets % 2 == 0;
  lane = physical_lane(u_host.tx_map, mix_resets / 2 % $countones(u_host.tx_map));
  if (flap) u_to_module.flap_lane(lane, 0, MixFlapEvery, MixFlapOffset, MixFlapWords);
  else u_to_module.kill_lane(lane);
  mix_disturb(u_timing.cycle + BringActiveBound);
  $display("mix: cycle %0d, lane %0d %s from this reset, host sends on %b", u_timing.cycle, lane,
           flap ? "flapping" : "dead", u_host.tx_map);
endtask

// The lane stays dark until the link is up, so a bring-up that hangs on it
// is caught by the mix's bound on the host being down.
task automatic mix_dead_lane_end(int lane);
  if (lane < 0) return;
  while (!(host_active() && rst_n && !viral)) tick();
  $display("mix: cycle %0d, link up with lane %0d dark, host sends on %b", u_timing.cycle, lane,
           u_host.tx_map);
  u_to_module.release_lane(lane);
  mix_disturb(u_timing.cycle + MixLaneFaultReach);
endtask

// Reset of the block alone while the host sends on an x4 map, or on the map
// given by +host_map, with a lane of that map dead toward the block from the
// reset. The host keeps its map, so the block locks on its markers, counts
// the lane lost after the lock bound and asks the host for a map without it.
// The reset ends at the data word of the host's marker period given by
// +reset_phase.
localparam logic [7:0] BlockResetHostMap = 8'h0F;
localparam int BlockResetDeadLane = 2;
localparam int BlockResetWait = 2 * BringActiveBound;

// data words the host has sent since its last marker, from its last flit
// started
function automatic int host_marker_phase();
  fer_tb_pkg::sent_flit_t started;
  int words;
  int period;
  longint marker;
  started = u_host.tx_started;
  words   = fer_tb_pkg::FlitBytes / (8 * $countones(started.map));
  period  = 1 + fer_tb_pkg::FlitsPerMarker * words;
  marker  = longint'(started.first_word) - longint'(started.position * words) - 1;
  return int'((longint'(u_host.tx_words_taken) - marker - 1) % period);
endfunction

task automatic test_bring_block_reset();
  logic [7:0] dark;
  logic [7:0] host_map;
  string what;
  int phase;
  int period;
  int cold_before;
  longint took;
  logic [31:0] recoveries;
  dark = 8'(1 << BlockResetDeadLane);
  if ($value$plusargs("host_map=%h", host_map)) host_map &= FullMap;
  else host_map = BlockResetHostMap;
  what = $sformatf("block reset with the host on %b", host_map);
  period = 1 + fer_tb_pkg::FlitsPerMarker * fer_tb_pkg::FlitBytes / (8 * $countones(host_map));
  if (!$value$plusargs("reset_phase=%d", phase)) phase = -1;
  if (phase < 0 || phase >= period - 1) begin
    fail($sformatf("+reset_phase=%0d is not a data word of the host's marker period", phase));
    return;
  end
  wait_link_up(what);
  full_load();
  cycles(1000);
  if (host_map != FullMap) switch_untimed(host_map);
  cycles(1000);

  // The block's reset darkens every lane toward the host. A recovery request
  // of the host's own would switch the block's transmitter to x4 as well,
  // which is not the case measured here.
  u_host.recovery_delay = 0;
  cold_before = u_model.cold_fences;
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  rst_n <= 1'b0;
  u_to_module.kill_lane(BlockResetDeadLane);
  cycles(4);
  while (host_marker_phase() != phase) tick();
  check(u_host.tx_map == host_map, $sformatf(
        "host sends on %b at the block's reset", u_host.tx_map));
  rst_n <= 1'b1;
  bring_release_cycle = u_timing.cycle;
  measure("host_marker_phase_words", phase);

  // measured past the bound, so that a miss still gives its figure
  took = -1;
  while (!(host_active() && !viral) && u_timing.cycle - bring_release_cycle <= BlockResetWait)
    tick();
  if (host_active() && !viral) took = u_timing.cycle - bring_release_cycle;
  measure("reset_to_active_cycles", took);
  check(took >= 0, $sformatf(
        "link not active %0d cycles after the block's reset (host %s)",
        BlockResetWait,
        u_host.state.name()
        ));
  if (took < 0) return;
  check(took <= BringActiveBound, $sformatf(
        "link active %0d cycles after the block's reset at host marker phase %0d, the limit is %0d",
        took,
        phase,
        BringActiveBound
        ));
  check(u_model.cold_fences == cold_before + 1, $sformatf(
        "%0d cold fences at the block's reset", u_model.cold_fences - cold_before));
  check_bring_maps(dark, '0, what);
  check_lane_status(dark, '0, 1'b0, what);
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost | IrqLinkUp,
                   what);
  apb_read(RegCountRecovery, recoveries);
  check(recoveries == 1, $sformatf("%0d recovery remaps counted since the reset", recoveries));
  bring_traffic(what);
  bring_release_all(dark, '0, what);
  bring_traffic({what, ", back at x8"});
endtask
