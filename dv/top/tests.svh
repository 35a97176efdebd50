import fer_tb_pkg::LINK_ACTIVE;

string test_name;
int errors;
longint watchdog_cycles;

// glue state
int sent_seen;
int recv_seen;
int unsigned lock_losses_seen;
int slot_seen;
fer_tb_pkg::sent_flit_t sent_by_seq[SeqSpace];
longint tx_cycle_q[$];
logic [7:0] rx_map;
logic [7:0] tx_map;
bit switch_watch;
logic [7:0] switch_target;
longint grant_cycle;
longint module_switch_cycle;
bit host_switch_seen;
fer_tb_pkg::sent_flit_t host_switch_flit;
bit becoming_active;
bit watch_bad_returns;
int bad_flit_returns;
int module_requests_seen;
int module_grants_seen;

// host traffic
bit host_traffic_on;
int host_backlog_target;
int host_class_backlog;
int host_rate_percent;
int host_sent_slots;

// measurements
int rx_latency_samples;
int rx_latency_corrected_samples;
int rx_latency_min;
int rx_latency_max;
int rx_latency_corrected_min;
int rx_latency_corrected_max;
int rx_latency_missed;
int tx_latency_samples;
int tx_latency_max;
bit offer_open;
longint offer_start;
longint last_delivery;
bit viral_watch;
bit viral_watch_armed;
fer_tb_pkg::sent_flit_t viral_bad_flit;
longint viral_latency;
longint viral_window_first;
longint viral_window_last;
bit occupancy_on;
int occupancy_host_slots;
int occupancy_host_flits;
int occupancy_module_slots;
int occupancy_module_flits;
longint loop_start[NumClasses][$];
bit loop_on;
int loop_samples;
longint loop_total;
longint loop_min;
longint loop_max;
int loop_unmatched;

// falling edge of the last glue pass, so the test thread can follow it
longint glue_cycle = -1;

function automatic void fail(string text);
  errors++;
  $error("tb: %s", text);
endfunction

function automatic void check(bit condition, string text);
  if (!condition) fail(text);
endfunction

function automatic void measure(string name, real value);
  $display("MEASURE %s %0.3f", name, value);
endfunction

function automatic bit host_active();
  return u_host.state == LINK_ACTIVE;
endfunction

// host credits, counting slots of flits it has built but not yet sent, the
// reserved type of a protocol error included
function automatic void host_credits(output int credits[NumClasses]);
  for (int c = 0; c < NumClasses; c++) credits[c] = u_host.tx_credits[c];
  foreach (u_host.tx_flight_q[i]) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.tx_flight_q[i].flit);
    for (int k = 0; k < SlotsPerFlit; k++)
    if (fields.slot_valid[k]) credits[fields.slot_class[k]]++;
  end
endfunction

// Every process of the testbench that steps the design's ports or the BFMs
// runs at the rising edge and drives with nonblocking assignments. The glue
// below and the test thread run at the falling edge, the test thread after
// the glue, so neither reads a value that another process changes in the
// same time step.
always @(negedge clk) begin
  becoming_active = host_active() && !u_model.host_is_active;
  u_model.set_host_state(host_active());
  if (becoming_active) foreach (loop_start[c]) loop_start[c].delete();

  while (sent_seen < u_host.sent_flit_q.size()) begin
    flit_t flit;
    flit_fields_t fields;
    flit   = u_host.sent_flit_q[sent_seen].flit;
    fields = decode_flit(flit);
    u_model.host_sent(flit);
    u_model.switch_host_flit(flit, u_host.sent_flit_q[sent_seen].map, tx_map);
    rx_map = u_host.sent_flit_q[sent_seen].map;
    if (switch_watch && !host_switch_seen && rx_map == switch_target) begin
      host_switch_seen = 1'b1;
      host_switch_flit = u_host.sent_flit_q[sent_seen];
    end
    if (switch_watch && grant_cycle < 0 && crc_good(flit) && fields.opcode == 4'd2)
      grant_cycle = longint'(u_host.sent_flit_q[sent_seen].first_cycle) - 1;
    sent_by_seq[fields.seq] = u_host.sent_flit_q[sent_seen];
    if (occupancy_on && fields.kind != FlitControl) begin
      occupancy_host_flits++;
      occupancy_host_slots += $countones(fields.slot_valid);
    end
    if (fields.kind == FlitPayload)
      for (int k = 0; k < SlotsPerFlit; k++)
      if (fields.slot_valid[k] && fields.slot_class[k] < NumClasses)
        loop_start[fields.slot_class[k]].push_back(
            longint'(u_host.sent_flit_q[sent_seen].first_cycle));
    if (watch_bad_returns && !crc_good(flit)) begin
      watch_bad_returns = 1'b0;
      for (int c = 0; c < NumClasses; c++) bad_flit_returns += fields.credit_return[c];
    end
    if (viral_watch && !viral_watch_armed && !crc_good(flit)) begin
      viral_watch_armed = 1'b1;
      viral_bad_flit = u_host.sent_flit_q[sent_seen];
    end
    sent_seen++;
  end

  while (recv_seen < u_host.recv_flit_q.size()) begin
    flit_t flit;
    flit_fields_t fields;
    bit clean;
    flit = u_host.recv_flit_q[recv_seen].flit;
    fields = decode_flit(flit);
    clean = u_host.recv_flit_q[recv_seen].verdict != fer_tb_pkg::VERDICT_UNCORRECTABLE
          && u_host.recv_flit_q[recv_seen].verdict != fer_tb_pkg::VERDICT_CRC;
    u_model.module_flit(flit, clean, u_host.recv_flit_q[recv_seen].accepted);
    if (u_host.rx_map != 0) tx_map = u_host.rx_map;
    if (clean) u_model.switch_module_flit(flit, tx_map, rx_map);
    if (clean && fields.opcode == 4'd1) module_requests_seen++;
    if (clean && fields.opcode == 4'd2) module_grants_seen++;
    if (switch_watch && clean && grant_cycle < 0 && fields.opcode == 4'd2)
      grant_cycle = u_timing.tx_first_word(flit, tx_map);
    if (switch_watch && clean && module_switch_cycle < 0 && tx_map == switch_target)
      module_switch_cycle = u_timing.tx_first_word(flit, tx_map);
    // Slots reach rx_slot_q in the order their flits were accepted, so their
    // send cycles queue up here rather than in a table by sequence, which a
    // slot held in the host's buffer across a wrap would read stale.
    if (u_host.recv_flit_q[recv_seen].accepted && fields.kind == FlitPayload)
      repeat ($countones(fields.slot_valid))
      tx_cycle_q.push_back(u_timing.tx_first_word(flit, tx_map));
    if (occupancy_on && clean && fields.kind != FlitControl) begin
      occupancy_module_flits++;
      occupancy_module_slots += $countones(fields.slot_valid);
    end
    if (viral_watch_armed && clean && fields.viral) viral_seen(flit);
    if (u_host.recv_flit_q[recv_seen].accepted && fields.kind != FlitControl)
      credit_loop_returns(fields, longint'(u_host.recv_flit_q[recv_seen].cycle));
    recv_seen++;
  end
  if (u_host.lock_losses != lock_losses_seen) begin
    lock_losses_seen = u_host.lock_losses;
    u_model.module_lanes_lost();
  end

  while (slot_seen < u_host.rx_slot_q.size()) begin
    fer_tb_pkg::slot_t got;
    slot_t slot;
    longint accepted;
    longint sent;
    got = u_host.rx_slot_q[slot_seen];
    slot = '{got.cls, got.data, got.meta, got.seq};
    accepted = u_model.host_slot(slot);
    sent = tx_cycle_q.size() > 0 ? tx_cycle_q.pop_front() : -1;
    if (accepted >= 0 && sent >= accepted) begin
      int latency;
      latency = int'(sent - accepted);
      tx_latency_samples++;
      if (latency > tx_latency_max) tx_latency_max = latency;
    end
    slot_seen++;
  end

  if (host_active() && (becoming_active || (rst_n && !viral))) begin
    int credits[NumClasses];
    host_credits(credits);
    u_model.check_credits(credits, becoming_active);
  end

  // Receive latency, from the pins of the last lane to the first offer of the
  // flit. The request pins seen here are those the next rising edge samples,
  // and the timing monitor's cycle already counts that edge.
  if (!rst_n) begin
    offer_open = 1'b0;
  end else begin
    if (media_req_valid && !offer_open) begin
      offer_open  = 1'b1;
      offer_start = u_timing.cycle;
      if (first_slot_of_flit(media_req_seq, media_req_data)) rx_latency_sample(media_req_seq);
    end
    if (media_req_valid && media_req_ready) begin
      offer_open = 1'b0;
      last_delivery = u_timing.cycle;
    end
  end

  // host traffic: a backlog kept at its target, in total or per class, or
  // slots at a random rate
  if (host_traffic_on && host_active()) begin
    if (host_class_backlog > 0) begin
      for (int c = 0; c < NumClasses; c++)
      while (u_host.tx_class_backlog(c) < host_class_backlog) host_send_slot(class_t'(c));
    end else if (host_backlog_target > 0) begin
      while (u_host.tx_backlog() < host_backlog_target) host_send_random();
    end else if ($urandom_range(99) < host_rate_percent) begin
      host_send_random();
    end
  end

  glue_cycle = u_timing.cycle;
end

// Credit loop of the host's sender: each credit returned for a class closes
// the oldest slot of that class still open, from the cycle its flit's first
// word left the host to the cycle the returning flit arrived.
function automatic void credit_loop_returns(flit_fields_t fields, longint arrival);
  for (int c = 0; c < NumClasses; c++)
  repeat (fields.credit_return[c]) begin
    longint loop;
    if (loop_start[c].size() == 0) begin
      if (loop_on) loop_unmatched++;
      continue;
    end
    loop = arrival - loop_start[c].pop_front();
    if (!loop_on) continue;
    loop_samples++;
    loop_total += loop;
    if (loop < loop_min) loop_min = loop;
    if (loop > loop_max) loop_max = loop;
  end
endfunction

// The table by sequence holds the latest host flit of each sequence, so a
// slot that waited in the block across a wrap matches no entry and is not
// sampled.
function automatic bit first_slot_of_flit(seq_t seq, logic [SlotDataBits-1:0] data);
  return sent_by_seq[seq].seq == seq && flit_slot(sent_by_seq[seq].flit, 0).data == data;
endfunction

function automatic void rx_latency_sample(seq_t seq);
  longint first;
  int latency;
  bit corrected;
  first = u_timing.rx_last_word(sent_by_seq[seq].first_word, sent_by_seq[seq].map);
  if (first < 0) begin
    rx_latency_missed++;
    return;
  end
  if (last_delivery >= first) return;
  latency = int'(u_timing.cycle - first);
  corrected = !u_timing.rx_words_intact(sent_by_seq[seq].flit, sent_by_seq[seq].first_word,
                                        sent_by_seq[seq].map);
  if (corrected) begin
    rx_latency_corrected_samples++;
    if (latency < rx_latency_corrected_min) rx_latency_corrected_min = latency;
    if (latency > rx_latency_corrected_max) rx_latency_corrected_max = latency;
  end else begin
    rx_latency_samples++;
    if (latency < rx_latency_min) rx_latency_min = latency;
    if (latency > rx_latency_max) rx_latency_max = latency;
  end
endfunction

function automatic void viral_seen(flit_t flit);
  longint bad_last;
  longint header_out;
  viral_watch_armed = 1'b0;
  viral_watch = 1'b0;
  bad_last = u_timing.rx_last_word(viral_bad_flit.first_word, viral_bad_flit.map);
  header_out = u_timing.tx_first_word(flit, tx_map);
  if (bad_last < 0 || header_out < 0) begin
    fail("viral latency: the bad flit or the first viral header was not found on the pins");
    viral_latency = -1;
    return;
  end
  viral_latency = header_out - bad_last;
  viral_window_first = bad_last;
  viral_window_last = header_out;
endfunction

task automatic host_send_random();
  logic [SlotDataBits-1:0] data;
  data = random_slot_data();
  host_send(class_t'($urandom_range(NumClasses - 1)), data);
endtask

task automatic host_send_slot(class_t cls);
  host_send(cls, random_slot_data());
endtask

task automatic host_send(class_t cls, logic [SlotDataBits-1:0] data);
  u_host.send_slot(cls, data, {16'hB0B0, 16'(test_seed()), 32'(host_sent_slots)});
  host_sent_slots++;
endtask

function automatic logic [SlotDataBits-1:0] random_slot_data();
  logic [SlotDataBits-1:0] data;
  for (int w = 0; w < SlotDataBits / 32; w++) data[32*w+:32] = $urandom();
  return data;
endfunction

function automatic int test_seed();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 0;
  return seed;
endfunction

// common steps

// lane skew up to the specification's 128 UI and a valid gap per lane
task automatic random_skew();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    u_to_module.set_skew(lane, $urandom_range(128));
    u_to_module.set_gap_phase(lane, $urandom_range(15));
    u_to_host.set_skew(lane, $urandom_range(128));
    u_to_host.set_gap_phase(lane, $urandom_range(15));
  end
endtask

// the test thread's step: the next falling edge, once the glue has run
task automatic sync();
  wait (glue_cycle == u_timing.cycle);
endtask

task automatic tick();
  @(negedge clk);
  sync();
endtask

task automatic cycles(int count);
  repeat (count) tick();
endtask

// register accesses return at a falling edge, which the glue may not have
// reached yet
task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = '1,
                         logic [2:0] prot = 3'b000, bit expect_error = 1'b0);
  u_apb.write(addr, data, strb, prot, expect_error);
  sync();
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                        input logic [2:0] prot = 3'b000, input bit expect_error = 1'b0);
  u_apb.read(addr, data, prot, expect_error);
  sync();
endtask

task automatic apb_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                         logic [2:0] prot = 3'b000);
  u_apb.read_check(addr, expected, mask, prot);
  sync();
endtask

task automatic wait_link_up(string what);
  int waited;
  waited = 0;
  while (!(host_active() && rst_n && !viral)) begin
    tick();
    waited++;
    if (waited > LinkUpCycles) begin
      fail($sformatf(
           "%s: link not up after %0d cycles (host state %s, viral %b)",
           what,
           LinkUpCycles,
           u_host.state.name(),
           viral
           ));
      return;
    end
  end
endtask

task automatic media_saturate(bit on);
  u_media.originate = on;
  u_media.set_response_pace(PaceAlways);
endtask

task automatic random_back_pressure();
  case ($urandom_range(
      2
  ))
    0: u_media.set_request_pace(PaceRandom, $urandom_range(90, 40));
    1: u_media.set_request_pace(PaceBursty, 50, $urandom_range(40, 4));
    default: u_media.set_request_pace(PaceAlways);
  endcase
  case ($urandom_range(
      2
  ))
    0: u_media.set_response_pace(PaceRandom, $urandom_range(90, 30));
    1: u_media.set_response_pace(PaceBursty, 50, $urandom_range(40, 4));
    default: u_media.set_response_pace(PaceAlways);
  endcase
  u_host.rx_drain_rate = $urandom_range(100, 50);
endtask

// stop the sources and wait until both directions are empty
task automatic drain_both_ways();
  int waited;
  host_traffic_on   = 1'b0;
  u_media.originate = 1'b0;
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  u_host.rx_drain_rate = 100;
  waited = 0;
  while (waited < DrainCycles && (u_model.pending_requests() > 0 || u_model.pending_host(
      0
  ) > 0 || u_host.tx_backlog() > 0 || u_media.offer_q.size() > 0 || commit_valid ||
      u_media.delivered != u_media.covered)) begin
    tick();
    waited++;
  end
  cycles(200);
endtask

task automatic finish_test();
  drain_both_ways();
  u_model.final_check();
  check(u_media.delivered == u_media.covered, $sformatf(
        "%0d delivered slots were never covered by a commit token",
        u_media.delivered - u_media.covered
        ));
  $display("summary: host sent %0d slots, media delivered %0d, host received %0d", host_sent_slots,
           u_model.delivered, u_model.received_host);
  $display("summary: %0d episodes, %0d fences, %0d cold fences, %0d tokens, %0d credit checks",
           u_model.episodes, u_model.fences, u_model.cold_fences, u_model.tokens,
           u_model.credit_checks);
  $display("summary: %0d response slots discarded, %0d lost at episode edges",
           u_model.discarded_rsp, u_model.lost_rsp);
  report_checks();
  if (errors == 0 && u_model.errors == 0 && u_apb.errors == 0 && u_invariant.errors == 0)
    $display("TEST PASSED");
  else
    $error(
        "test %s failed: %0d testbench, %0d model, %0d apb, %0d invariant errors",
        test_name,
        errors,
        u_model.errors,
        u_apb.errors,
        u_invariant.errors
    );
  $finish;
endtask

// What each checker compared in the run. A run in which the link came up
// must have run the credit checks of both directions, and every fence the
// model saw must also have been bounded by the invariant monitor.
function automatic void report_checks();
  $display("checks: %0d request slots, %0d host slots, %0d commit tokens, %0d fences bounded",
           u_model.delivered, u_model.received_host, u_model.tokens, u_invariant.fences_checked);
  $display("checks: %0d host credit, %0d block credit and %0d balance checks, %0d TX_CREDIT reads",
           u_model.credit_checks, u_invariant.credit_checks, u_invariant.balance_checks,
           u_invariant.credit_reads);
  $display("checks: %0d partner marker errors (%0d markers hit by bursts), %0d message errors",
           u_host.partner_errors, u_to_host.markers_hit, u_host.message_errors);
  if (u_model.host_activation > 0)
    check(u_model.credit_checks > 0 && u_invariant.credit_checks > 0
            && u_invariant.balance_checks > 0, "the link came up but a credit check never ran");
  check(u_model.fences == 0 || u_invariant.fences_checked > 0,
        "fences were accepted but the invariant monitor bounded none");
  check(u_host.message_errors == 0, $sformatf(
        "%0d resync messages of the block gave a next sequence other than their own plus one",
        u_host.message_errors));

  // A burst can leave a marker with a good check byte and a wrong lane.
  if (u_to_host.markers_hit == 0)
    check(u_host.partner_errors == 0, $sformatf(
          "%0d markers of the block gave another logical lane than the lane's rank in the map",
          u_host.partner_errors));
  else if (u_host.partner_errors > 0)
    $display("note: marker lane check not applied, %0d markers were hit by bursts",
             u_to_host.markers_hit);
endfunction

// tests

task automatic test_bringup();
  logic [31:0] data;
  apb_check(RegId, IdValue);
  apb_check(RegBuild, (SLOT_DEPTH << 16) | NUM_LANES);
  apb_check(RegLaneEnable, 32'(FullMap));
  for (int c = 0; c < NumClasses; c++)
    apb_check(RegActiveLimit + 12'(4 * c), default_limit(SLOT_DEPTH, c));
  apb_check(RegSwitchMargin, 8);
  apb_write(RegSwitchMargin, 32'h0000_3F10, 4'b0001, 3'b011);
  apb_check(RegSwitchMargin, 16, '1, 3'b111);
  apb_write(RegSwitchMargin, 32'h0000_0020, 4'b0000);
  apb_check(RegSwitchMargin, 16);
  apb_write(RegSwitchMargin, 8);
  apb_check(RegId | 12'h003, IdValue);
  apb_write(RegId, 32'h0, 4'hF, 3'b000, 1'b1);
  apb_check(RegId, IdValue);
  apb_read(12'hFFC, data, 3'b000, 1'b1);
  check(data == 0, $sformatf("read of an unmapped address returned %h", data));
  wait_link_up("bring-up");
  apb_check(RegLinkStatus, StateActive, 32'h0000_000F);
  check(u_media.cold_fences == 1, $sformatf("%0d cold fences at bring-up", u_media.cold_fences));
  check(u_model.episodes == 0, "containment during bring-up");
  u_media.set_request_pace(PaceRandom, 60);
  u_media.set_response_pace(PaceRandom, 60);
  repeat (40) begin
    u_media.queue_slot(u_media.new_slot(class_t'($urandom_range(NumClasses - 1)), 16'h0, 0));
    host_send_random();
    cycles($urandom_range(8));
  end
  cycles(2000);
  check(u_model.delivered == 40, $sformatf("%0d of 40 slots delivered", u_model.delivered));
  check(u_model.received_host == u_model.accepted_rsp, $sformatf(
        "%0d of %0d slots reached the host", u_model.received_host, u_model.accepted_rsp));
endtask

task automatic test_traffic(int slots);
  wait_link_up("traffic");
  media_saturate(1'b0);
  u_media.originate = 1'b1;
  host_traffic_on = 1'b1;
  host_backlog_target = 0;
  host_rate_percent = $urandom_range(90, 30);
  for (int phase = 0; phase < 8; phase++) begin
    random_back_pressure();
    while (host_sent_slots < (phase + 1) * slots / 8) cycles(100);
  end
  check(u_model.episodes == 0, $sformatf("%0d episodes without a trigger", u_model.episodes));
  drain_both_ways();
  for (int c = 0; c < NumClasses; c++) begin
    apb_check(RegCountRxSlots + 12'(4 * c), u_model.delivered_class[c]);
    apb_check(RegCountTxSlots + 12'(4 * c), u_model.received_class[c]);
  end
endtask

// Reset is released from unknown state, and every control output must stay
// known from then on through bring-up, a register access and a short burst
// of traffic.
task automatic test_reset_known();
  wait_link_up("reset known");
  apb_check(RegId, IdValue);
  host_traffic_on = 1'b1;
  host_rate_percent = 50;
  u_media.originate = 1'b1;
  while (host_sent_slots < 30) cycles(10);
endtask

// Sparse traffic in which every other round corrects a burst in the second
// word of each of the next three host flits, then the latency figures.
task automatic latency_rounds(int rounds);
  int width;
  int episodes_before;
  episodes_before = u_model.episodes;
  width = $countones(rx_map);
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceRandom, 10);
  u_media.originate = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    repeat ($urandom_range(3, 1)) host_send_random();
    if (round % 2 == 1) begin
      repeat (3) begin
        int index;
        fer_tb_pkg::sent_flit_t started;
        next_host_flit(index, started);
        u_to_module.inject_burst(physical_lane(started.map, $urandom_range(width - 1)),
                                 64 * (started.first_word + 1) + $urandom_range(7), $urandom_range(
                                 57, 1));
      end
    end
    cycles($urandom_range(60, 30));
  end
  u_media.originate = 1'b0;
  measure("rx_latency_min", rx_latency_min);
  measure("rx_latency_max", rx_latency_max);
  measure("rx_latency_corrected_min", rx_latency_corrected_min);
  measure("rx_latency_corrected_max", rx_latency_corrected_max);
  measure("tx_accept_latency_max", tx_latency_max);
  check(rx_latency_samples >= rounds / 3, $sformatf(
        "only %0d receive latency samples", rx_latency_samples));
  check(rx_latency_corrected_samples >= rounds / 10, $sformatf(
        "only %0d receive latency samples with a correction", rx_latency_corrected_samples));
  check(
      rx_latency_min == 10 && rx_latency_max == 10 && rx_latency_corrected_min == 10
        && rx_latency_corrected_max == 10,
      $sformatf(
      "receive latency %0d to %0d, corrected %0d to %0d, the specification's figure is exactly 10",
      rx_latency_min,
      rx_latency_max,
      rx_latency_corrected_min,
      rx_latency_corrected_max
      ));
  check(tx_latency_samples >= rounds / 3, $sformatf(
        "only %0d accept latency samples", tx_latency_samples));
  check(tx_latency_max <= 6, $sformatf(
        "accept to first transmit word %0d, the limit is 6", tx_latency_max));
  check(u_model.episodes == episodes_before, $sformatf(
        "%0d episodes", u_model.episodes - episodes_before));
endtask

task automatic test_latency();
  wait_link_up("latency");
  disable_lane_health();
  latency_rounds(300);
endtask

task automatic test_throughput();
  real host_share;
  real module_share;
  wait_link_up("throughput");
  u_media.set_request_pace(PaceAlways);
  media_saturate(1'b1);
  u_host.class_bypass = 1'b1;
  host_traffic_on = 1'b1;
  host_class_backlog = 16;
  u_host.rx_drain_rate = 100;
  cycles(2000);
  occupancy_on = 1'b1;
  loop_on = 1'b1;
  cycles(20000);
  occupancy_on = 1'b0;
  loop_on = 1'b0;
  host_share = 100.0 * occupancy_host_slots / (SlotsPerFlit * occupancy_host_flits);
  module_share = 100.0 * occupancy_module_slots / (SlotsPerFlit * occupancy_module_flits);
  measure("occupancy_to_module_percent", host_share);
  measure("occupancy_from_module_percent", module_share);
  measure("credit_loop_mean_cycles", loop_samples > 0 ? real'(loop_total) / loop_samples : -1.0);
  measure("credit_loop_min_cycles", loop_min);
  measure("credit_loop_max_cycles", loop_max);
  check(occupancy_host_flits > 1000 && occupancy_module_flits > 1000, "too few flits measured");
  check(loop_samples > 1000 && loop_unmatched == 0, $sformatf(
        "%0d credit loop samples, %0d returns with no slot sent", loop_samples, loop_unmatched));
  check(module_share >= 96.0, $sformatf(
        "%0.1f%% of transmitted slots carry payload, the target is 96%%", module_share));
  if (SLOT_DEPTH >= 128)
    check(host_share >= 96.0, $sformatf(
          "%0.1f%% of received slots carry payload, the target is 96%%", host_share));
  else
    $display(
        "note: %0d-entry build, %0.1f%% measured, the specification expects near 76%%",
        SLOT_DEPTH,
        host_share
    );
endtask

task automatic test_contain(string kind);
  int episodes_before;
  int poisoned_before;
  int dropped_before;
  wait_link_up("containment");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles(3000);
  episodes_before = u_model.episodes;
  poisoned_before = u_host.poisoned_q.size();
  dropped_before = u_model.dropped_meta.size();
  viral_watch = 1'b1;
  case (kind)
    "crc": u_host.inject_bad_crc_next();
    "sequence": u_host.skip_seq_next();
    "protocol": u_host.send_protocol_error_next();
    default: $fatal(1, "unknown containment kind %s", kind);
  endcase
  cycles(100);
  wait_link_up("resync");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one trigger", u_model.episodes - episodes_before));
  check(u_model.fences == 1, $sformatf("%0d fences", u_model.fences));
  cycles(50);
  check_poisoned(poisoned_before, dropped_before);
  case (kind)
    "crc": check_error_log(VerdictCrc);
    "sequence": check_error_log(VerdictSequence);
    default: check_error_log(VerdictProtocol);
  endcase
  cycles(3000);
  check(u_model.episodes == episodes_before + 1, "containment again after resync");
  if (kind == "crc") begin
    measure($sformatf("viral_latency_x%0d", $countones(rx_map)), viral_latency);
    check(viral_latency >= 0 && viral_latency <= 16, $sformatf(
          "viral %0d cycles after the bad flit, the limit is 16", viral_latency));
  end
endtask

task automatic test_reset();
  int dropped_before;
  int poisoned_before;
  int lost_before;
  wait_link_up("bring-up");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 8;
  random_back_pressure();
  u_media.commit_delay_min = 20;
  u_media.commit_delay_max = 80;
  cycles($urandom_range(4000, 2000));

  // writes are left uncommitted, and every port is offered a transfer in the
  // first cycle after reset
  dropped_before = u_media.dropped;
  poisoned_before = u_host.poisoned_q.size();
  lost_before = u_model.dropped_meta.size();
  u_media.set_request_pace(PaceAlways);
  u_media.set_response_pace(PaceAlways);
  rst_n <= 1'b0;
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  u_media.commit_eager = 1'b1;
  cycles($urandom_range(20, 3));
  rst_n <= 1'b1;
  fork
    u_apb.read_check(RegId, IdValue);
  join_none

  // The ports are read at the first rising edge out of reset, before any
  // nonblocking assignment of that edge, so they are what the block samples.
  @(posedge clk);
  check(
      psel === 1'b1 && penable === 1'b0 && media_rsp_valid === 1'b1 && media_req_ready === 1'b1
        && commit_ready === 1'b1,
      "not every port was offered a transfer in the first cycle");
  tick();
  u_media.commit_eager = 1'b0;
  check(pready === 1'b1, "the APB access of the first cycle after reset waited");
  wait_link_up("bring-up after reset");
  check(u_model.cold_fences == 2, $sformatf(
        "%0d cold fences over two bring-ups", u_model.cold_fences));
  check(u_media.dropped > dropped_before, "no uncommitted write was left at the reset");
  cycles(50);
  check_cold_poisoned(poisoned_before, lost_before);
  random_back_pressure();
  cycles(4000);
endtask

task automatic test_flush_stall();
  wait_link_up("bring-up");
  u_media.flush_stall = 1'b1;
  u_media.originate = 1'b1;
  host_traffic_on = 1'b1;
  host_backlog_target = 8;
  cycles(10000);
  check(u_media.writes.size() > 500, $sformatf(
        "only %0d slots delivered behind flushes", u_media.writes.size()));
  $display("note: longest stall behind a flush %0d cycles", u_media.max_stall);
endtask

// Waits for the host to start a flit that is not the last before a marker,
// so that a burst placed at its end does not reach the marker.
task automatic next_host_flit(output int index, output fer_tb_pkg::sent_flit_t started);
  do begin
    int count;
    count = u_host.tx_flits_started;
    while (u_host.tx_flits_started == count) tick();
    started = u_host.tx_started;
    index   = u_host.tx_flits_started - 1;
  end while (started.position == 63);
endtask

task automatic test_skew();
  wait_link_up("skew");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 0;
  host_rate_percent = 80;
  random_back_pressure();
  cycles(15000);
  check(u_model.episodes == 0, $sformatf("%0d episodes under skew alone", u_model.episodes));
endtask

// correctable bursts, random ones and then ones straddling two flits
task automatic test_burst();
  logic [31:0] corrected_before[NUM_LANES];
  int corrected_expected[NUM_LANES];
  int index;
  fer_tb_pkg::sent_flit_t started;
  int width;
  wait_link_up("burst");
  disable_lane_health();
  width = $countones(rx_map);
  u_media.originate = 1'b1;
  host_traffic_on = 1'b1;
  host_backlog_target = 0;
  host_rate_percent = 70;
  random_back_pressure();
  u_to_module.set_random_bursts(40, rx_map);
  cycles(8000);
  u_to_module.set_random_bursts(0, '0);
  cycles(200);
  check(u_to_module.random_bursts > 50, $sformatf(
        "only %0d random bursts", u_to_module.random_bursts));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    apb_read(RegCountCorrected + 12'(4 * lane), corrected_before[lane]);
    corrected_expected[lane] = 0;
  end

  // each burst corrects one symbol per byte it touches, on its own physical lane
  repeat (20) begin
    int lane;
    int head;
    int length;
    longint start;
    next_host_flit(index, started);
    lane   = physical_lane(started.map, $urandom_range(width - 1));
    head   = $urandom_range(56, 1);
    length = $urandom_range(57, head + 1);
    start  = 64 * (started.first_word + words_per_lane(width)) - head;
    u_to_module.inject_burst(lane, start, length);
    corrected_expected[lane] += int'((start + length - 1) / 8 - start / 8 + 1);
    cycles($urandom_range(120, 60));
  end
  cycles(500);
  check(u_model.episodes == 0, $sformatf("%0d episodes for correctable bursts", u_model.episodes));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    logic [31:0] count;
    apb_read(RegCountCorrected + 12'(4 * lane), count);
    check(count - corrected_before[lane] == corrected_expected[lane], $sformatf(
          "lane %0d counted %0d corrected symbols for bursts touching %0d bytes",
          lane,
          count - corrected_before[lane],
          corrected_expected[lane]
          ));
  end
endtask

// two lanes hit in one word of one flit
task automatic test_uncorrectable();
  int index;
  fer_tb_pkg::sent_flit_t started;
  int episodes_before;
  wait_link_up("uncorrectable");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles(3000);
  episodes_before = u_model.episodes;
  next_host_flit(index, started);
  u_model.expect_trigger(index, index);
  for (int lane = 0; lane < 2; lane++)
    u_to_module.inject_burst(physical_lane(started.map, lane), 64 * (started.first_word + 1), 8);
  cycles(100);
  wait_link_up("resync");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one bad flit", u_model.episodes - episodes_before));
  check(u_model.fences == 1, $sformatf("%0d fences", u_model.fences));
  check_error_log(VerdictUncorrectable);
  cycles(3000);
endtask

// the host goes viral on its own
task automatic test_host_viral();
  wait_link_up("host viral");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles(3000);
  u_host.force_viral();
  cycles(100);
  wait_link_up("resync");
  check(u_model.episodes == 1, $sformatf("%0d episodes for one trigger", u_model.episodes));
  cycles(3000);
endtask

// a credit return lost with its flit comes back through the resync grant
task automatic test_credit_loss();
  int attempts;
  int grant;
  wait_link_up("credit loss");
  u_media.class_weight = '{1, 0, 0};
  u_media.answer_requests = 1'b0;
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 4;
  attempts = 0;
  bad_flit_returns = 0;
  while (bad_flit_returns == 0 && attempts < 20) begin
    u_host.rx_drain_rate = 0;
    cycles(400);
    u_host.rx_drain_rate = 100;
    cycles(2);
    watch_bad_returns = 1'b1;
    u_host.inject_bad_crc_next();
    cycles(100);
    wait_link_up("resync");
    attempts++;
  end
  check(bad_flit_returns > 0, "no corrupted flit carried a credit return");

  // with the host draining nothing, the module sends exactly its grant
  grant = u_host.rx_limit[ClassRequest];
  u_host.rx_drain_rate = 0;
  cycles(3000);
  check(u_host.rx_held[ClassRequest] == grant, $sformatf(
        "host holds %0d request slots with its drain stopped, its grant is %0d",
        u_host.rx_held[ClassRequest],
        grant
        ));
  u_host.rx_drain_rate = 100;
  u_media.class_weight = '{1, 1, 1};
  u_media.answer_requests = 1'b1;
  cycles(1000);
endtask

// software containment requests swept over the cycles after a full flit (R6)
task automatic test_soft_contain();
  wait_link_up("software containment");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles(2000);
  for (int offset = 0; offset < 12; offset++) begin
    int full;
    int episodes_before;
    episodes_before = u_model.episodes;

    // the request leaves the APB port offset cycles after a full flit leaves the host
    full = sent_seen;
    do
    tick();
    while (sent_seen == full || $countones(
        decode_flit(u_host.sent_flit_q[sent_seen-1].flit).slot_valid
    ) != 3);
    cycles(offset);
    apb_write(RegCommand, CommandContain);
    cycles(100);
    wait_link_up("resync");
    check(u_model.episodes == episodes_before + 1, $sformatf(
          "offset %0d: %0d episodes for one request", offset, u_model.episodes - episodes_before));
    cycles(500);
  end
  check(u_model.fences == 12, $sformatf("%0d fences for 12 requests", u_model.fences));
endtask

// The host poisons exactly the slots the block dropped, which it learns from
// the last clean sequence of the resync message.
task automatic check_poisoned(int poisoned_from, int dropped_from);
  logic [SlotMetaBits-1:0] poisoned[$];
  logic [SlotMetaBits-1:0] dropped [$];
  for (int i = poisoned_from; i < u_host.poisoned_q.size(); i++)
    poisoned.push_back(u_host.poisoned_q[i].slot.meta);
  for (int i = dropped_from; i < u_model.dropped_meta.size(); i++)
    dropped.push_back(u_model.dropped_meta[i]);
  poisoned.sort();
  dropped.sort();
  check(poisoned == dropped, $sformatf(
        "host poisoned %0d slots, the block dropped %0d", poisoned.size(), dropped.size()));
  measure("poisoned_slots", poisoned.size());
endtask

// A cold start poisons every transaction the host has outstanding, so each
// slot lost with the block's reset must be among them.
task automatic check_cold_poisoned(int poisoned_from, int lost_from);
  bit poisoned[logic [SlotMetaBits-1:0]];
  int missing;
  for (int i = poisoned_from; i < u_host.poisoned_q.size(); i++)
    poisoned[u_host.poisoned_q[i].slot.meta] = 1'b1;
  missing = 0;
  for (int i = lost_from; i < u_model.dropped_meta.size(); i++)
    if (!poisoned.exists(u_model.dropped_meta[i])) missing++;
  check(u_model.dropped_meta.size() > lost_from, "no slot was lost with the reset");
  check(missing == 0, $sformatf(
        "%0d of %0d slots lost with the reset were not poisoned at the host",
        missing,
        u_model.dropped_meta.size() - lost_from
        ));
  measure("poisoned_slots", u_host.poisoned_q.size() - poisoned_from);
endtask

// shadowed registers take effect at a flit boundary once committed
task automatic commit_shadow();
  logic [31:0] status;
  int reads;
  apb_write(RegCommand, CommandCommit);
  reads = 0;
  do begin
    apb_read(RegLinkStatus, status);
    reads++;
  end while (status[StatusCommitPending] && reads < 100);
  check(!status[StatusCommitPending], "shadow commit still pending after 100 reads");
  check(!status[StatusCommitRefused], "shadow commit refused");
endtask

// A test that injects correctable bursts for another purpose turns lane
// health off, because the bursts would otherwise degrade the link under it.
task automatic disable_lane_health();
  apb_write(RegHealthThreshold, 0);
  commit_shadow();
  apb_check(RegActiveHealthThreshold, 0);
endtask

// the first error is logged with its verdict and sequence
task automatic check_error_log(int verdict);
  logic [31:0] data;
  apb_read(RegErrorLog, data);
  check(data[0] && data[3:1] == 3'(verdict), $sformatf(
        "error log %h, expected a valid entry with verdict %0d", data, verdict));
  apb_read(RegCountEpisodes, data);
  check(data == u_model.episodes, $sformatf(
        "episode counter %0d, %0d episodes seen", data, u_model.episodes));
endtask

// Switches both directions to target, asked for by the host, by software
// through the registers or by the block's lane health, and returns the cycles from the grant until both
// directions carry flits on the new map, or -1.
localparam int SwitchByHost = 0;
localparam int SwitchBySoftware = 1;
localparam int SwitchByHealth = 2;

task automatic switch_link(logic [7:0] target, int source, output longint took);
  int waited;
  longint host_side;
  logic [31:0] switches_before;
  logic [31:0] data;
  took = -1;
  apb_read(RegCountSwitches, switches_before);
  switch_target = target;
  grant_cycle = -1;
  module_switch_cycle = -1;
  host_switch_seen = 1'b0;
  switch_watch = 1'b1;
  case (source)
    SwitchBySoftware: begin
      apb_write(RegRcfgMap, 32'(target));
      apb_write(RegCommand, CommandRcfg);
    end
    SwitchByHost: u_host.request_switch(target);
    default: ;
  endcase
  waited = 0;
  while (waited < 5000 && !(host_switch_seen && module_switch_cycle >= 0)) begin
    tick();
    waited++;
  end
  cycles(100);
  switch_watch = 1'b0;
  check(grant_cycle >= 0, $sformatf("no grant for the switch to %b", target));
  check(host_switch_seen && module_switch_cycle >= 0, $sformatf(
        "switch to %b not done in 5000 cycles (host sent on it %b, block sent on it %b)",
        target,
        host_switch_seen,
        module_switch_cycle >= 0
        ));
  if (grant_cycle >= 0 && host_switch_seen && module_switch_cycle >= 0) begin
    host_side = u_timing.rx_last_word(host_switch_flit.first_word, host_switch_flit.map);
    check(host_side >= 0, "first host flit on the new map not found on the receive pins");
    took = (host_side > module_switch_cycle ? host_side : module_switch_cycle) - grant_cycle;
  end

  // both sides settle on the map, and the block counts one switch
  waited = 0;
  do begin
    cycles(50);
    apb_read(RegLinkStatus, data);
    waited += 50;
  end while (data[StatusSwitch] && waited < 3000);
  check(!data[StatusSwitch], $sformatf("block still switching to %b", target));
  check(u_host.switch_state == fer_tb_pkg::SWITCH_IDLE, $sformatf(
        "host still in %s after the switch to %b", u_host.switch_state.name(), target));
  apb_check(RegMapStatus, {16'h0, target, target}, 32'h0000_FFFF);
  apb_check(RegCountSwitches, switches_before + 1);
endtask

// the host asks for a new map under full load, timed from the block's grant
task automatic test_degrade(logic [7:0] target);
  longint took;
  wait_link_up("degrade");
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles($urandom_range(3000, 1500));
  switch_link(target, 1'b0, took);
  if (took >= 0) begin
    measure("degrade_cycles", took);
    check(took <= 1000, $sformatf("switch done %0d cycles after the grant, the limit is 1000", took
          ));
  end
  check(u_model.episodes == 0, $sformatf("%0d episodes during the switch", u_model.episodes));
  cycles(3000);
endtask

// Viral latency with the bad flit timed so that a transmit marker and a PHY
// gap fall inside the window, the worst case of the budget.
task automatic viral_sweep_rounds(int min_attempts);
  int worst;
  bit covered;
  int attempt;
  int episodes_before;
  worst = -1;
  covered = 1'b0;
  attempt = 0;
  episodes_before = u_model.episodes;
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  while (attempt < 24 && !(covered && attempt >= min_attempts)) begin
    int markers;
    longint period;
    longint target;
    cycles(400);
    markers = u_timing.tx_markers_seen;
    while (u_timing.tx_markers_seen < markers + 2) tick();
    period = u_timing.tx_marker_cycles[$] - u_timing.tx_marker_cycles[$-1];
    target = u_timing.tx_marker_cycles[$] + period - 16 - attempt % 12;
    while (u_timing.cycle < target) tick();
    viral_latency = -1;
    viral_watch   = 1'b1;
    u_host.inject_bad_crc_next();
    cycles(100);
    wait_link_up("resync");
    check(viral_latency >= 0, $sformatf("attempt %0d: viral latency not measured", attempt));
    if (viral_latency > worst) worst = int'(viral_latency);
    if (u_timing.tx_marker_between(
            viral_window_first, viral_window_last
        ) && u_timing.tx_gap_between(
            viral_window_first, viral_window_last
        ))
      covered = 1'b1;
    attempt++;
  end
  measure($sformatf("viral_latency_x%0d", $countones(rx_map)), worst);
  check(covered, "no window held both a marker and a PHY gap");
  check(worst <= 16, $sformatf("viral %0d cycles after the bad flit, the limit is 16", worst));
  check(u_model.episodes == episodes_before + attempt, $sformatf(
        "%0d episodes for %0d bad flits", u_model.episodes - episodes_before, attempt));
endtask

task automatic test_viral_sweep();
  wait_link_up("viral sweep");
  viral_sweep_rounds(6);
endtask

`include "tests_switch.svh"
`include "tests_credit.svh"
`include "tests_resync.svh"
`include "tests_lane.svh"
`include "tests_random.svh"
`include "tests_bring.svh"
`include "tests_lost.svh"

// test selection and watchdog

// The block's reset is asserted with an edge just after time zero, so that
// its asynchronous reset is taken in every simulator before the first clock.
initial begin
  rst_n = 1'b1;
  host_rst_n = 1'b0;
  #1 rst_n = 1'b0;
  errors = 0;
  sent_seen = 0;
  recv_seen = 0;
  lock_losses_seen = 0;
  slot_seen = 0;
  rx_map = FullMap;
  tx_map = FullMap;
  switch_watch = 1'b0;
  grant_cycle = -1;
  module_switch_cycle = -1;
  host_switch_seen = 1'b0;
  watch_bad_returns = 1'b0;
  bad_flit_returns = 0;
  module_requests_seen = 0;
  module_grants_seen = 0;
  host_traffic_on = 1'b0;
  host_backlog_target = 0;
  host_class_backlog = 0;
  host_rate_percent = 0;
  host_sent_slots = 0;
  rx_latency_samples = 0;
  rx_latency_corrected_samples = 0;
  rx_latency_min = 1 << 30;
  rx_latency_max = -1;
  rx_latency_corrected_min = 1 << 30;
  rx_latency_corrected_max = -1;
  rx_latency_missed = 0;
  tx_latency_samples = 0;
  tx_latency_max = -1;
  offer_open = 1'b0;
  last_delivery = -1;
  viral_watch = 1'b0;
  viral_watch_armed = 1'b0;
  viral_latency = -1;
  occupancy_on = 1'b0;
  occupancy_host_slots = 0;
  occupancy_host_flits = 0;
  occupancy_module_slots = 0;
  occupancy_module_flits = 0;
  loop_on = 1'b0;
  loop_samples = 0;
  loop_total = 0;
  loop_min = 1 << 30;
  loop_max = -1;
  loop_unmatched = 0;
  u_model.set_owned('{default_limit(SLOT_DEPTH, 0), default_limit(SLOT_DEPTH, 1),
                    default_limit(SLOT_DEPTH, 2)});
  if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no test named, give +test=<name>");
  if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
  $display("test %s, %0d lanes, %0d slots", test_name, NUM_LANES, SLOT_DEPTH);

  if (test_name == "skew" || test_name == "burst" || test_name == "random_mix") random_skew();
  // The host's own buffer is split for the block's mix, which is mostly
  // responses, so that its credits limit neither direction.
  if (test_name == "throughput") begin
    u_to_module.set_latency(LoopChannelLatency);
    u_to_host.set_latency(LoopChannelLatency);
    u_host.set_limits(128, 24, 80, 24);
  end
  if (test_name == "standby_skew") begin
    u_to_module.set_skew(NUM_LANES - 1, 128);
    u_to_host.set_skew(NUM_LANES - 1, 128);
  end
  bring_setup();
  cycles(4);
  host_rst_n <= 1'b1;
  if (!bring_together) cycles(4);
  rst_n <= 1'b1;
  bring_release_cycle = u_timing.cycle;

  case (test_name)
    "bringup": test_bringup();
    "traffic": test_traffic(6000);
    "latency": test_latency();
    "throughput": test_throughput();
    "contain_crc": test_contain("crc");
    "contain_sequence": test_contain("sequence");
    "contain_protocol": test_contain("protocol");
    "reset": test_reset();
    "flush_stall": test_flush_stall();
    "skew": test_skew();
    "burst": test_burst();
    "uncorrectable": test_uncorrectable();
    "host_viral": test_host_viral();
    "credit_loss": test_credit_loss();
    "soft_contain": test_soft_contain();
    "degrade": test_degrade(8'h0F);
    "viral_sweep": test_viral_sweep();
    "remap": test_degrade(8'h5A);
    "sw_switch": test_sw_switch();
    "both_request": test_both_request();
    "switch_uncorrectable": test_switch_uncorrectable();
    "new_map_burst": test_new_map_burst();
    "recovery": test_recovery(1'b0);
    "recovery_x4": test_recovery(1'b1);
    "standby_skew": test_standby_skew();
    "shrink_full": test_shrink_full();
    "shrink_grow": test_shrink_grow();
    "repartition_contain": test_repartition_contain();
    "resync_order": test_resync_order();
    "ack_lost": test_ack_lost();
    "fence_wrap": test_fence_wrap();
    "quick_fence": test_quick_fence();
    "reject_contain": test_reject_contain();
    "grant_lost": test_grant_lost();
    "announce_lost": test_announce_lost();
    "health_degrade": test_health_degrade();
    "order_long_stall": test_order_long_stall();
    "fence_long_wait": test_fence_long_wait();
    "valid_stuck_active": test_valid_stuck_active();
    "valid_stuck_standby": test_valid_stuck_standby();
    "switch_window": test_switch_window();
    "valid_stuck_adopt": test_valid_stuck_adopt();
    "random_mix": test_random_mix();
    "reset_known": test_reset_known();
    "bring_dead": test_bring_dead();
    "bring_slip": test_bring_slip();
    "bring_flap": test_bring_flap();
    "sync_short": test_sync_short();
    "lost_announced": test_lost_announced();
    "slip_active_tx": test_slip_active_tx();
    "flap_active": test_flap_active();
    "slip_active": test_slip_active();
    "bring_no_recovery": test_bring_no_recovery();
    "bring_die_drain": test_bring_die_drain();
    "bring_die_adopt": test_bring_die_adopt();
    "bring_short": test_bring_short();
    "bring_short_tx": test_bring_short_tx();
    "bring_block_reset": test_bring_block_reset();
    "switch_dropped": test_switch_dropped();
    "marker_pair": test_marker_pair();
    "contain_sw_on_control": test_contain_sw_on_control();
    "contain_lock_on_control": test_contain_lock_on_control();
    default: run_protocol_test();
  endcase
  finish_test();
end

initial begin
  wait (watchdog_cycles > 0);
  repeat (watchdog_cycles) @(posedge clk);
  $fatal(1, "watchdog: test %s did not end within %0d cycles", test_name, watchdog_cycles);
end

`include "tests_protocol.svh"
`include "tests_trigger.svh"
