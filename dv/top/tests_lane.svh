// receive lanes whose valid stops, the busy window after a switch, and order
// across a long stall

// The silence limit: a locked lane with valid low in cycles t to t+15 is out
// of lock from t+16. The check reads the lock a few cycles later, because
// the channel's output register and the register read come in between.
localparam int ValidLossCycles = 16;
localparam int ValidLossSlack = 4;

// waits at a falling edge until the host is about to build the flit with
// this sequence
task automatic wait_host_seq(seq_t seq, string what);
  int waited;
  waited = 0;
  while (u_host.tx_seq != seq && waited < 40_000) begin
    tick();
    waited++;
  end
  check(u_host.tx_seq == seq, $sformatf("%s: the host never reached sequence %0d", what, seq));
endtask

// the first host flit with this sequence sent from the given index on,
// which must carry the write alone
task automatic check_single_slot_flit(int from, seq_t seq, logic [SlotDataBits-1:0] data);
  for (int i = from; i < u_host.sent_flit_q.size(); i++) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.sent_flit_q[i].flit);
    if (fields.seq != seq) continue;
    check(fields.kind == FlitPayload && fields.slot_valid == 3'b001
            && flit_slot(u_host.sent_flit_q[i].flit, 0).data == data, $sformatf(
          "host flit %0d does not carry the write alone (type %0d, slots %b)",
          seq,
          fields.kind,
          fields.slot_valid
          ));
    return;
  end
  fail($sformatf("host flit %0d was not sent", seq));
endtask

// A write of clean flit 100 waits at the head of the request stream while the
// media side holds ready low, the host sends only NOP flits up to a second
// write in flit 2200, and ready rises. The writes leave in order, 2100
// sequences apart, which is legal traffic.
task automatic test_order_long_stall();
  localparam seq_t FirstSeq = 100;
  localparam seq_t SecondSeq = 2200;
  logic [SlotDataBits-1:0] first_data;
  logic [SlotDataBits-1:0] second_data;
  int delivered_before;
  int writes_before;
  int first_index;
  int second_index;
  int waited;
  wait_link_up("long stall");
  u_media.set_request_pace(PaceNever);
  u_media.set_response_pace(PaceAlways);
  cycles(20);
  delivered_before = u_model.delivered;
  writes_before = u_media.writes.size();

  first_data = random_slot_data();
  second_data = random_slot_data();
  wait_host_seq(FirstSeq, "first write");
  first_index = u_host.sent_flit_q.size();
  host_send(ClassRequest, first_data);
  wait_host_seq(FirstSeq + 1, "first write sent");
  wait_host_seq(SecondSeq, "second write");
  check(media_req_valid && media_req_seq == FirstSeq, $sformatf(
        "request stream offers %b with sequence %0d, expected the write of flit %0d",
        media_req_valid,
        media_req_seq,
        FirstSeq
        ));
  second_index = u_host.sent_flit_q.size();
  host_send(ClassRequest, second_data);
  wait_host_seq(SecondSeq + 1, "second write sent");

  // the second write reaches the buffer behind the first
  cycles(200);
  check_single_slot_flit(first_index, FirstSeq, first_data);
  check_single_slot_flit(second_index, SecondSeq, second_data);
  check(u_model.delivered == delivered_before, "a slot was delivered while ready was low");
  check(u_model.pending_requests() == 2, $sformatf(
        "%0d slots expected at the request stream, the model expects the two writes",
        u_model.pending_requests()
        ));
  u_media.set_request_pace(PaceAlways);
  waited = 0;
  while (u_model.delivered < delivered_before + 2 && waited < 1000) begin
    tick();
    waited++;
  end
  check(u_media.writes.size() == writes_before + 2, $sformatf(
        "%0d of 2 writes delivered after ready rose", u_media.writes.size() - writes_before));
  if (u_media.writes.size() == writes_before + 2)
    check(
        u_media.writes[writes_before].slot.seq == FirstSeq
          && u_media.writes[writes_before+1].slot.seq == SecondSeq,
        $sformatf(
        "writes delivered with sequences %0d and %0d, expected %0d and %0d",
        u_media.writes[writes_before].slot.seq,
        u_media.writes[writes_before+1].slot.seq,
        FirstSeq,
        SecondSeq
        ));
  check(u_model.episodes == 0, $sformatf("%0d episodes on legal traffic", u_model.episodes));
  cycles(500);
endtask

// The media side holds a fence while the host sends more than a sequence
// space of viral and control flits, so the last clean sequence recurs in
// flits sent after it before the fence is accepted.
task automatic test_fence_long_wait();
  localparam int FenceWait = 20_000;
  int episodes_before;
  int sent_before;
  int fences_before;
  wait_link_up("long fence wait");
  full_load();
  cycles(2000);
  drain_both_ways();
  episodes_before = u_model.episodes;
  fences_before = u_model.fences;
  u_media.commit_delay_min = FenceWait;
  u_media.commit_delay_max = FenceWait;
  u_media.originate = 1'b1;
  u_host.inject_bad_crc_next();
  while (!viral) tick();
  sent_before = sent_seen;
  while (u_model.fences == fences_before && sent_seen - sent_before < 2 * SeqSpace) tick();
  check(sent_seen - sent_before > SeqSpace, $sformatf(
        "the fence was accepted after %0d host flits, the test needs more than %0d",
        sent_seen - sent_before,
        SeqSpace
        ));
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  wait_link_up("resync after a long fence");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one bad flit", u_model.episodes - episodes_before));
  check(u_model.fences == fences_before + 1, $sformatf(
        "%0d fences for one bad flit", u_model.fences - fences_before));
  full_load();
  cycles(3000);
endtask

// Stops a lane's valid just before it would deliver a marker, so the reader
// waits at the period boundary, where the stall rule drops no lane and only
// the silence limit can.
task automatic stop_valid_at_marker(int lane);
  int waited;
  waited = 0;
  while (u_to_module.next_word(lane)[63:32] != fer_tb_pkg::MarkerPattern && waited < 2000) begin
    tick();
    waited++;
  end
  check(u_to_module.next_word(lane)[63:32] == fer_tb_pkg::MarkerPattern, $sformatf(
        "no marker queued on lane %0d", lane));
  u_to_module.stop_valid(lane);
endtask

// lock of one receive lane, read from the map status register
task automatic read_lane_locked(int lane, output bit locked);
  logic [31:0] data;
  apb_read(RegMapStatus, data);
  locked = data[16+lane];
endtask

// The lane must lose its lock once it has delivered no valid word for longer
// than the bound of the specification. The register read adds a few cycles.
task automatic check_valid_loss_unlocks(int lane, string what);
  bit locked;
  cycles(ValidLossCycles + ValidLossSlack);
  read_lane_locked(lane, locked);
  check(!locked, $sformatf(
        "%s: lane %0d still locked %0d cycles after its valid stopped, the bound is %0d",
        what,
        lane,
        ValidLossCycles + ValidLossSlack,
        ValidLossCycles
        ));
endtask

// waits for a lane to lock again once its valid is back
task automatic wait_lane_relock(int lane, string what);
  bit locked;
  int reads;
  reads = 0;
  do begin
    cycles(100);
    read_lane_locked(lane, locked);
    reads++;
  end while (!locked && reads < 100);
  check(locked, $sformatf("%s: lane %0d not locked again after its valid came back", what, lane));
endtask

// A software switch that is not timed. The timing monitor numbers the valid
// words of each lane, so after a lane lost words its index no longer matches
// the host's, and switch_link cannot find the host's flits on the pins.
task automatic switch_untimed(logic [7:0] target);
  logic [31:0] switches_before;
  logic [31:0] data;
  int waited;
  apb_read(RegCountSwitches, switches_before);
  apb_write(RegRcfgMap, 32'(target));
  apb_write(RegCommand, CommandRcfg);
  waited = 0;
  do begin
    cycles(50);
    apb_read(RegLinkStatus, data);
    waited += 50;
  end while ((data[StatusSwitch] || u_host.tx_map != target || u_host.rx_map != target)
             && waited < 5000);
  check(u_host.tx_map == target && u_host.rx_map == target, $sformatf(
        "switch to %b not done (host sends on %b, receives on %b)",
        target,
        u_host.tx_map,
        u_host.rx_map
        ));
  check(!data[StatusSwitch], $sformatf("block still switching to %b", target));
  check(u_host.switch_state == fer_tb_pkg::SWITCH_IDLE, $sformatf(
        "host still in %s after the switch to %b", u_host.switch_state.name(), target));
  apb_check(RegMapStatus, {16'h0, target, target}, 32'h0000_FFFF);
  apb_check(RegCountSwitches, switches_before + 1);
endtask

// A receive lane of the active map stops its valid under full load, just
// before a marker, with block lock high and electrical idle low. The lane
// loses its lock within the silence limit, which is one containment episode.
// The 8-lane build asks the host through its markers for four lanes without
// it, and traffic resumes on them. The 4-lane build has no other map, so it
// stays in containment until the lane returns.
task automatic test_valid_stuck_active();
  localparam int Lane = 3;
  logic [31:0] recoveries_before;
  logic [31:0] data;
  int episodes_before;
  int host_episodes_before;
  int delivered_before;
  int waited;
  wait_link_up("valid stuck on an active lane");
  full_load();
  cycles(2000);
  apb_read(RegCountRecovery, recoveries_before);
  apb_write(RegCauseLog, 32'h1);
  episodes_before = u_model.episodes;
  host_episodes_before = u_host.episodes;
  stop_valid_at_marker(Lane);
  check_valid_loss_unlocks(Lane, "active lane");

  if (NUM_LANES == 8) begin
    waited = 0;
    while (waited < 30000 && !(host_active() && rst_n && !viral && !u_host.tx_map[Lane])) begin
      tick();
      waited++;
    end
    measure("valid_stuck_recovery_cycles", waited);
    check(!u_host.tx_map[Lane] && $countones(u_host.tx_map) == 4, $sformatf(
          "host still sends on %b after lane %0d stopped", u_host.tx_map, Lane));
    wait_link_up("resync after the recovery");
    apb_read(RegMapStatus, data);
    check(data[15:8] == u_host.tx_map && data[7:0] == u_host.rx_map, $sformatf(
          "block maps %h, host sends on %b and receives on %b",
          data[15:0],
          u_host.tx_map,
          u_host.rx_map
          ));
    check_counter(RegCountRecovery, recoveries_before + 1, "recovery");
  end else begin
    // the link holds in containment while the only map has a lost lane
    cycles(5000);
    check(viral, "the 4-lane build left containment with a lane of its only map lost");
    u_to_module.release_lane(Lane);
    wait_link_up("resync after the lane came back");
  end

  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == CauseLockLoss, $sformatf(
        "cause log %h, expected the loss of lock as the first cause", data));
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one lane whose valid stopped", u_model.episodes - episodes_before));
  check(u_host.episodes == host_episodes_before + 1, $sformatf(
        "the host saw %0d episodes for one lane whose valid stopped",
        u_host.episodes - host_episodes_before
        ));

  // traffic resumes, and the lane comes back into use once it is released
  delivered_before = u_model.delivered;
  cycles(3000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "only %0d slots delivered after the link came back", u_model.delivered - delivered_before));
  if (NUM_LANES == 8) begin
    u_to_module.release_lane(Lane);
    wait_lane_relock(Lane, "standby lane");
    switch_untimed(FullMap);
  end
  check(u_model.episodes == episodes_before + 1, "containment again after the lane came back");
  cycles(2000);
endtask

// A standby lane at x4 stops its valid. It loses its lock without an
// episode, and the active lanes keep the receive latency of exactly 10.
task automatic test_valid_stuck_standby();
  localparam int Lane = 5;
  longint took;
  wait_link_up("valid stuck on a standby lane");
  disable_lane_health();
  full_load();
  cycles(1000);
  switch_link(8'h0F, SwitchByHost, took);
  drain_both_ways();
  u_to_module.stop_valid(Lane);
  check_valid_loss_unlocks(Lane, "standby lane");
  clear_latency_figures();
  latency_rounds(200);
  u_to_module.release_lane(Lane);
  wait_lane_relock(Lane, "standby lane");
  full_load();
  cycles(2000);
  check(u_model.episodes == 0, $sformatf("%0d episodes for a standby lane", u_model.episodes));
endtask

localparam logic [11:0] RegIrqStatus = 12'h0C0;
localparam logic [31:0] IrqSwitchDone = 32'h0000_0040;
localparam int WindowHostMargin = 128;
localparam int WindowHostRequest = 0;
localparam int WindowHostSameMap = 1;
localparam int WindowSoftware = 2;

// Waits until the block's transmitter has switched to the target while the
// host still sends on its old map, with its own switch far enough ahead for
// a request to reach the block before it.
task automatic wait_switch_window(logic [7:0] target, logic [7:0] host_from, string what);
  int waited;
  logic [31:0] data;
  waited = 0;
  while (u_host.rx_map != target && waited < 5000) begin
    tick();
    waited++;
  end
  check(u_host.rx_map == target && u_host.tx_map == host_from && u_host.switch_seq_valid
          && fer_tb_pkg::seq_distance(u_host.tx_seq, u_host.switch_seq) >= 16
          && fer_tb_pkg::seq_distance(u_host.tx_seq, u_host.switch_seq) < SeqSpace / 2, $sformatf(
        "%s: no window (host receives on %b, sends on %b, at %0d, switches at %0d)",
        what,
        u_host.rx_map,
        u_host.tx_map,
        u_host.tx_seq,
        u_host.switch_seq
        ));
  apb_read(RegMapStatus, data);
  check(data[7:0] == target && data[15:8] == host_from, $sformatf(
        "%s: map status %h in the window, expected transmit %b and receive %b",
        what,
        data[15:0],
        target,
        host_from
        ));
  apb_read(RegLinkStatus, data);
  check(data[StatusSwitch], $sformatf("%s: switch status clear in the window", what));
endtask

// A request arrives after the block's own transmitter has switched and before
// its receive map has followed, with the block as granter (the host asked)
// and as requester (software asked). A host request for another map is
// rejected once, one for the map being switched to gets no answer, and a
// software request is dropped. The switch in progress finishes once, and
// no second switch follows.
task automatic switch_window_round(bit block_requests, int kind, logic [7:0] target,
                                   logic [7:0] other);
  string what;
  logic [7:0] host_from;
  logic [31:0] switches_before;
  logic [31:0] data;
  int requests_before;
  int checked_before;
  longint took;
  what = $sformatf("%s, %s", block_requests ? "block requests" : "host requests",
                   kind == WindowHostRequest ? "host asks for another map" :
                   kind == WindowHostSameMap ? "host asks for the same map" : "software asks");
  host_from = u_host.tx_map;
  apb_read(RegCountSwitches, switches_before);
  apb_write(RegIrqStatus, IrqSwitchDone);
  checked_before = u_model.window_checked;
  fork
    switch_link(target, block_requests ? SwitchBySoftware : SwitchByHost, took);
    begin
      wait_switch_window(target, host_from, what);
      requests_before = module_requests_seen;
      case (kind)
        WindowHostRequest: u_host.send_stray_request(other);
        WindowHostSameMap: u_host.send_stray_request(target);
        default: begin
          apb_write(RegRcfgMap, 32'(other));
          apb_write(RegCommand, CommandRcfg);
        end
      endcase
      cycles(8);
      apb_read(RegMapStatus, data);
      check(data[15:8] == host_from, $sformatf(
            "%s: the receive map followed before the request arrived", what));
    end
  join
  check(took >= 0, $sformatf("%s: the switch to %b did not finish", what, target));

  // one switch done, and nothing follows it
  cycles(1500);
  check_counter(RegCountSwitches, switches_before + 1, what);
  apb_read(RegIrqStatus, data);
  check((data & IrqSwitchDone) != 0, $sformatf("%s: switch done not raised", what));
  apb_check(RegMapStatus, {16'h0, target, target}, 32'h0000_FFFF);
  check(u_host.tx_map == target && u_host.rx_map == target, $sformatf(
        "%s: host sends on %b and receives on %b", what, u_host.tx_map, u_host.rx_map));
  if (kind == WindowSoftware)
    check(module_requests_seen == requests_before, $sformatf(
          "%s: the block sent a request after the dropped software request", what));
  else
    check(u_model.window_checked == checked_before + 1, $sformatf(
          "%s: the model judged %0d requests in the window",
          what,
          u_model.window_checked - checked_before
          ));
endtask

task automatic test_switch_window();
  wait_link_up("switch window");
  full_load();
  u_host.switch_margin = WindowHostMargin;
  cycles(2000);
  switch_window_round(1'b0, WindowHostRequest, 8'h0F, 8'hF0);
  switch_window_round(1'b0, WindowHostSameMap, 8'hFF, 8'h0F);
  switch_window_round(1'b0, WindowSoftware, 8'h0F, 8'h3C);
  switch_window_round(1'b1, WindowHostRequest, 8'hFF, 8'hF0);
  switch_window_round(1'b1, WindowHostSameMap, 8'h0F, 8'hFF);
  switch_window_round(1'b1, WindowSoftware, 8'hFF, 8'h3C);
  check(u_model.episodes == 0, $sformatf("%0d episodes during the switches", u_model.episodes));
  u_host.switch_margin = 8;
  cycles(2000);
endtask

// waits until the block's grant for the host's request has reached the host
task automatic wait_host_granted(string what);
  int waited;
  waited = 0;
  while (!(u_host.switch_state == fer_tb_pkg::SWITCH_ANNOUNCING && u_host.switch_seq_valid)
         && waited < 5000) begin
    tick();
    waited++;
  end
  check(u_host.switch_state == fer_tb_pkg::SWITCH_ANNOUNCING, $sformatf(
        "%s: the host's request was not granted", what));
endtask

// waits for an episode to begin and for the link to be active again with the
// host sending on a map without the lane
task automatic wait_active_without(int lane, int episodes_before, string what);
  int waited;
  waited = 0;
  while (waited < 30000 && !(u_model.episodes > episodes_before && host_active() && rst_n
         && !viral && !u_host.tx_map[lane])) begin
    tick();
    waited++;
  end
  measure("valid_stuck_recovery_cycles", waited);
  wait_link_up(what);
endtask

// The recovery remap leaves the silent lane and ends the switch at both
// sides without a switch done, after one episode, and traffic resumes.
task automatic check_recovered_switch(int lane, logic [31:0] recoveries_before,
                                      logic [31:0] switches_before, int episodes_before,
                                      string what);
  logic [31:0] data;
  int delivered_before;
  wait_active_without(lane, episodes_before, what);
  apb_read(RegMapStatus, data);
  check(data[15:8] == u_host.tx_map && !data[8+lane] && $countones(data[15:8]) == 4, $sformatf(
        "%s: block receives on %b, host sends on %b", what, data[15:8], u_host.tx_map));
  apb_read(RegLinkStatus, data);
  check(!data[StatusSwitch], $sformatf("%s: the recovery did not end the block's switch", what));
  check(u_host.switch_state == fer_tb_pkg::SWITCH_IDLE, $sformatf(
        "%s: host still in %s after the recovery", what, u_host.switch_state.name()));
  check_counter(RegCountRecovery, recoveries_before + 1, $sformatf("%s recovery", what));
  check_counter(RegCountSwitches, switches_before, $sformatf("%s switch", what));
  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == CauseLockLoss, $sformatf(
        "%s: cause log %h, expected the loss of lock as the first cause", what, data));
  apb_write(RegCauseLog, 32'h1);
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%s: %0d episodes for one lane whose valid stopped", what, u_model.episodes - episodes_before
        ));
  delivered_before = u_model.delivered;
  cycles(2000);
  check(u_model.delivered > delivered_before + 100, $sformatf(
        "%s: traffic did not resume", what));
endtask

// A lane of a map that is being adopted stops its valid after the block has
// granted the host's switch and before the host's switch marker. At x8 to
// x4 the lane is also in the active map. At x4 to x4 and x4 to x8 it is on
// standby until the host's switch marker, from which the active lanes
// announce a map that names it. Either way its loss of lock is one containment episode, and the
// recovery remap leaves it.
task automatic test_valid_stuck_adopt();
  localparam int ActiveLane = 2;
  localparam int StandbyLane = 5;
  logic [31:0] recoveries_before;
  logic [31:0] switches_before;
  int episodes_before;
  wait_link_up("valid stuck on a map being adopted");
  full_load();
  cycles(2000);
  apb_write(RegCauseLog, 32'h1);

  // x8 to x4 with the lane in both maps
  apb_read(RegCountSwitches, switches_before);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  u_host.request_switch(8'h0F);
  wait_host_granted("x8 to x4");
  u_to_module.stop_valid(ActiveLane);
  check_valid_loss_unlocks(ActiveLane, "x8 to x4");
  check_recovered_switch(ActiveLane, recoveries_before, switches_before, episodes_before,
                         "x8 to x4");
  u_to_module.release_lane(ActiveLane);
  wait_lane_relock(ActiveLane, "x8 to x4");
  switch_untimed(FullMap);

  // x4 to x4 with the lane on standby until the switch
  switch_untimed(8'h0F);
  apb_read(RegCountSwitches, switches_before);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  u_host.request_switch(8'hF0);
  wait_host_granted("x4 to x4");
  u_to_module.stop_valid(StandbyLane);
  check_valid_loss_unlocks(StandbyLane, "x4 to x4");
  check_recovered_switch(StandbyLane, recoveries_before, switches_before, episodes_before,
                         "x4 to x4");
  u_to_module.release_lane(StandbyLane);
  wait_lane_relock(StandbyLane, "x4 to x4");

  // x4 to x8 with the lane on standby until the switch
  switch_untimed(8'h0F);
  apb_read(RegCountSwitches, switches_before);
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  u_host.request_switch(FullMap);
  wait_host_granted("x4 to x8");
  u_to_module.stop_valid(StandbyLane);
  check_valid_loss_unlocks(StandbyLane, "x4 to x8");
  check_recovered_switch(StandbyLane, recoveries_before, switches_before, episodes_before,
                         "x4 to x8");
  u_to_module.release_lane(StandbyLane);
  wait_lane_relock(StandbyLane, "x4 to x8");
  switch_untimed(FullMap);
  cycles(2000);
endtask
