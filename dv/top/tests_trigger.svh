// triggers in the verdict cycle of a clean control flit

localparam int VerdictCycle = 6;
localparam int TriggerLane = 2;
localparam int LockDropCycles = 8;
localparam int LockLatencyLimit = 20;
localparam int LinkStatusStateBits = 3;
localparam int LinkStatusCleanShift = 16;

// Cycle 0 of a host flit at the block. Words that the channel lost on a lane
// before the flit shift the index of every later word on that lane.
function automatic longint flit_last_word(fer_tb_pkg::sent_flit_t flit);
  int width;
  longint last;
  width = $countones(flit.map);
  last  = -1;
  for (int lane = 0; lane < width; lane++) begin
    int physical;
    longint seen;
    physical = physical_lane(flit.map, lane);
    seen = u_timing.rx_word_cycle(physical, longint'(flit.first_word) + words_per_lane(width) - 1
                                  - longint'(u_to_module.words_lost[physical]));
    if (seen < 0) return -1;
    if (seen > last) last = seen;
  end
  return last;
endfunction

task automatic wait_last_word(fer_tb_pkg::sent_flit_t flit, output longint last, input string what);
  int waited;
  waited = 0;
  last   = flit_last_word(flit);
  while (last < 0 && waited < ProtocolWait) begin
    tick();
    waited++;
    last = flit_last_word(flit);
  end
  check(last >= 0, $sformatf("%s: host flit %0d never reached the block", what, flit.seq));
endtask

// Waits for viral to reach a level and returns the first cycle at that level,
// or -1 when it was already there. The test thread samples at the falling
// edge, so it sees each cycle's value once.
task automatic wait_viral(input bit level, input string what, output longint at);
  int waited;
  waited = 0;
  at = -1;
  while (viral !== level && waited < ProtocolWait) begin
    tick();
    waited++;
    if (viral === level) at = u_timing.cycle;
  end
  check(viral === level, $sformatf("%s: viral still %b", what, viral));
endtask

task automatic check_last_clean(seq_t expected, string what);
  logic [31:0] data;
  apb_read(RegLinkStatus, data);
  check(data[LinkStatusStateBits-1:0] != StateActive, $sformatf(
        "%s: link state %0d, expected contain or sync", what, data[LinkStatusStateBits-1:0]));
  check(data[LinkStatusCleanShift+:SeqBits] == expected, $sformatf(
        "%s: LINK_STATUS.LAST_CLEAN_SEQ %0d, expected %0d", what,
        data[LinkStatusCleanShift+:SeqBits], expected));
endtask

// a block control flit of the episode among the flits the host received or
// lost from index from on
function automatic bit block_message_since(int from, logic [7:0] episode);
  for (int i = from; i < u_host.recv_flit_q.size(); i++)
  if (decode_flit(u_host.recv_flit_q[i].flit).kind == FlitControl
      && fer_tb_pkg::get_resync(u_host.recv_flit_q[i].flit).episode == episode)
    return 1'b1;
  return 1'b0;
endfunction

// Drops block lock on the trigger lane from the next cycle on and returns
// that cycle.
task automatic drop_trigger_lane(output longint first);
  first = u_timing.cycle + 1;
  u_to_module.lock_drop(TriggerLane, LockDropCycles);
endtask

// The host fences late and, once it holds the block's message, loses every
// block flit, so it stays in sync and goes on sending control flits of the
// episode after the block has left by acknowledge. In the verdict cycle of
// one of them the block is contained again, by a software request or by a
// loss of lock on an active lane. The flit counts as clean, so the fence,
// LAST_CLEAN_SEQ and the block's resync messages carry its sequence. Viral
// rises in the cycle after a trigger, which places both triggers, and the
// first episode of the lock case measures the cycles from a lock drop on the
// pins to its trigger.
task automatic contain_on_control(bit lock_loss);
  string what;
  int poisoned_before;
  int dropped_before;
  int fences_before;
  int host_episodes_before;
  int recv_from;
  int index;
  int messages;
  int wrong;
  int waited;
  logic [31:0] episodes_before;
  logic [7:0] block_episode;
  fer_tb_pkg::sent_flit_t started;
  fer_tb_pkg::sent_flit_t previous;
  flit_fields_t fields;
  fer_tb_pkg::resync_t message;
  longint drop_first;
  longint access;
  longint viral_rise;
  longint viral_fall;
  longint lock_latency;
  longint last_word;
  longint verdict;
  longint previous_verdict;
  seq_t expected;
  access = -1;
  what = lock_loss ? "lock loss on a control flit" : "software request on a control flit";
  wait_link_up(what);
  if (lock_loss) apb_write(RegRecoveryDelay, 0);
  full_load();
  cycles(1500);
  host_traffic_on = 1'b0;
  waited = 0;
  while ((u_host.tx_backlog() > 0 || u_model.pending_requests() > 0) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  cycles(200);
  apb_read(RegCountEpisodes, episodes_before);
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  fences_before = fence_seq_q.size();
  host_episodes_before = u_host.episodes;

  // first episode, the lock case timing its trigger
  u_host.fence_delay = FenceSlowCycles;
  apb_write(RegCauseLog, 32'h1);
  if (lock_loss) begin
    drop_trigger_lane(drop_first);
    wait_viral(1'b1, "lock drop", viral_rise);
    lock_latency = viral_rise - 1 - drop_first;
    measure("lock_drop_to_trigger_cycles", lock_latency);
    check(viral_rise >= 0 && lock_latency >= 0 && lock_latency <= LockLatencyLimit, $sformatf(
          "lock drop from cycle %0d taken in cycle %0d", drop_first, viral_rise - 1));
  end else begin
    apb_write(RegCommand, CommandContain);
  end
  wait_host_state(fer_tb_pkg::LINK_CONTAIN, "first episode");
  waited = 0;
  while (!(u_host.state == fer_tb_pkg::LINK_SYNC && u_host.held) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(u_host.held, "host holds no message of the first episode");
  u_host.lose_rx_flits = 1 << 30;
  u_host.fence_delay = 0;
  check_cause(lock_loss ? CauseLockLoss : CauseSoftware, "first episode");
  wait_viral(1'b0, "the block leaving sync by acknowledge", viral_fall);
  cycles(40);
  check(u_host.state == fer_tb_pkg::LINK_SYNC, $sformatf(
        "host in %s while the block is active", u_host.state.name()));
  block_episode = u_host.episode;

  // the host control flit whose verdict meets the trigger
  apb_write(RegCauseLog, 32'h1);
  next_host_flit(index, started);
  fields = decode_flit(started.flit);
  message = fer_tb_pkg::get_resync(started.flit);
  check(fields.kind == FlitControl && crc_good(started.flit) && message.episode == block_episode,
        $sformatf("host flit %0d is not a clean control flit of episode %0d", fields.seq,
                  block_episode));
  expected = fields.seq;
  u_model.expect_trigger(index + 1, index + 1);
  wait_last_word(started, last_word, what);
  verdict = last_word + VerdictCycle;
  previous = u_host.sent_flit_q[index-1];
  previous_verdict = flit_last_word(previous) + VerdictCycle;
  if (lock_loss) begin
    check(u_timing.cycle < verdict - lock_latency, $sformatf(
          "cycle %0d is too late for a lock drop taken in cycle %0d", u_timing.cycle, verdict));
    while (u_timing.cycle < verdict - lock_latency - 1) tick();
    drop_trigger_lane(drop_first);
  end else begin
    check(u_timing.cycle <= verdict - 2, $sformatf(
          "cycle %0d is too late for a request in cycle %0d", u_timing.cycle, verdict));
    while (u_timing.cycle < verdict - 2) tick();
    fork
      u_apb.write(RegCommand, CommandContain);
      repeat (2) begin
        @(posedge clk);
        if (psel && penable && pwrite && paddr == RegCommand) access = u_timing.cycle;
      end
    join
    sync();
  end
  wait_viral(1'b1, "second episode", viral_rise);

  // the trigger landed in the verdict cycle, with the block active there and
  // in the verdict cycle of the control flit before
  $display("note: host flit %0d at the pins in cycle %0d, verdict in %0d, viral from %0d",
           expected, last_word, verdict, viral_rise);
  if (!lock_loss)
    check(access == verdict - 1, $sformatf(
          "access phase of the request in cycle %0d, expected %0d", access, verdict - 1));
  check(viral_rise == verdict + 1, $sformatf(
        "trigger taken in cycle %0d, the verdict of host flit %0d is in cycle %0d",
        viral_rise - 1, expected, verdict));
  check(decode_flit(previous.flit).kind == FlitControl && viral_fall >= 0
        && viral_fall <= previous_verdict,
        $sformatf("host flit %0d before it was not a control flit taken in active (verdict %0d)",
                  previous.seq, previous_verdict));
  check_last_clean(expected, "in contain");

  // fence, then the resync messages once the host hears the block again
  wait_fences(fences_before + 2, what);
  if (fence_seq_q.size() == fences_before + 2)
    check(fence_seq_q[$] == expected, $sformatf(
          "fence at %0d, expected the control flit %0d", fence_seq_q[$], expected));
  check_last_clean(expected, "in sync");
  check_cause(lock_loss ? CauseLockLoss : CauseSoftware, "second episode");

  // Block flits sent before the trigger are still on the way and would make
  // the host restart, so it hears the block again from its first control
  // flit of the new episode on.
  waited = 0;
  recv_from = u_host.recv_flit_q.size();
  while (!block_message_since(recv_from, block_episode + 1'b1) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  u_host.lose_rx_flits = 0;
  check(block_message_since(recv_from, block_episode + 1'b1),
        "the block sent no control flit of the second episode");
  waited = 0;
  while (!(u_host.episode != block_episode && u_host.held) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(u_host.held && u_host.partner_clean == expected, $sformatf(
        "host holds %0d a message with last clean sequence %0d, expected %0d", u_host.held,
        u_host.partner_clean, expected));
  wait_link_up("resync after the second episode");
  cycles(50);
  messages = 0;
  wrong = 0;
  for (int i = recv_from; i < u_host.recv_flit_q.size(); i++) begin
    fer_tb_pkg::recv_flit_t record;
    record = u_host.recv_flit_q[i];
    if (record.verdict != fer_tb_pkg::VERDICT_CLEAN || decode_flit(record.flit).kind != FlitControl)
      continue;
    message = fer_tb_pkg::get_resync(record.flit);
    if (message.episode != 8'(block_episode + 1'b1)) continue;
    messages++;
    if (message.last_clean_seq != expected || message.cold_start) begin
      if (wrong == 0)
        fail($sformatf("block message of episode %0d with last clean sequence %0d, expected %0d",
                       message.episode, message.last_clean_seq, expected));
      wrong++;
    end
  end
  check(messages > 0, "the host decoded no resync message of the second episode");
  check(wrong == 0, $sformatf("%0d of %0d block messages with another last clean sequence", wrong,
                              messages));
  $display("note: %0d resync messages of the block in the second episode", messages);
  check(u_host.episodes == host_episodes_before + 1, $sformatf(
        "host entered contain %0d times", u_host.episodes - host_episodes_before));
  check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
  check(u_model.dropped_meta.size() == dropped_before, $sformatf(
        "%0d host writes dropped", u_model.dropped_meta.size() - dropped_before));
  check_poisoned(poisoned_before, dropped_before);
  full_load();
  cycles(2000);
endtask

task automatic test_contain_sw_on_control();
  contain_on_control(1'b0);
endtask

task automatic test_contain_lock_on_control();
  contain_on_control(1'b1);
endtask
