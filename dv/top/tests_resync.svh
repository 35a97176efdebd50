// resync order and the counterexamples of the link protocol

longint block_left_sync;
logic   viral_before;

always @(posedge clk) begin
  if (rst_n && viral_before && !viral) block_left_sync = u_timing.cycle;
  viral_before <= viral;
end

task automatic stop_traffic();
  drain_both_ways();
endtask

// R1: resync with each side finishing first, with and without traffic
// waiting. A slow fence on one side makes the other side enter sync first,
// so its first message, and then its acknowledge, reach the slow side first,
// and the fast side leaves first.
task automatic test_resync_order();
  int orders[2][2];
  wait_link_up("resync order");
  for (int round = 0; round < 8; round++) begin
    bit traffic;
    bit host_slow;
    bit block_first;
    longint host_left;
    traffic   = round[0];
    host_slow = round[1];
    if (traffic) full_load();
    else stop_traffic();
    if (traffic) begin
      cycles(1000);
      u_host.tx_slot_q.delete();
      repeat (16) host_send_random();
      host_traffic_on = 1'b0;
    end
    u_host.fence_delay = host_slow ? 300 : 0;
    u_media.commit_delay_min = host_slow ? 0 : 300;
    u_media.commit_delay_max = host_slow ? 4 : 300;
    block_left_sync = -1;
    u_host.inject_bad_crc_next();
    cycles(100);
    wait_link_up("resync");
    cycles(1);
    host_left   = longint'(u_host.left_sync_cycle) - 1;
    block_first = block_left_sync < host_left;
    $display("note: round %0d, traffic %b, %s fence slow: block left at %0d, host at %0d by %s",
             round, traffic, host_slow ? "host" : "block", block_left_sync, host_left,
             u_host.left_by_flit ? "flit" : "acknowledge");
    check(block_first == host_slow, $sformatf(
          "round %0d: the %s fenced last and left sync first", round, host_slow ? "host" : "block"
          ));
    orders[block_first][traffic]++;
    u_host.fence_delay = 0;
    u_media.commit_delay_min = 0;
    u_media.commit_delay_max = 4;
    host_traffic_on = traffic;
    cycles(1000);
  end
  for (int first = 0; first < 2; first++)
    for (int traffic = 0; traffic < 2; traffic++)
      check(orders[first][traffic] > 0, $sformatf(
            "no round with the %s leaving first %s traffic",
            first ? "block" : "host",
            traffic ? "with" : "without"
            ));
  check(u_model.episodes == 8, $sformatf("%0d episodes for 8 bad flits", u_model.episodes));
endtask

// Last acknowledge lost: every control flit of the host with acknowledge set
// is lost, so the block stays in sync, sees the host's flits at a sequence it
// was not announced and restarts containment.
task automatic test_ack_lost();
  logic [31:0] episodes_before;
  int host_episodes_before;
  int poisoned_before;
  int dropped_before;
  int waited;
  wait_link_up("acknowledge lost");
  full_load();
  cycles(2000);
  apb_read(RegCountEpisodes, episodes_before);
  host_episodes_before = u_host.episodes;
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  u_host.corrupt_ack = 1'b1;
  u_host.inject_bad_crc_next();
  waited = 0;
  while (u_model.restarts == 0 && waited < 5000) begin
    tick();
    waited++;
  end
  u_host.corrupt_ack = 1'b0;
  check(u_model.restarts == 1, "the host never sent a flit after a lost acknowledge");
  cycles(100);
  wait_link_up("resync after the restart");
  check(u_host.episodes == host_episodes_before + 2, $sformatf(
        "host saw %0d episodes, expected the first and the restart",
        u_host.episodes - host_episodes_before
        ));
  check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
  check(u_model.fences == 2, $sformatf("%0d fences for an episode and its restart", u_model.fences
        ));
  cycles(50);
  check_poisoned(poisoned_before, dropped_before);
  cycles(2000);
endtask

task automatic check_counter(logic [11:0] address, logic [31:0] expected, string what);
  logic [31:0] data;
  apb_read(address, data);
  check(data == expected, $sformatf("%s counter %0d, expected %0d", what, data, expected));
endtask

// Fence after a wrap: the media side accepts no commit token for more than
// 4096 flits, and the fence still makes every write delivered before it
// persistent, although their sequences have wrapped.
task automatic test_fence_wrap();
  int sent_before;
  int dropped_before;
  int writes_before;
  wait_link_up("fence after a wrap");
  full_load();
  cycles(500);
  dropped_before = u_media.dropped;
  u_media.commit_hold = 1'b1;
  writes_before = u_media.writes.size();
  sent_before = sent_seen;
  while (sent_seen - sent_before < SeqSpace + 64) cycles(100);
  check(u_media.covered <= writes_before + 1, "a commit token was accepted while held");
  u_host.inject_bad_crc_next();
  cycles(100);
  u_media.commit_hold = 1'b0;
  wait_link_up("resync");
  check(u_model.fences == 1, $sformatf("%0d fences", u_model.fences));
  check(u_media.dropped == dropped_before, $sformatf(
        "the fence dropped %0d writes delivered before it", u_media.dropped - dropped_before));
  check(u_media.persisted >= writes_before + 1000, $sformatf(
        "only %0d writes persistent after the fence", u_media.persisted));
  cycles(2000);
endtask

// Quick fence: the host triggers with its buffer empty, so it fences at once
// and sends only control flits, and the block must follow on the episode
// number alone.
task automatic test_quick_fence();
  logic [31:0] data;
  int sent_before;
  wait_link_up("quick fence");
  cycles(500);
  apb_write(RegCauseLog, 32'h1);
  sent_before = sent_seen;
  u_host.force_viral();
  cycles(100);
  wait_link_up("resync");
  for (int i = sent_before; i < u_host.sent_flit_q.size(); i++) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.sent_flit_q[i].flit);
    if (fields.viral) begin
      check(fields.kind == FlitControl, "the host sent a viral flit that was not a control flit");
      break;
    end
  end
  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == CauseEpisode, $sformatf(
        "cause log %h, expected the cause of a newer episode", data));
  check(u_model.episodes == 1, $sformatf("%0d episodes", u_model.episodes));
  full_load();
  cycles(2000);
endtask

// Reject crossed by a grant: a switch requested during containment is
// rejected, and copies of that request which reach the block after it is
// active again, because the host ignores the reject for a while, are rejected
// again and never granted. A new request is then granted.
task automatic test_reject_contain();
  logic [31:0] switches_before;
  int grants_before;
  longint took;
  wait_link_up("reject in containment");
  full_load();
  cycles(2000);
  apb_read(RegCountSwitches, switches_before);
  grants_before = module_grants_seen;
  u_host.ignore_reject = 1'b1;
  u_host.inject_bad_crc_next();
  while (!viral) tick();
  u_host.request_switch(8'h0F);
  cycles(100);
  wait_link_up("resync");
  cycles(1000);
  check(u_host.switch_state == fer_tb_pkg::SWITCH_REQUESTED,
        "the host stopped asking before the block was active again");
  u_host.ignore_reject = 1'b0;
  cycles(500);
  check(u_host.switch_state == fer_tb_pkg::SWITCH_IDLE && u_host.switch_rejects == 1, $sformatf(
        "host in %s with %0d rejects", u_host.switch_state.name(), u_host.switch_rejects));
  check(module_grants_seen == grants_before, "the block granted a request it had rejected");
  check(u_host.tx_map == FullMap && u_host.rx_map == FullMap, "a map changed");
  check_counter(RegCountSwitches, switches_before, "switch");
  switch_link(8'h0F, 1'b0, took);
  check(took >= 0, "a new request was not granted");
  check(u_model.episodes == 1, $sformatf("%0d episodes for one bad flit", u_model.episodes));
endtask

// Grant lost: the host loses every flit that carries the block's grant. The
// block switches its transmitter and goes on granting through the host's
// containment until the host hears a grant and announces.
task automatic test_grant_lost();
  longint took;
  wait_link_up("grant lost");
  full_load();
  cycles(2000);
  u_host.lose_rx_opcode[4'd2] = 1'b1;
  fork
    switch_link(8'h0F, 1'b0, took);
    begin
      while (u_host.episodes == 0) tick();
      cycles(200);
      u_host.lose_rx_opcode = '0;
    end
  join
  check(took >= 0, "the switch did not finish after the lost grants");
  check(u_model.episodes >= 1, "no containment for the lost grant flits");
  cycles(2000);
endtask

// Announcement lost: every host flit that carries its switch announcement
// fails the crc at the block, which must still end its grant when the host's
// markers carry the new map.
task automatic test_announce_lost();
  longint took;
  wait_link_up("announcement lost");
  full_load();
  cycles(2000);
  u_host.corrupt_tx_opcode[4'd4] = 1'b1;
  switch_link(8'h0F, 1'b0, took);
  u_host.corrupt_tx_opcode = '0;
  check(took >= 0, "the switch did not finish after the lost announcements");
  check(u_model.episodes >= 1, "no containment for the lost announcements");
  wait_link_up("resync");
  cycles(2000);
endtask
