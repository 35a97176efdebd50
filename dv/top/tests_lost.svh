// lanes lost in sync, on an announced map and toward the host

// Five receive lanes of the active x8 map die under traffic. The link goes
// through containment to sync and waits there, because no map of four
// locked lanes exists. SHORT is set once the lock bound has passed, and a
// lane that locks again brings the link back on four lanes with no reset.
task automatic test_sync_short();
  localparam logic [7:0] Dead = 8'h76;
  logic [7:0] dark;
  logic [31:0] data;
  longint took;
  int episodes_before;
  wait_link_up("lanes lost while active");
  full_load();
  cycles(2000);
  apb_write(RegIrqStatus, IrqLaneLost | IrqLanesShort | IrqLinkUp);
  episodes_before = u_model.episodes;
  dark = Dead & FullMap;
  for (int lane = 0; lane < NUM_LANES; lane++) if (dark[lane]) u_to_module.kill_lane(lane);

  cycles(u_host.lock_bound + 2000);
  check(!host_active() && viral, "the link came back with three lanes");
  apb_read(RegLinkStatus, data);
  check(data[2:0] == StateSync, $sformatf("link state %0d, expected sync", data[2:0]));
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for the lost lanes", u_model.episodes - episodes_before));
  check_lane_status('0, dark, 1'b1, "three lanes left in sync");
  check_irq_status(IrqLaneLost | IrqLanesShort | IrqLinkUp, IrqLaneLost | IrqLanesShort,
                   "three lanes left in sync");
  apb_check(RegId, IdValue);

  // one lane back gives four
  for (int lane = 0; lane < NUM_LANES; lane++)
  if (dark[lane] && $countones(FullMap & ~dark) < 4) begin
    u_to_module.release_lane(lane);
    dark[lane] = 1'b0;
  end
  bring_release_cycle = u_timing.cycle;
  bring_wait_active("lane relocked in sync", BringActiveBound, took);
  measure("relock_to_active_cycles", took);
  if (took < 0) return;
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for the lost lanes", u_model.episodes - episodes_before));
  apb_read(RegMapStatus, data);
  check(data[15:8] == u_model.bring_map(FullMap & ~dark, FullMap), $sformatf(
        "block receives on %b with lanes %b usable", data[15:8], FullMap & ~dark));
  check(u_host.tx_map == data[15:8], $sformatf("host sends on %b", u_host.tx_map));
  apb_read(RegLaneStatus, data);
  check(!data[LaneStatusShort], "SHORT still set with four lanes locked");
  bring_traffic("lane relocked in sync");
  bring_release_all(dark, '0, "lanes lost while active");
  bring_traffic("back at x8");
endtask

// On an x4 link a standby lane falls silent a few words before the host's
// marker that announces x8. From that marker on the active lanes name it,
// so once the recovery delay has passed LOST names it while the block still
// receives on the x4 map, until the recovery remap leaves it out.
localparam int SilenceLead = 4;
localparam int LostWatch = 4000;

task automatic test_lost_announced();
  localparam int StandbyLane = 5;
  localparam logic [7:0] NarrowMap = 8'h0F;
  logic [31:0] recoveries_before;
  logic [31:0] switches_before;
  logic [31:0] lanes;
  logic [31:0] map_before;
  logic [31:0] map_after;
  longint switch_marker;
  longint silent_cycle;
  longint lost_cycle;
  int episodes_before;
  wait_link_up("lost lane of an announced map");
  full_load();
  cycles(2000);
  switch_untimed(NarrowMap);
  apb_write(RegCauseLog, 32'h1);
  apb_read(RegCountSwitches, switches_before);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;

  // the switch marker lies ahead once the switch sequence is known
  u_host.switch_margin = MarkerPairHostMargin;
  u_host.request_switch(FullMap);
  wait_host_granted("x4 to x8");
  switch_marker = marker_word_before(u_host.switch_seq);
  check(switch_marker > longint'(u_to_module.word_count[StandbyLane]) + SilenceLead, $sformatf(
        "the marker before the host's switch, word %0d, is already on its way", switch_marker));
  while (longint'(u_to_module.word_count[StandbyLane]) + SilenceLead < switch_marker) tick();
  u_to_module.stop_valid(StandbyLane);
  silent_cycle = u_timing.cycle;

  // LOST read between two reads of the x4 map
  lost_cycle = -1;
  while (lost_cycle < 0 && u_timing.cycle - silent_cycle < LostWatch) begin
    longint read_cycle;
    apb_read(RegMapStatus, map_before);
    read_cycle = u_timing.cycle;
    apb_read(RegLaneStatus, lanes);
    apb_read(RegMapStatus, map_after);
    if (map_before[15:8] != NarrowMap || map_after[15:8] != NarrowMap) break;
    if (lanes[LaneStatusLostShift+:8] != 0) begin
      lost_cycle = read_cycle;
      check(lanes[LaneStatusLostShift+:8] == 8'(1 << StandbyLane), $sformatf(
            "lane status %h, expected lane %0d lost alone", lanes, StandbyLane));
    end
  end
  check(lost_cycle >= 0, $sformatf(
        "LOST never named lane %0d while the block received on %b", StandbyLane, NarrowMap));
  if (lost_cycle >= 0) begin
    measure("silence_to_lost_cycles", lost_cycle - silent_cycle);
    check(lost_cycle - silent_cycle > RecoveryDelayReset, $sformatf(
          "lane %0d counted lost %0d cycles after it fell silent, before the recovery delay of %0d",
          StandbyLane,
          lost_cycle - silent_cycle,
          RecoveryDelayReset
          ));
  end

  check_recovered_switch(StandbyLane, recoveries_before, switches_before, episodes_before,
                         "x4 to x8");
  check_lane_status('0, '0, 1'b0, "after the recovery");
  u_host.switch_margin = 8;
  u_to_module.release_lane(StandbyLane);
  wait_lane_relock(StandbyLane, "announced map");
  switch_untimed(FullMap);
  bring_traffic("back at x8");
endtask

// A lane toward the host that trails the others by more than the host's
// deskew FIFO, under traffic. The host relocks it behind the others, counts
// it as not locked and, after its recovery delay, asks for four lanes
// without it, which the block answers. Back in step, the lane joins the
// switch to x8 again.
task automatic test_slip_active_tx();
  localparam int Lane = 5;
  localparam int SlipRecoveryLimit = 10000;
  localparam int RelockWait = 8000;
  logic [31:0] recoveries_before;
  logic [31:0] data;
  int unsigned late_before;
  int episodes_before;
  int delivered_before;
  int received_before;
  int waited;
  wait_link_up("slip toward the host");
  u_host.recovery_delay = HostRecoveryDelay;
  full_load();
  cycles(2000);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  late_before = u_host.late_lanes;
  u_to_host.slip_lane(Lane, SlipWords);

  waited = 0;
  while (waited < SlipRecoveryLimit && !(host_active() && rst_n && !viral && !u_host.rx_map[Lane]))
  begin
    tick();
    waited++;
  end
  measure("slip_recovery_cycles", waited);
  check(u_host.late_lanes > late_before, $sformatf("host never found lane %0d late", Lane));
  check(!u_host.rx_map[Lane] && $countones(u_host.rx_map) == 4, $sformatf(
        "host still receives on %b after lane %0d slipped", u_host.rx_map, Lane));
  wait_link_up("resync after the recovery");
  apb_read(RegMapStatus, data);
  check(data[15:8] == u_host.tx_map && data[7:0] == u_host.rx_map, $sformatf(
        "block maps %h, host sends on %b and receives on %b",
        data[15:0],
        u_host.tx_map,
        u_host.rx_map
        ));
  check(data[7:0] == u_model.bring_map(FullMap & ~8'(1 << Lane), FullMap), $sformatf(
        "block sends on %b", data[7:0]));
  check_counter(RegCountRecovery, recoveries_before + 1, "recovery");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one slipped lane", u_model.episodes - episodes_before));
  delivered_before = u_model.delivered;
  received_before  = u_model.received_host;
  cycles(3000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "only %0d slots delivered after the link came back", u_model.delivered - delivered_before));
  check(u_model.received_host > received_before + 100, $sformatf(
        "only %0d slots reached the host after the link came back",
        u_model.received_host - received_before
        ));

  u_to_host.slip_lane(Lane, 0);
  waited = 0;
  while (!u_host.lane_usable(Lane) && waited < RelockWait) begin
    tick();
    waited++;
  end
  check(u_host.lane_usable(Lane), $sformatf("host lane %0d not locked in step again", Lane));
  switch_untimed(FullMap);
  bring_traffic("back at x8 after the slip");
endtask

// An active lane of the x8 map toward the block starts to flap under full
// load. The first drop starts containment, and a lane that relocks and loses
// its lock again before it is read must count as lost within the recovery
// delay (+recovery_delay, 512 unless given) and one marker period of its
// first loss, so that the link comes back on four lanes without it.
localparam int MarkerPeriodX8 = 275;
localparam int FlapActiveWait = 10000;
localparam int MapReads = 200;

task automatic test_flap_active();
  localparam int Lane = 6;
  logic [31:0] recoveries_before;
  logic [31:0] data;
  longint first_loss;
  longint lost_read;
  int episodes_before;
  int delivered_before;
  int flap_every;
  int flap_offset;
  int flap_words;
  int delay;
  int reads;
  wait_link_up("flapping active lane");
  if (!$value$plusargs("recovery_delay=%d", delay)) delay = RecoveryDelayReset;
  apb_write(RegRecoveryDelay, delay);
  full_load();
  cycles(2000);
  apb_write(RegCauseLog, 32'h1);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  if (!$value$plusargs("flap_every=%d", flap_every)) flap_every = 1;
  if (!$value$plusargs("flap_offset=%d", flap_offset)) flap_offset = -8;
  if (!$value$plusargs("flap_words=%d", flap_words)) flap_words = 4;
  u_to_module.flap_lane(Lane, 0, flap_every, flap_offset, flap_words);

  // first drop, then LOST read as soon as it shows
  while (u_to_module.flaps[Lane] == 0) tick();
  first_loss = u_timing.cycle;
  lost_read  = -1;
  while (lost_read < 0 && u_timing.cycle - first_loss < FlapActiveWait) begin
    longint read_cycle;
    read_cycle = u_timing.cycle;
    apb_read(RegLaneStatus, data);
    if (data[LaneStatusLostShift+Lane]) lost_read = read_cycle;
  end
  check(lost_read >= 0, $sformatf("lane %0d never counted lost", Lane));
  if (lost_read < 0) return;
  measure("first_loss_to_lost_cycles", lost_read - first_loss);
  check(lost_read - first_loss <= delay + MarkerPeriodX8 + StatusSlack, $sformatf(
        "lane %0d counted lost %0d cycles after its first loss, the bound is the delay of %0d and one marker period",
        Lane,
        lost_read - first_loss,
        delay
        ));

  while (!(host_active() && rst_n && !viral && !u_host.tx_map[Lane])
         && u_timing.cycle - first_loss < FlapActiveWait)
    tick();
  check(host_active() && !viral && !u_host.tx_map[Lane], $sformatf(
        "link not back without lane %0d %0d cycles after its first loss", Lane, FlapActiveWait));
  measure("first_loss_to_active_cycles", u_timing.cycle - first_loss);

  // A lane that relocks for a whole period lets the link come back on x8,
  // and the host's answer then reaches the block a marker later.
  reads = 0;
  do begin
    apb_read(RegMapStatus, data);
    reads++;
  end while (data[15:8] != u_host.tx_map && reads < MapReads);
  check(data[15:8] == u_host.tx_map && $countones(data[15:8]) == 4, $sformatf(
        "block receives on %b, host sends on %b", data[15:8], u_host.tx_map));
  check(data[15:8] == u_model.bring_map(FullMap & ~8'(1 << Lane), FullMap), $sformatf(
        "block receives on %b", data[15:8]));
  check_counter(RegCountRecovery, recoveries_before + 1, "recovery");
  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == CauseLockLoss, $sformatf(
        "cause log %h, expected the loss of lock as the first cause", data));
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one flapping lane", u_model.episodes - episodes_before));
  delivered_before = u_model.delivered;
  cycles(3000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "only %0d slots delivered after the link came back", u_model.delivered - delivered_before));

  u_to_module.release_lane(Lane);
  wait_locked(FullMap, "flapping stopped");
  switch_untimed(FullMap);
  bring_traffic("back at x8 after the flapping");
endtask
