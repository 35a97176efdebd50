// counterexamples of the link protocol and the sync restart rule

localparam int CauseCrcError = 2;
localparam int CauseSequence = 3;
localparam int CauseViral = 4;
localparam int CauseSoftware = 7;
localparam int ProtocolWait = 20_000;
localparam int FenceSlowCycles = 300;
localparam bit [3:0] KindNopMask = 4'b0001;
localparam bit [3:0] KindPayloadMask = 4'b0010;
localparam int FlitsPerMarkerGroup = 64;

// fences accepted on the commit port, and module flit starts on the pins
seq_t fence_seq_q[$];
longint module_flit_start_q[$];
longint media_free_q[$];
int transmit_words_since_marker;

always @(posedge clk) begin
  if (rst_n && commit_valid && commit_ready && commit_fence && !commit_cold)
    fence_seq_q.push_back(commit_seq);
  if (rst_n && media_req_valid && media_req_ready) media_free_q.push_back(u_timing.cycle);

  // At x8 a flit is four words on every lane of the map and a marker word
  // precedes each group of 64 flits, so the start of each flit on the pins
  // follows from the words taken since the last marker.
  if (rst_n && phy_tx_ready) begin
    if (phy_tx_data[0][63:32] == 32'h4F1D_B7A2) begin
      transmit_words_since_marker = 0;
    end else begin
      if (transmit_words_since_marker % (FlitBytes / (WordBytes * $countones(tx_map))) == 0)
        module_flit_start_q.push_back(u_timing.cycle);
      transmit_words_since_marker++;
    end
  end
  while (module_flit_start_q.size() > 4096) void'(module_flit_start_q.pop_front());
end

// common steps

task automatic wait_host_state(fer_tb_pkg::link_state_e state, string what);
  int waited;
  waited = 0;
  while (u_host.state != state && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(u_host.state == state, $sformatf("%s: host in %s, expected %s", what, u_host.state.name(),
                                         state.name()));
endtask

task automatic wait_host_episodes(int count, string what);
  int waited;
  waited = 0;
  while (u_host.episodes < count && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(u_host.episodes >= count, $sformatf("%s: host entered %0d episodes, expected %0d", what,
                                            u_host.episodes, count));
endtask

task automatic wait_fences(int count, string what);
  int waited;
  waited = 0;
  while (fence_seq_q.size() < count && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(fence_seq_q.size() >= count, $sformatf(
        "%s: %0d fences accepted, expected %0d", what, fence_seq_q.size(), count));
endtask

task automatic check_cause(int cause, string what);
  logic [31:0] data;
  apb_read(RegCauseLog, data);
  check(data[0] && data[7:4] == 4'(cause), $sformatf(
        "%s: cause log %h, expected cause %0d first", what, data, cause));
endtask

// the module's media side fences late, so the host reaches sync first
// A token already waiting keeps its short delay, so the trigger waits until
// it has been accepted.
task automatic block_fence_slow(bit slow);
  u_media.commit_delay_min = slow ? FenceSlowCycles : 0;
  u_media.commit_delay_max = slow ? FenceSlowCycles : 4;
  if (slow) cycles(10);
endtask

function automatic flit_fields_t sent_fields(int index);
  return decode_flit(u_host.sent_flit_q[index].flit);
endfunction

function automatic bit sent_good(int index);
  return crc_good(u_host.sent_flit_q[index].flit);
endfunction

// index of the first host flit at or after from that is not a control flit
function automatic int first_sent_not_control(int from);
  for (int i = from; i < u_host.sent_flit_q.size(); i++)
  if (sent_fields(i).kind != FlitControl) return i;
  return -1;
endfunction

// index of the last host control flit with a good crc before index
function automatic int last_good_control(int index);
  for (int i = index - 1; i >= 0; i--) if (sent_fields(i).kind == FlitControl && sent_good(i)) return i;
  return -1;
endfunction

task automatic wait_sent_not_control(int from, output int index, input string what);
  int waited;
  waited = 0;
  index = first_sent_not_control(from);
  while (index < 0 && waited < ProtocolWait) begin
    tick();
    waited++;
    index = first_sent_not_control(from);
  end
  check(index >= 0, $sformatf("%s: the host sent no flit after its control flits", what));
endtask

// A sequence at or past the payload stop, modulo 4096.
function automatic bit at_or_past(seq_t value, seq_t stop);
  return seq_ahead(stop, value) < SeqSpace / 2;
endfunction

// restart before leaving

// The host loses every control flit of the block with the acknowledge set and
// fences late, so it holds only the block's first messages of the episode and
// stays in sync while the block leaves. The block's first NOP or payload flit
// then comes at a sequence the host was not announced, and the host restarts
// containment before it ever left sync. The block's last clean sequence of the
// restart lies past the host's payload stop and past the writes lost in the
// first episode, which the host must still poison.
task automatic test_restart_before_leaving();
  int poisoned_before;
  int dropped_before;
  int fences_before;
  int host_episodes_before;
  logic [31:0] episodes_before;
  seq_t stop;
  int sent_restart;
  int trigger_index;
  seq_t expected_clean;
  bit host_left;
  int waited;
  wait_link_up("restart before leaving");
  full_load();
  cycles(2000);
  apb_read(RegCountEpisodes, episodes_before);
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  fences_before = fence_seq_q.size();
  host_episodes_before = u_host.episodes;

  u_host.fence_delay = FenceSlowCycles;
  u_host.lose_rx_ack_count = -1;
  u_host.inject_bad_crc_next();
  wait_host_state(fer_tb_pkg::LINK_CONTAIN, "first episode");
  stop = u_host.stop_seq;
  wait_host_state(fer_tb_pkg::LINK_SYNC, "first episode");
  apb_write(RegCauseLog, 32'h1);

  // the host restarts from sync, never having left it
  host_left = 1'b0;
  waited = 0;
  while (u_host.episodes < host_episodes_before + 2 && waited < ProtocolWait) begin
    tick();
    waited++;
    if (host_active()) host_left = 1'b1;
  end
  u_host.lose_rx_ack_count = 0;
  sent_restart = u_host.sent_flit_q.size();
  check(!host_left, "the host left sync before the restart");
  check(u_host.episodes == host_episodes_before + 2 && u_host.last_trigger == "sequence after resync",
        $sformatf("host did not restart in sync (%0d episodes, last cause %s)",
                  u_host.episodes - host_episodes_before, u_host.last_trigger));

  // the block is active and takes the host's first viral flit as its trigger
  wait_sent_not_control(sent_restart, trigger_index, "restart");
  if (trigger_index >= 0) begin
    expected_clean = sent_fields(trigger_index).seq - 1'b1;
    u_model.expect_trigger(trigger_index, trigger_index);
  end
  wait_fences(fences_before + 2, "restart before leaving");
  u_host.fence_delay = 0;
  wait_link_up("resync after the restart");
  cycles(50);

  check(fence_seq_q.size() == fences_before + 2, $sformatf(
        "%0d fences for an episode and its restart", fence_seq_q.size() - fences_before));
  if (fence_seq_q.size() == fences_before + 2 && trigger_index >= 0) begin
    check(fence_seq_q[$] == expected_clean, $sformatf(
          "fence of the restart at %0d, expected %0d", fence_seq_q[$], expected_clean));
    check(at_or_past(fence_seq_q[$], stop), $sformatf(
          "fence of the restart at %0d is not past the host's payload stop %0d", fence_seq_q[$], stop
          ));
  end
  check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
  check_cause(CauseViral, "restart");
  check(u_model.dropped_meta.size() > dropped_before, "no write was lost in the first episode");
  check_poisoned(poisoned_before, dropped_before);
  cycles(2000);
endtask

// L past the payload stop

// Every host write has been delivered and is still outstanding when software
// contains the block, so the first episode loses nothing. The host stays in
// sync, losing every block flit after the first message it holds, while the
// block leaves, takes the host's control flits as clean and is contained by
// software again. The last clean sequence of that episode is ahead of the
// host's payload stop, and no outstanding write may be poisoned.
task automatic test_clean_past_stop();
  int poisoned_before;
  int dropped_before;
  int fences_before;
  int host_episodes_before;
  int outstanding;
  logic [31:0] episodes_before;
  seq_t stop;
  bit host_left;
  int waited;
  wait_link_up("last clean sequence past the payload stop");
  full_load();
  cycles(1500);
  host_traffic_on = 1'b0;
  waited = 0;
  while ((u_host.tx_backlog() > 0 || u_model.pending_requests() > 0) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  cycles(200);
  outstanding = u_host.outstanding_q.size();
  check(outstanding >= 50, $sformatf("only %0d host writes outstanding", outstanding));
  apb_read(RegCountEpisodes, episodes_before);
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  fences_before = fence_seq_q.size();
  host_episodes_before = u_host.episodes;

  u_host.fence_delay = FenceSlowCycles;
  apb_write(RegCommand, CommandContain);
  wait_host_state(fer_tb_pkg::LINK_CONTAIN, "first episode");
  stop = u_host.stop_seq;
  waited = 0;
  while (!(u_host.state == fer_tb_pkg::LINK_SYNC && u_host.held) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(u_host.held, "host holds no message of the first episode");
  u_host.lose_rx_flits = 1 << 30;
  u_host.fence_delay = 0;

  // the block leaves on the host's acknowledge and takes its control flits
  waited = 0;
  while (viral && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  check(!viral, "the block did not leave sync");
  cycles(100);
  apb_write(RegCauseLog, 32'h1);
  apb_write(RegCommand, CommandContain);
  host_left = host_active();
  wait_fences(fences_before + 2, "software restart");
  u_host.lose_rx_flits = 0;
  waited = 0;
  while (!(host_active() && !viral) && waited < ProtocolWait) begin
    tick();
    waited++;
  end
  wait_link_up("resync after the second episode");
  cycles(50);

  check(!host_left, "the host left sync before the second episode");
  check(u_host.episodes == host_episodes_before + 1, $sformatf(
        "host entered contain %0d times, expected once", u_host.episodes - host_episodes_before));
  if (fence_seq_q.size() == fences_before + 2) begin
    check(at_or_past(fence_seq_q[$], stop), $sformatf(
          "fence of the second episode at %0d, not past the host's payload stop %0d",
          fence_seq_q[$], stop));
    check(sent_by_seq[fence_seq_q[$]].seq == fence_seq_q[$] && decode_flit(
          sent_by_seq[fence_seq_q[$]].flit).kind == FlitControl, $sformatf(
          "fence of the second episode at %0d, which is not a host control flit", fence_seq_q[$]));
  end
  check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
  check_cause(CauseSoftware, "second episode");
  check(u_model.dropped_meta.size() == dropped_before, $sformatf(
        "%0d host writes dropped", u_model.dropped_meta.size() - dropped_before));
  check_poisoned(poisoned_before, dropped_before);
  host_traffic_on = 1'b1;
  cycles(2000);
endtask

// unaligned switch

// Checks a switch of the block's transmitter from the flits the host received
// from index from on. The switch sequence in the first flit that carries the
// grant or announcement must be the first flit after a marker at least the
// margin ahead of it, and the first flit framed with the new map must be that
// flit, at the first position after the marker.
task automatic check_switch_landing(int from, logic [7:0] target, logic [3:0] opcode, int margin,
                                    output int carrier_position);
  int carrier;
  int landed;
  int unclean;
  int ahead;
  seq_t planned;
  carrier = -1;
  landed = -1;
  unclean = 0;
  carrier_position = -1;
  for (int i = from; i < u_host.recv_flit_q.size(); i++) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.recv_flit_q[i].flit);
    if (u_host.recv_flit_q[i].verdict == fer_tb_pkg::VERDICT_UNCORRECTABLE
        || u_host.recv_flit_q[i].verdict == fer_tb_pkg::VERDICT_CRC) begin
      unclean++;
      continue;
    end
    if (carrier < 0 && fields.opcode == opcode && fields.lane_map == target) begin
      carrier = i;
      planned = fields.switch_seq;
    end
    if (landed < 0 && u_host.recv_flit_q[i].map == target) landed = i;
  end
  check(unclean == 0, $sformatf("switch to %b: %0d block flits not clean at the host", target,
                                unclean));
  check(carrier >= 0 && landed >= 0, $sformatf(
        "switch to %b: no flit carried opcode %0d (%0d) or came on the new map (%0d)", target,
        opcode, carrier, landed));
  if (carrier < 0 || landed < 0) return;
  carrier_position = u_host.recv_flit_q[carrier].position;
  ahead = seq_ahead(decode_flit(u_host.recv_flit_q[carrier].flit).seq, planned);
  check(ahead >= margin && ahead < margin + FlitsPerMarkerGroup, $sformatf(
        "switch to %b planned %0d flits after the first flit carrying it, margin %0d", target,
        ahead, margin));
  check((carrier_position + ahead) % FlitsPerMarkerGroup == 0, $sformatf(
        "switch to %b planned at sequence %0d, which is not the first flit after a marker", target,
        planned));
  check(decode_flit(u_host.recv_flit_q[landed].flit).seq == planned
        && u_host.recv_flit_q[landed].position == 0, $sformatf(
        "switch to %b planned at %0d, first flit on the new map %0d at position %0d", target,
        planned, decode_flit(u_host.recv_flit_q[landed].flit).seq,
        u_host.recv_flit_q[landed].position));
endtask

// waits until the latest block flit at the host has the given position
task automatic wait_block_position(int position);
  int seen;
  int waited;
  seen = u_host.recv_flit_q.size();
  waited = 0;
  while (waited < 4000) begin
    tick();
    waited++;
    if (u_host.recv_flit_q.size() != seen) begin
      seen = u_host.recv_flit_q.size();
      if (u_host.recv_flit_q[seen-1].position == position) return;
    end
  end
  fail($sformatf("no block flit at position %0d reached the host", position));
endtask

// The host asks for x4 and x8 in turn, timed so that the block's grant is
// first carried at each side of the point where the margin reaches the next
// marker, at margins 4, 8 and 63. Software then asks twice at each margin,
// and the block's announcement is checked the same way.
task automatic test_unaligned_switch();
  int margins[3];
  logic [7:0] narrow[3];
  int delay[2];
  margins = '{8, 4, 63};
  narrow = '{8'h0F, 8'hF0, 8'h5A};
  delay = '{8, 8};
  wait_link_up("unaligned switch");
  full_load();
  cycles(2000);
  foreach (margins[m]) begin
    bit at_margin;
    bit past_margin;
    int margin;
    margin = margins[m];
    at_margin = 1'b0;
    past_margin = 1'b0;
    apb_write(RegSwitchMargin, 32'(margin));
    apb_check(RegSwitchMargin, margin);
    u_host.switch_margin = margin;
    for (int round = 0; round < 12 && !(at_margin && past_margin && round >= 4); round++) begin
      logic [7:0] target;
      int from;
      int position;
      int wanted;
      int request_position;
      longint took;
      target = round % 2 == 0 ? narrow[round/2%3] : FullMap;

      // the grant is first carried about delay flits after the request, a
      // figure that differs between x8 and x4
      wanted = FlitsPerMarkerGroup - margin + (round % 4 < 2 ? 0 : 1);
      request_position = (wanted - delay[round%2] + 2 * FlitsPerMarkerGroup) % FlitsPerMarkerGroup;
      wait_block_position(request_position);
      from = u_host.recv_flit_q.size();
      switch_link(target, SwitchByHost, took);
      check_switch_landing(from, target, 4'd2, margin, position);
      if (position >= 0) begin
        delay[round%2] = (position - request_position + FlitsPerMarkerGroup) % FlitsPerMarkerGroup;
        if (position == FlitsPerMarkerGroup - margin) at_margin = 1'b1;
        if (position == (FlitsPerMarkerGroup - margin + 1) % FlitsPerMarkerGroup)
          past_margin = 1'b1;
        $display("note: margin %0d, grant to %b first carried at position %0d", margin, target,
                 position);
      end
      cycles(300);
    end
    check(at_margin && past_margin, $sformatf(
          "margin %0d: no grant carried first exactly the margin before a marker (%b) and one flit later (%b)",
          margin, at_margin, past_margin));

    for (int round = 0; round < 2; round++) begin
      logic [7:0] target;
      int from;
      int position;
      longint took;
      target = round == 0 ? narrow[m] : FullMap;
      cycles($urandom_range(200, 1));
      from = u_host.recv_flit_q.size();
      switch_link(target, SwitchBySoftware, took);
      check_switch_landing(from, target, 4'd4, margin, position);
      cycles(300);
    end
  end
  apb_write(RegSwitchMargin, 8);
  u_host.switch_margin = 8;
  check(u_model.episodes == 0, $sformatf("%0d episodes during the switches", u_model.episodes));
endtask

// free at a flit boundary

task automatic wait_commit_applied();
  logic [31:0] status;
  int reads;
  reads = 0;
  do begin
    apb_read(RegLinkStatus, status);
    reads++;
  end while (status[StatusCommitPending] && reads < 100);
  check(!status[StatusCommitPending] && !status[StatusCommitRefused], $sformatf(
        "limit commit pending or refused, status %h", status));
endtask

// releases one waiting slot on the media request stream in the next cycle
task automatic release_one_slot();
  u_media.set_request_pace(PaceAlways);
  tick();
  u_media.set_request_pace(PaceNever);
endtask

task automatic wait_request_waiting(string what);
  int waited;
  waited = 0;
  while (!media_req_valid && waited < 2000) begin
    tick();
    waited++;
  end
  check(media_req_valid, $sformatf("%s: no slot waiting on the request stream", what));
endtask

// cycles from a free to the first word of the next block flit on the pins
function automatic int free_to_flit(longint free_cycle);
  foreach (module_flit_start_q[i]) if (module_flit_start_q[i] > free_cycle) return int'(module_flit_start_q[i] - free_cycle);
  return -1;
endfunction

// Single request slots are freed one at a time on every cycle of the block's
// transmit flit period, so that some free meets the cycle in which the
// packer takes the pending returns into a flit. Then slots are freed in
// consecutive cycles around a limit commit, which takes effect at a flit
// boundary, for a shrink and a grow in turn. Each credit must come back,
// once: with the link idle the host holds exactly the block's limits.
task automatic test_free_at_boundary();
  int limits[NumClasses];
  int shrunk[NumClasses];
  int seen[8];
  int phases;
  wait_link_up("free at a flit boundary");
  for (int c = 0; c < NumClasses; c++) limits[c] = default_limit(SLOT_DEPTH, c);
  shrunk = '{limits[0] - 16, limits[1] + 16, limits[2]};
  foreach (seen[i]) seen[i] = 0;
  u_media.set_request_pace(PaceNever);
  u_media.set_response_pace(PaceAlways);

  for (int round = 0; round < 48; round++) begin
    int frees;
    int distance;
    int waited;
    int starts;
    host_send(ClassRequest, random_slot_data());
    wait_request_waiting("single free");
    starts = module_flit_start_q.size();
    while (module_flit_start_q.size() == starts) tick();
    cycles(round % 6);
    frees = media_free_q.size();
    release_one_slot();
    waited = 0;
    while (media_free_q.size() == frees && waited < 20) begin
      tick();
      waited++;
    end
    check(media_free_q.size() == frees + 1, $sformatf(
          "round %0d: %0d slots freed, expected one", round, media_free_q.size() - frees));
    waited = 0;
    while (u_host.tx_credits[ClassRequest] != limits[ClassRequest] && waited < 400) begin
      tick();
      waited++;
      check(u_host.tx_credits[ClassRequest] <= limits[ClassRequest], $sformatf(
            "round %0d: host holds %0d request credits, above the limit", round,
            u_host.tx_credits[ClassRequest]));
    end
    check(u_host.tx_credits[ClassRequest] == limits[ClassRequest], $sformatf(
          "round %0d: host holds %0d request credits, the limit is %0d", round,
          u_host.tx_credits[ClassRequest], limits[ClassRequest]));
    distance = free_to_flit(media_free_q[$]);
    if (distance >= 0 && distance < 8) seen[distance]++;
    cycles(20);
  end
  phases = 0;
  foreach (seen[i]) if (seen[i] > 0) phases++;
  $display("note: frees at 0 to 7 cycles before a flit start: %p", seen);
  check(seen[1] > 0 && seen[2] > 0 && seen[3] > 0 && seen[4] > 0, $sformatf(
        "frees did not cover every cycle of a flit period: %p", seen));

  // frees in consecutive cycles around a limit commit
  for (int round = 0; round < 16; round++) begin
    int target[NumClasses];
    int frees;
    target = round % 2 == 0 ? shrunk : limits;
    repeat (12) host_send(ClassRequest, random_slot_data());
    while (u_host.tx_backlog() > 0) tick();
    cycles(100);
    for (int c = 0; c < NumClasses; c++) apb_write(RegLimit + 12'(4 * c), 32'(target[c]));
    u_model.repartition(target);
    frees = media_free_q.size();
    apb_write(RegCommand, CommandCommit);
    cycles(round / 2 % 8);
    u_media.set_request_pace(PaceAlways);
    cycles(4);
    u_media.set_request_pace(PaceNever);
    check(media_free_q.size() >= frees + 3, $sformatf(
          "round %0d: only %0d slots freed around the commit", round, media_free_q.size() - frees));
    wait_commit_applied();
    for (int c = 0; c < NumClasses; c++) apb_check(RegActiveLimit + 12'(4 * c), target[c]);

    // both classes that changed get traffic, so the shrinking one can finish
    repeat (24) begin
      host_send(ClassRequest, random_slot_data());
      host_send(ClassResponse, random_slot_data());
    end
    u_media.set_request_pace(PaceAlways);
    wait_repartition_done("limit commit");
    drain_both_ways();
    check_quiet_credits(target, $sformatf("round %0d", round));
    u_media.set_request_pace(PaceNever);
  end
  u_media.set_request_pace(PaceAlways);
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

// sync restart rule

// The host's first NOP or payload flit after leaving sync is lost. Alone, it
// reaches a block that already left on the host's acknowledge, which takes it
// as a CRC error. With every control flit of the host that carries the
// acknowledge lost too, the block is still in sync and drops it, and the next
// host flit comes at a sequence it was not announced, so it restarts. Either
// way the second fence lies at the last host control flit the block held, and
// every slot of the host's new activation is poisoned.
task automatic sync_first_flit_lost(bit payload);
  wait_link_up("first flit after resync lost");
  full_load();
  cycles(2000);
  for (int round = 0; round < 2; round++) begin
    bit acks_lost;
    int poisoned_before;
    int dropped_before;
    int fences_before;
    int host_episodes_before;
    int sent_from;
    int lost;
    int held;
    logic [31:0] episodes_before;
    acks_lost = round == 1;
    apb_read(RegCountEpisodes, episodes_before);
    poisoned_before = u_host.poisoned_q.size();
    dropped_before = u_model.dropped_meta.size();
    fences_before = fence_seq_q.size();
    host_episodes_before = u_host.episodes;

    block_fence_slow(1'b1);
    u_host.inject_bad_crc_next();
    wait_host_state(fer_tb_pkg::LINK_SYNC, "first episode");
    host_traffic_on = 1'b0;
    u_host.tx_slot_q.delete();
    if (payload) repeat (6) host_send_random();
    u_host.corrupt_tx_kinds = payload ? KindPayloadMask : KindNopMask;
    u_host.corrupt_tx_count = 1;
    u_host.corrupt_ack = acks_lost;
    apb_write(RegCauseLog, 32'h1);
    wait_fences(fences_before + 1, "first episode");
    block_fence_slow(1'b0);
    wait_host_state(LINK_ACTIVE, "host leaving");
    sent_from = u_host.sent_flit_q.size();

    wait_sent_not_control(sent_from, lost, "first flit after resync");
    u_host.corrupt_ack = 1'b0;
    host_traffic_on = 1'b1;
    if (lost < 0) continue;
    held = last_good_control(lost);
    check(!sent_good(lost) && sent_fields(lost).kind == (payload ? FlitPayload : FlitNop)
          && !sent_fields(lost).viral && sent_fields(lost - 1).kind == FlitControl, $sformatf(
          "round %0d: the host's first flit after resync was not a lost %s flit", round,
          payload ? "payload" : "NOP"));
    check(acks_lost == (held < lost - 1), $sformatf(
          "round %0d: last good control flit %0d, first flit after resync %0d", round, held, lost));
    u_model.expect_trigger(held + 1, held + 1);
    wait_fences(fences_before + 2, "after the lost flit");
    wait_link_up("resync after the lost flit");
    cycles(50);

    check(fence_seq_q.size() == fences_before + 2, $sformatf(
          "round %0d: %0d fences, expected the episode and one more", round,
          fence_seq_q.size() - fences_before));
    if (fence_seq_q.size() == fences_before + 2)
      check(fence_seq_q[$] == sent_fields(held).seq, $sformatf(
            "round %0d: second fence at %0d, the last host control flit held was %0d", round,
            fence_seq_q[$], sent_fields(held).seq));
    check(u_host.episodes == host_episodes_before + 2, $sformatf(
          "round %0d: host saw %0d episodes, expected 2", round, u_host.episodes -
          host_episodes_before));
    check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
    check_cause(acks_lost ? CauseSequence : CauseCrcError, $sformatf("round %0d", round));
    if (payload)
      check(u_model.dropped_meta.size() > dropped_before, $sformatf(
            "round %0d: no host slot was dropped", round));
    check_poisoned(poisoned_before, dropped_before);
    cycles(1500);
  end
endtask

task automatic test_sync_nop_lost();
  sync_first_flit_lost(1'b0);
endtask

task automatic test_sync_payload_lost();
  sync_first_flit_lost(1'b1);
endtask

// Control flits are lost at both ends in one resync. In the first round the
// block loses every host control flit with the acknowledge set and the host
// loses the block's first three, so the host leaves late and the block
// restarts on the host's first flit. In the second the host loses every block
// control flit with the acknowledge set and the block loses the host's first
// three, so the block leaves, the host restarts in sync, and the block is
// contained by the host's viral flits with its last clean sequence past the
// host's payload stop.
task automatic test_sync_both_lost();
  wait_link_up("control flits lost at both ends");
  full_load();
  cycles(2000);
  for (int round = 0; round < 2; round++) begin
    bit block_restarts;
    int poisoned_before;
    int dropped_before;
    int fences_before;
    int host_episodes_before;
    int sent_from;
    int first;
    int expected_index;
    seq_t stop;
    logic [31:0] episodes_before;
    block_restarts = round == 0;
    apb_read(RegCountEpisodes, episodes_before);
    poisoned_before = u_host.poisoned_q.size();
    dropped_before = u_model.dropped_meta.size();
    fences_before = fence_seq_q.size();
    host_episodes_before = u_host.episodes;

    if (block_restarts) begin
      block_fence_slow(1'b1);
      u_host.corrupt_ack = 1'b1;
      u_host.lose_rx_ack_count = 3;
    end else begin
      u_host.fence_delay = FenceSlowCycles;
      u_host.lose_rx_ack_count = -1;
      u_host.corrupt_ack_count = 3;
    end
    u_host.inject_bad_crc_next();
    wait_host_episodes(host_episodes_before + 1, "first episode");
    stop = u_host.stop_seq;
    wait_fences(fences_before + 1, "first episode");
    block_fence_slow(1'b0);
    wait_host_state(fer_tb_pkg::LINK_SYNC, "first episode");
    apb_write(RegCauseLog, 32'h1);

    if (block_restarts) begin
      wait_host_state(LINK_ACTIVE, "host leaving");
      sent_from = u_host.sent_flit_q.size();
      wait_sent_not_control(sent_from, first, "host leaving");
      u_host.corrupt_ack = 1'b0;
      check(u_host.lose_rx_ack_count == 0, $sformatf(
            "the host left with %0d block acknowledges still to lose", u_host.lose_rx_ack_count));
      if (first < 0) continue;
      expected_index = last_good_control(first) + 1;
      check(expected_index < first, "no host control flit with the acknowledge was lost");
    end else begin
      int waited;
      waited = 0;
      while (u_host.episodes < host_episodes_before + 2 && waited < ProtocolWait) begin
        tick();
        waited++;
      end
      u_host.lose_rx_ack_count = 0;
      check(u_host.corrupt_ack_count == 0 && u_host.last_trigger == "sequence after resync",
            $sformatf("host did not restart in sync after losing acknowledges (%0d left, %s)",
                      u_host.corrupt_ack_count, u_host.last_trigger));
      wait_sent_not_control(u_host.sent_flit_q.size(), first, "host restart");
      if (first < 0) continue;
      expected_index = first;
    end
    u_model.expect_trigger(expected_index, expected_index);
    wait_fences(fences_before + 2, "second fence");
    u_host.fence_delay = 0;
    wait_link_up("resync after losses at both ends");
    cycles(50);

    check(fence_seq_q.size() == fences_before + 2, $sformatf(
          "round %0d: %0d fences, expected 2", round, fence_seq_q.size() - fences_before));
    if (fence_seq_q.size() == fences_before + 2) begin
      check(fence_seq_q[$] == sent_fields(expected_index - 1).seq, $sformatf(
            "round %0d: second fence at %0d, expected %0d", round, fence_seq_q[$], sent_fields(
            expected_index - 1).seq));
      if (!block_restarts)
        check(at_or_past(fence_seq_q[$], stop), $sformatf(
              "second fence at %0d is not past the host's payload stop %0d", fence_seq_q[$], stop));
    end
    check(u_host.episodes == host_episodes_before + 2, $sformatf(
          "round %0d: host saw %0d episodes, expected 2", round, u_host.episodes -
          host_episodes_before));
    check_counter(RegCountEpisodes, episodes_before + 2, "episodes");
    check_cause(block_restarts ? CauseSequence : CauseViral, $sformatf("round %0d", round));
    check_poisoned(poisoned_before, dropped_before);
    cycles(1500);
  end
endtask

// The block is left in sync by lost acknowledges, so it restarts on the
// host's first flit, and a new trigger meets that restart: the host's own
// software request or one written to the block, at offsets of 0 to 54 and 0
// to 27 cycles after the host leaves sync. A request to the block while it is not active
// has no effect. Each containment gives one fence, the link comes back, and
// the host poisons exactly what the block dropped. The request to the block
// is written only until the restart's fence is accepted, because the
// reference model cannot tell which host flits a trigger of the block drops
// when it comes after the restart's resync and before the host leaves it.
task automatic test_sync_restart_trigger();
  int met;
  int host_first;
  wait_link_up("restart meeting a new trigger");
  full_load();
  cycles(2000);
  met = 0;
  host_first = 0;
  for (int round = 0; round < 20; round++) begin
    bit at_host;
    int offset;
    int poisoned_before;
    int dropped_before;
    int fences_before;
    int host_episodes_before;
    int sent_from;
    int first;
    int held;
    int fences;
    bit block_viral;
    bit host_after_restart;
    int expected;
    logic [31:0] episodes_before;
    at_host = round % 2 == 0;
    offset = (at_host ? 6 : 3) * (round / 2);
    apb_read(RegCountEpisodes, episodes_before);
    poisoned_before = u_host.poisoned_q.size();
    dropped_before = u_model.dropped_meta.size();
    fences_before = fence_seq_q.size();
    host_episodes_before = u_host.episodes;

    block_fence_slow(1'b1);
    u_host.corrupt_ack = 1'b1;
    u_host.inject_bad_crc_next();
    wait_host_state(fer_tb_pkg::LINK_SYNC, "first episode");
    wait_fences(fences_before + 1, "first episode");
    block_fence_slow(1'b0);
    wait_host_state(LINK_ACTIVE, "host leaving");
    sent_from = u_host.sent_flit_q.size();
    u_host.corrupt_ack = 1'b0;
    cycles(offset);
    block_viral = 1'b1;
    host_after_restart = 1'b0;
    if (at_host) begin
      host_after_restart = host_active() && u_host.episodes == host_episodes_before + 2;
      u_host.force_viral();
    end else if (fence_seq_q.size() < fences_before + 2) begin
      u_apb.write(RegCommand, CommandContain, '1, 3'b000, 1'b0);
      block_viral = viral;
      sync();
      repeat (4) begin
        tick();
        block_viral &= viral;
      end
    end else begin
      $display("note: round %0d, restart fenced before the request, none written", round);
    end
    cycles(100);
    wait_link_up("resync after the restart");
    cycles(50);

    fences = fence_seq_q.size() - fences_before;
    first = first_sent_not_control(sent_from);
    held = first < 0 ? -1 : last_good_control(first);
    $display("note: round %0d, %s trigger %0d cycles after the host left, %0d fences, host cause %s",
             round, at_host ? "host" : "block", offset, fences, u_host.last_trigger);
    // a trigger taken after the restart's resync is an episode of its own
    expected = at_host ? (host_after_restart ? 3 : 2) : (block_viral ? 2 : 3);
    check(fences == expected || (at_host && !host_after_restart && fences == 1), $sformatf(
          "round %0d: %0d fences, expected %0d", round, fences, expected));
    check_counter(RegCountEpisodes, episodes_before + fences, "episodes");
    if (fences >= 2 && held >= 0)
      check(fence_seq_q[fences_before+1] == sent_fields(held).seq, $sformatf(
            "round %0d: fence of the restart at %0d, the last host control flit held was %0d",
            round, fence_seq_q[fences_before+1], sent_fields(held).seq));
    if (at_host && fences == 2 && u_host.last_trigger == "software request") met++;
    if (at_host && fences == 1) host_first++;
    check_poisoned(poisoned_before, dropped_before);
    cycles(1000);
  end
  $display("note: %0d rounds with the host's trigger meeting the restart, %0d ahead of it", met,
           host_first);
  check(met > 0, "no round in which the block restarted and the host triggered on its own");
endtask

// Every host control flit with the acknowledge set is lost for 20,000
// cycles, so the block restarts containment in each resync in which it holds
// a host message, on the host's first flit after it. Each restart gives one
// fence and one cause, and the link comes back once the losses stop.
task automatic test_sync_restart_repeated();
  int poisoned_before;
  int dropped_before;
  int fences_before;
  int fences;
  logic [31:0] episodes_before;
  wait_link_up("repeated restarts");
  full_load();
  cycles(2000);
  apb_read(RegCountEpisodes, episodes_before);
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  fences_before = fence_seq_q.size();
  u_host.corrupt_ack = 1'b1;
  u_host.inject_bad_crc_next();
  cycles(20_000);
  u_host.corrupt_ack = 1'b0;
  cycles(100);
  wait_link_up("resync after the losses");
  cycles(50);
  fences = fence_seq_q.size() - fences_before;
  $display("note: %0d fences, %0d restarts seen by the model", fences, u_model.restarts);
  check(fences >= 20, $sformatf("only %0d fences in 20,000 cycles of restarts", fences));
  check_counter(RegCountEpisodes, episodes_before + fences, "episodes");
  check_poisoned(poisoned_before, dropped_before);
  cycles(2000);
endtask

task automatic run_protocol_test();
  case (test_name)
    "restart_before_leaving": test_restart_before_leaving();
    "clean_past_stop": test_clean_past_stop();
    "unaligned_switch": test_unaligned_switch();
    "free_at_boundary": test_free_at_boundary();
    "sync_nop_lost": test_sync_nop_lost();
    "sync_payload_lost": test_sync_payload_lost();
    "sync_both_lost": test_sync_both_lost();
    "sync_restart_trigger": test_sync_restart_trigger();
    "sync_restart_repeated": test_sync_restart_repeated();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
endtask
