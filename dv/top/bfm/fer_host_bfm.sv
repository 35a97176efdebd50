module fer_host_bfm
  import fer_tb_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    // transmit lanes
    output logic [NUM_LANES-1:0][63:0] tx_data,
    input  logic                       tx_ready,

    // receive lanes
    input logic [NUM_LANES-1:0][63:0] rx_data,
    input logic [NUM_LANES-1:0]       rx_valid,
    input logic [NUM_LANES-1:0]       rx_block_lock
);

  localparam bit [7:0] FullMap = 8'((1 << NUM_LANES) - 1);
  localparam int LostLockMarkers = 3;
  localparam int DeskewWords = 8;
  localparam int EpochWindow = 64;
  localparam int OldSlotDistance = SeqModulus / 2;
  localparam int MaxReturn = 255;

  typedef struct {
    bit [NUM_LANES-1:0][63:0] word;
    bit                       first;
    bit                       last;
  } tx_word_t;

  typedef struct {
    bit [63:0]       word;
    int              epoch;
    int              index;
    bit [7:0]        map;
    bit              stale;
    longint unsigned cycle;
  } rx_word_t;

  // status
  link_state_e state;
  bit viral;
  int episodes;
  bit [7:0] episode;
  int tx_credits[NumClasses];
  seq_t last_clean_seq;
  longint unsigned cycle;
  int unsigned tx_flits;
  int unsigned tx_slots;
  int unsigned rx_flits;
  int unsigned rx_slots;
  int unsigned rx_accepted_flits;
  int unsigned rx_corrected_symbols;
  int unsigned rx_verdicts[VERDICT_VIRAL+1];
  int unsigned rx_corrected_per_lane[8];
  int unsigned lock_losses;
  string last_trigger;
  bit verbose;
  // markers naming another lane, and resync messages with a wrong next sequence
  int unsigned partner_errors;
  int unsigned late_lanes;
  int unsigned message_errors;

  // queues seen by the tests
  slot_t rx_slot_q[$];
  int rx_drain_rate;
  sent_flit_t sent_flit_q[$];
  recv_flit_t recv_flit_q[$];
  poisoned_t poisoned_q[$];
  slot_t outstanding_q[$];

  // receive buffer and its credit accounting
  int rx_depth;
  int rx_limit[NumClasses];
  int rx_owned[NumClasses];
  int rx_held[NumClasses];
  int rx_pending[NumClasses];
  int rx_frozen[NumClasses];
  slot_t rx_buffer_q[$];

  // transmit, in queue order, or per class with class_bypass, where a slot
  // may pass slots of classes that have no credit
  bit class_bypass;
  slot_t tx_slot_q[$];
  tx_word_t tx_word_q[$];
  sent_flit_t tx_flight_q[$];
  tx_word_t tx_current;
  bit tx_presenting;
  longint unsigned tx_words_taken;
  int unsigned tx_flits_started;
  sent_flit_t tx_started;
  bit [7:0] tx_map;
  bit [7:0] tx_enabled;
  int tx_period_flits;
  seq_t tx_seq;
  bit bad_crc_next;

  // faults of the tests: flits sent with a bad crc, flits received as if
  // corrupted in the channel, and a slow fence on the host's media side
  bit corrupt_ack;
  bit [15:0] corrupt_tx_opcode;
  int lose_rx_flits;
  int drop_rx_flits;
  bit [15:0] lose_rx_opcode;

  // counted faults, -1 for every such flit: sent flits of the kinds in a mask
  // and control flits with the acknowledge set, sent with a bad crc, and
  // received control flits with the acknowledge set, taken as uncorrectable
  bit [3:0] corrupt_tx_kinds;
  int corrupt_tx_count;
  int corrupt_ack_count;
  int lose_rx_ack_count;
  int fence_delay;
  longint unsigned contain_cycle;
  bit ignore_reject;

  // how the host last left sync
  longint unsigned left_sync_cycle;
  bit left_by_flit;
  bit skip_seq_next_flag;
  bit protocol_error_next;

  // containment and resync
  seq_t rx_expected;
  bit cold;
  bit stop_valid;
  seq_t stop_seq;
  bit held;
  bit resolved;
  bit ack_sent;
  seq_t partner_next;
  seq_t partner_clean;
  bit partner_cold;
  int cold_resolves;
  int partner_grant[NumClasses];

  // reconfiguration
  switch_state_e switch_state;
  bit [7:0] switch_map;
  bit switch_seq_valid;
  seq_t switch_seq;
  int switch_margin;
  bit reject_next;
  seq_t reject_number;
  bit rejected_valid;
  seq_t rejected_number;
  bit request_numbered;
  seq_t request_number;
  bit own_switched;
  bit partner_heard;
  bit [7:0] rx_map_at_grant;
  bit stray_request_next;
  bit stray_request_again;
  bit [7:0] stray_request_map;
  seq_t stray_request_number;
  int unsigned switches;
  int unsigned switch_rejects;
  bit recovery_req;
  bit [7:0] recovery_map;
  bit partner_recovery;
  bit [7:0] partner_recovery_map;
  bit recovery_answered;
  bit [7:0] recovery_answered_map;
  bit land_planned;
  int recovery_delay;
  longint unsigned lane_lost_cycle[NUM_LANES];
  int unsigned recoveries;

  // bring-up with a lane that never locks
  int lock_bound;
  bit adopted;
  int missing_cycles;
  bit [7:0] never_locked;
  bit [7:0] bring_lost;

  // receive framer
  bit lane_locked[NUM_LANES];
  bit lane_late[NUM_LANES];
  bit lane_marker_good[NUM_LANES];
  bit lane_candidate[NUM_LANES];
  int lane_position[NUM_LANES];
  int lane_bad[NUM_LANES];
  bit lane_stale[NUM_LANES];
  bit [7:0] lane_map[NUM_LANES];
  int lane_epoch[NUM_LANES];
  rx_word_t lane_q[NUM_LANES][$];
  int global_epoch;
  longint unsigned global_marker_cycle;
  bit aligned;
  int align_epoch;
  int align_index;
  bit [7:0] rx_map;
  flit_t rx_flit;
  int rx_flit_word;
  int rx_flit_position;
  longint unsigned rx_flit_cycle;

  // controls

  task automatic send_slot(input bit [1:0] cls, input bit [511:0] data, input bit [63:0] meta);
    slot_t slot;
    slot.cls  = cls;
    slot.data = data;
    slot.meta = meta;
    slot.seq  = '0;
    tx_slot_q.push_back(slot);
  endtask

  task automatic set_limits(input int depth, input int request_limit, input int response_limit,
                            input int flush_limit);
    if (request_limit + response_limit + flush_limit > depth)
      $error(
          "%m: limits %0d %0d %0d exceed depth %0d",
          request_limit,
          response_limit,
          flush_limit,
          depth
      );
    rx_depth = depth;
    rx_limit[CLASS_REQUEST] = request_limit;
    rx_limit[CLASS_RESPONSE] = response_limit;
    rx_limit[CLASS_FLUSH] = flush_limit;
  endtask

  task automatic force_viral();
    if (state == LINK_ACTIVE) trigger("software request");
  endtask

  task automatic inject_bad_crc_next();
    bad_crc_next = 1'b1;
  endtask

  task automatic skip_seq_next();
    skip_seq_next_flag = 1'b1;
  endtask

  task automatic send_protocol_error_next();
    protocol_error_next = 1'b1;
  endtask

  // ask the partner for a new map in both directions
  task automatic request_switch(input bit [7:0] map);
    if (!map_allowed(map)) $error("%m: map %b is not four or eight lanes of this link", map);
    switch_state = SWITCH_REQUESTED;
    switch_map = map;
    switch_seq_valid = 1'b0;
    request_numbered = 1'b0;
  endtask

  // The next flit carries a request for this map, numbered with its own
  // sequence, whatever the switch state. It stands for a late or stray copy
  // of a request, which the partner answers by its own rules.
  task automatic send_stray_request(input bit [7:0] map);
    stray_request_next  = 1'b1;
    stray_request_again = 1'b0;
    stray_request_map   = map;
  endtask

  // the same stray request again, under its first number
  task automatic repeat_stray_request();
    stray_request_next  = 1'b1;
    stray_request_again = 1'b1;
  endtask

  // ask the partner, through the markers, to send on this map
  task automatic request_recovery(input bit [7:0] map);
    if (!map_allowed(map)) $error("%m: map %b is not four or eight lanes of this link", map);
    recovery_req = 1'b1;
    recovery_map = map;
  endtask

  function automatic bit map_allowed(bit [7:0] map);
    return (lane_count(map) == 4 || lane_count(map) == 8) && (map & ~FullMap) == 0;
  endfunction

  // A lane locked on its markers that trails the others past the deskew
  // FIFO can never be read with them, so it counts as not locked.
  function automatic bit lane_usable(int lane);
    return lane_locked[lane] && !lane_late[lane];
  endfunction

  function automatic bit map_locked(bit [7:0] map);
    for (int lane = 0; lane < NUM_LANES; lane++) if (map[lane] && !lane_usable(lane)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int tx_backlog();
    return tx_slot_q.size();
  endfunction

  function automatic int tx_class_backlog(int cls);
    int count = 0;
    foreach (tx_slot_q[index]) if (tx_slot_q[index].cls == cls) count++;
    return count;
  endfunction

  function automatic int rx_buffered();
    return rx_buffer_q.size();
  endfunction

  // containment

  function automatic bit newer_episode(bit [7:0] theirs);
    return 8'(theirs - episode) == 8'd1;
  endfunction

  task automatic enter_contain(input bit [7:0] next_episode);
    if (state == LINK_ACTIVE) begin
      stop_seq = tx_seq;
      stop_valid = 1'b1;
      last_clean_seq = rx_expected - 1'b1;
    end else if (state == LINK_SYNC) begin
      last_clean_seq = rx_expected - 1'b1;
    end
    state = LINK_CONTAIN;
    contain_cycle = cycle;
    episode = next_episode;
    episodes++;
    held = 1'b0;
    resolved = 1'b0;
    ack_sent = 1'b0;
  endtask

  task automatic trigger(input string reason);
    last_trigger = reason;
    if (verbose) $display("%m: cycle %0d, %s in %s", cycle, reason, state.name());
    enter_contain(episode + 1'b1);
  endtask

  // Slots sent after the partner's last clean sequence and before the
  // contain point were never written by the partner, so they are poisoned.
  // A window of half the sequence space or more means that the partner's
  // last clean sequence is at or past the stop, and nothing was lost.
  task automatic resolve_outstanding();
    seq_t window = seq_distance(partner_clean, stop_seq);
    bit window_valid = window < seq_t'(OldSlotDistance);
    int poisoned_before = poisoned_q.size();
    foreach (outstanding_q[index]) begin
      seq_t offset = seq_distance(partner_clean, outstanding_q[index].seq);
      bit lost = partner_cold || (window_valid && offset != 0 && offset < window);
      poisoned_t entry;
      if (!stop_valid && !partner_cold) lost = 1'b0;
      if (lost) begin
        entry.episode = episodes;
        entry.slot = outstanding_q[index];
        poisoned_q.push_back(entry);
      end
    end
    if (partner_cold) cold_resolves++;
    if (verbose)
      $display("%m: cycle %0d, episode %0d, %0d of %0d outstanding slots poisoned%s", cycle,
               episode, poisoned_q.size() - poisoned_before, outstanding_q.size(),
               partner_cold ? " on a cold start" : "");
    outstanding_q.delete();
  endtask

  task automatic leave_sync();
    if (verbose)
      $display(
          "%m: cycle %0d, leaves sync of episode %0d with grant %0d %0d %0d, next %0d",
          cycle,
          episode,
          partner_grant[0],
          partner_grant[1],
          partner_grant[2],
          partner_next
      );
    state = LINK_ACTIVE;
    left_sync_cycle = cycle;
    left_by_flit = 1'b0;
    cold = 1'b0;
    foreach (tx_credits[cls]) tx_credits[cls] = partner_grant[cls];
    rx_expected = partner_next;
    held = 1'b0;
    ack_sent = 1'b0;
    stop_valid = 1'b0;
  endtask

  task automatic fence_step();
    if ((state == LINK_CONTAIN || state == LINK_DRAIN) && rx_buffer_q.size() == 0 &&
        cycle - contain_cycle >= longint'(fence_delay)) begin
      state = LINK_SYNC;
      foreach (rx_owned[cls]) begin
        rx_frozen[cls]  = rx_limit[cls];
        rx_owned[cls]   = rx_limit[cls];
        rx_pending[cls] = 0;
      end
    end
  endtask

  // receive buffer drain and credit returns

  task automatic drain_step();
    int owned_total = 0;
    if (rx_buffer_q.size() != 0 && $urandom_range(99) < rx_drain_rate) begin
      slot_t slot = rx_buffer_q.pop_front();
      rx_slot_q.push_back(slot);
      rx_held[slot.cls]--;
      if (state == LINK_ACTIVE) begin
        if (rx_owned[slot.cls] > rx_limit[slot.cls]) rx_owned[slot.cls]--;
        else rx_pending[slot.cls]++;
      end
    end
    foreach (rx_owned[cls]) owned_total += rx_owned[cls];
    if (state == LINK_ACTIVE) begin
      foreach (rx_owned[cls]) begin
        if (rx_owned[cls] < rx_limit[cls] && owned_total < rx_depth) begin
          rx_owned[cls]++;
          rx_pending[cls]++;
          owned_total++;
        end
      end
    end
  endtask

  // transmit flits

  function automatic int take_return(int cls);
    int count = rx_pending[cls] > MaxReturn ? MaxReturn : rx_pending[cls];
    rx_pending[cls] -= count;
    return count;
  endfunction

  task automatic build_flit(output flit_t flit);
    header_t header = '0;
    link_control_t control = '0;
    flit = '0;
    header.viral = state != LINK_ACTIVE;
    if (skip_seq_next_flag) begin
      tx_seq++;
      skip_seq_next_flag = 1'b0;
    end
    header.seq = tx_seq;

    if (state == LINK_SYNC) begin
      resync_t message = '0;
      header.kind = KIND_CONTROL;
      message.next_seq = tx_seq + 1'b1;
      message.cold_start = cold;
      message.last_clean_seq = cold ? '0 : last_clean_seq;
      message.ack = held;
      message.episode = episode;
      message.grant_request = 9'(rx_frozen[CLASS_REQUEST]);
      message.grant_response = 9'(rx_frozen[CLASS_RESPONSE]);
      message.grant_flush = 9'(rx_frozen[CLASS_FLUSH]);
      flit[159:96] = message;
      ack_sent |= held;
    end else begin
      header.kind = KIND_NOP;
      if (state == LINK_ACTIVE) begin
        control.credit_request = 8'(take_return(CLASS_REQUEST));
        control.credit_response = 8'(take_return(CLASS_RESPONSE));
        control.credit_flush = 8'(take_return(CLASS_FLUSH));
        for (int slot = 0; slot < SlotsPerFlit; slot++) begin
          slot_t next;
          int pick = -1;
          foreach (tx_slot_q[index])
          if (tx_credits[tx_slot_q[index].cls] != 0 && (index == 0 || class_bypass)) begin
            pick = index;
            break;
          end
          if (pick < 0) break;
          next = tx_slot_q[pick];
          tx_slot_q.delete(pick);
          next.seq = tx_seq;
          tx_credits[next.cls]--;
          header.kind = KIND_PAYLOAD;
          header.slot_valid[slot] = 1'b1;
          header.slot_class[2*slot+:2] = next.cls;
          flit[slot_offset(slot)+:SlotDataBits] = next.data;
          flit[slot_offset(slot)+SlotDataBits+:SlotMetaBits] = next.meta;
          outstanding_q.push_back(next);
          tx_slots++;
        end
      end
    end

    reconfig_control(control);
    if (corrupt_tx_opcode[control.opcode] || (corrupt_ack && header.kind == KIND_CONTROL && held))
      bad_crc_next = 1'b1;
    if (corrupt_tx_count != 0 && corrupt_tx_kinds[header.kind]) begin
      bad_crc_next = 1'b1;
      if (corrupt_tx_count > 0) corrupt_tx_count--;
    end
    if (corrupt_ack_count != 0 && header.kind == KIND_CONTROL && held) begin
      bad_crc_next = 1'b1;
      if (corrupt_ack_count > 0) corrupt_ack_count--;
    end
    if (protocol_error_next) begin
      header.kind = KIND_INVALID;
      protocol_error_next = 1'b0;
    end
    flit[31:0] = header;
    flit[95:32] = control;
    flit = encode(flit);

    // flip one crc bit and re-encode, so the code is valid and only the crc fails
    if (bad_crc_next) begin
      flit[8*CrcByte] ^= 1'b1;
      flit = add_parity(flit);
      bad_crc_next = 1'b0;
    end
    tx_seq++;
  endtask

  // first flit after a marker at least switch_margin flits after this one
  function automatic seq_t next_switch_seq();
    int ahead = FlitsPerMarker - tx_period_flits;
    while (ahead < switch_margin) ahead += FlitsPerMarker;
    return tx_seq + seq_t'(ahead);
  endfunction

  task automatic reconfig_control(inout link_control_t control);
    if (reject_next) begin
      control.opcode = OP_REJECT;
      control.switch_seq = reject_number;
      reject_next = 1'b0;
      return;
    end
    if (stray_request_next) begin
      control.opcode = OP_REQUEST;
      control.lane_map = stray_request_map;
      if (!stray_request_again) stray_request_number = tx_seq;
      control.switch_seq = stray_request_number;
      stray_request_next = 1'b0;
      return;
    end
    case (switch_state)
      SWITCH_REQUESTED: begin
        if (!request_numbered) begin
          request_number   = tx_seq;
          request_numbered = 1'b1;
        end
        control.opcode = OP_REQUEST;
        control.lane_map = switch_map;
        control.switch_seq = request_number;
      end
      SWITCH_GRANTING, SWITCH_ANNOUNCING: begin
        if (!switch_seq_valid) begin
          switch_seq = next_switch_seq();
          switch_seq_valid = 1'b1;
        end

        // the grant stops once the requester is heard, the announcement at
        // the own switch
        if (switch_state == SWITCH_GRANTING ? partner_heard : own_switched) return;
        control.opcode = switch_state == SWITCH_GRANTING ? OP_GRANT : OP_SWITCH;
        control.lane_map = switch_map;
        control.switch_seq = switch_seq;
      end
      default: ;
    endcase
  endtask

  task automatic reject_request(input seq_t number);
    reject_next = 1'b1;
    reject_number = number;
    rejected_valid = 1'b1;
    rejected_number = number;
  endtask

  // The partner reads these from every flit that passes the crc, in any
  // link state, so a switch already granted completes through containment.
  task automatic reconfig_receive(input link_control_t control);
    case (control.opcode)
      OP_REQUEST: begin
        if (rejected_valid && control.switch_seq == rejected_number) begin
          reject_request(control.switch_seq);
          return;
        end
        if ((switch_state == SWITCH_GRANTING || switch_state == SWITCH_ANNOUNCING)
            && control.lane_map == switch_map)
          return;
        if ((switch_state == SWITCH_IDLE || switch_state == SWITCH_REQUESTED)
            && control.lane_map == tx_map && control.lane_map == rx_map) begin
          reject_request(control.switch_seq);
          return;
        end

        // the module yields when both sides ask at once
        if (switch_state == SWITCH_REQUESTED) return;
        if (switch_state != SWITCH_IDLE || recovery_req || state != LINK_ACTIVE || !map_allowed(
                control.lane_map
            ) || !map_locked(
                control.lane_map
            )) begin
          reject_request(control.switch_seq);
          return;
        end
        switch_state = SWITCH_GRANTING;
        switch_map = control.lane_map;
        switch_seq_valid = 1'b0;
        own_switched = 1'b0;
        partner_heard = 1'b0;
        rx_map_at_grant = rx_map;
      end
      OP_GRANT: begin
        if (switch_state != SWITCH_REQUESTED || control.lane_map != switch_map) return;
        switch_state = SWITCH_ANNOUNCING;
        switch_seq_valid = 1'b0;
        own_switched = 1'b0;
      end
      OP_REJECT: begin
        if (ignore_reject || switch_state != SWITCH_REQUESTED || !request_numbered
            || control.switch_seq != request_number)
          return;
        switch_state = SWITCH_IDLE;
        switch_rejects++;
      end
      OP_SWITCH: begin
        if (switch_state == SWITCH_GRANTING && control.lane_map == switch_map) partner_heard = 1'b1;
      end
      default: ;
    endcase
  endtask

  // The grant repeats past the own switch until the requester is heard, by
  // its announcement or by its markers carrying the map, because every flit
  // that carried the grant may have been lost. Either side stays in the
  // switch until its own transmitter has switched and its receive map is the
  // new map, and rejects requests for other maps until then.
  task automatic settle_step();
    if (switch_state == SWITCH_GRANTING && rx_map == switch_map && rx_map_at_grant != switch_map)
      partner_heard = 1'b1;
    if (!own_switched || rx_map != switch_map) return;
    if (switch_state == SWITCH_ANNOUNCING || (switch_state == SWITCH_GRANTING && partner_heard))
    begin
      switch_state = SWITCH_IDLE;
      switches++;
    end
  endtask

  // The transmit map changes only at a marker, which carries the new map.
  // The marker is the first at or past the switch sequence, because a
  // skipped sequence number moves the sequence but not the position.
  // A recovery request is answered once, and again only after a marker
  // without it or with another map, because the markers still show it for a
  // period after it was met.
  task automatic marker_map_step();
    if ((switch_state == SWITCH_GRANTING || switch_state == SWITCH_ANNOUNCING || land_planned) &&
        switch_seq_valid && !own_switched &&
        seq_distance(switch_seq, tx_seq) < seq_t'(OldSlotDistance)) begin
      tx_map = switch_map;
      own_switched = 1'b1;
      land_planned = 1'b0;
    end
    if (partner_recovery && !recovery_answered && partner_recovery_map != tx_map) begin
      tx_map = partner_recovery_map;
      switch_state = SWITCH_IDLE;
      land_planned = 1'b0;
      recovery_answered = 1'b1;
      recovery_answered_map = partner_recovery_map;
      recoveries++;
    end
  endtask

  // The partner came out of reset and dropped the switch. A switch of the
  // own transmitter that is already planned still lands.
  task automatic partner_cold_start();
    if (switch_state == SWITCH_IDLE) return;
    land_planned = (switch_state == SWITCH_GRANTING || switch_state == SWITCH_ANNOUNCING)
        && switch_seq_valid && !own_switched;
    switch_state = SWITCH_IDLE;
  endtask

  // The partner has given up a granted switch when it took the recovery map,
  // so the receive map would never follow it. A request still waiting for
  // its answer goes on.
  task automatic recovery_met();
    recovery_req = 1'b0;
    if (switch_state == SWITCH_GRANTING || switch_state == SWITCH_ANNOUNCING)
      switch_state = SWITCH_IDLE;
  endtask

  // Before the first adoption a lane is missing when the last good marker
  // of a locked lane names it and it is not locked. The count runs from the
  // first cycle with a missing lane, through relocks, and only the adoption
  // or a cycle with no lane locked clears it. Once it has reached lock_bound,
  // every missing lane counts as lost.
  function automatic bit [7:0] bring_step();
    bit [7:0] named = '0;
    bit [7:0] missing = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lane_usable(lane)) continue;
      never_locked[lane] = 1'b0;
      named |= lane_map[lane];
    end
    for (int lane = 0; lane < NUM_LANES; lane++)
      if (named[lane] && !lane_usable(lane)) missing[lane] = 1'b1;
    if (adopted || named == 0) begin
      missing_cycles = 0;
      return '0;
    end
    if (missing_cycles == 0 && missing == 0) return '0;
    if (missing_cycles < lock_bound) missing_cycles++;
    if (missing_cycles < lock_bound) return '0;
    bring_lost |= missing;
    return missing;
  endfunction

  // a lane of the receive map lost past recovery_delay, or one lost in
  // bring-up, asks for the first four locked lanes
  task automatic recovery_step();
    bit overdue = 1'b0;
    bit [7:0] map = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_usable(lane)) lane_lost_cycle[lane] = cycle;
      else if (rx_map[lane] && cycle - lane_lost_cycle[lane] > longint'(recovery_delay))
        overdue = 1'b1;
    end
    if (bring_step() != 0) overdue = 1'b1;
    if (recovery_delay == 0 || NUM_LANES < 8) return;

    // a lane of the requested map that loses lock makes the host choose again
    if (recovery_req && map_locked(recovery_map)) return;
    if (!recovery_req && !overdue) return;
    for (int lane = 0; lane < NUM_LANES && lane_count(map) < 4; lane++)
      if (lane_usable(lane)) map[lane] = 1'b1;
    if (lane_count(map) == 4) request_recovery(map);
  endtask

  task automatic stripe_flit(input flit_t flit);
    int lanes = lane_count(tx_map);
    int words = FlitBytes / (8 * lanes);
    for (int word = 0; word < words; word++) begin
      tx_word_t entry;
      entry.word  = '0;
      entry.first = word == 0;
      entry.last  = word == words - 1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int logical = logical_lane(tx_map, lane);
        if (logical >= 0) entry.word[lane] = flit[8*(8*lanes*word+8*logical)+:64];
      end
      tx_word_q.push_back(entry);
    end
  endtask

  task automatic push_marker();
    tx_word_t entry;
    entry.word  = '0;
    entry.first = 1'b0;
    entry.last  = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int logical = logical_lane(tx_map, lane);
      if (tx_enabled[lane])
        entry.word[lane] = make_marker(
            tx_map, recovery_map, recovery_req, 3'(logical < 0 ? lane : logical)
        );
    end
    tx_word_q.push_back(entry);
  endtask

  task automatic refill();
    flit_t flit;
    sent_flit_t record;
    if (tx_period_flits == 0) begin
      marker_map_step();
      push_marker();
    end
    build_flit(flit);
    stripe_flit(flit);
    record.flit = flit;
    record.seq = get_header(flit).seq;
    record.cycle = 0;
    record.first_word = 0;
    record.first_cycle = 0;
    record.map = tx_map;
    record.position = tx_period_flits;
    tx_flight_q.push_back(record);
    tx_period_flits = (tx_period_flits + 1) % FlitsPerMarker;
  endtask

  task automatic transmit_step();
    if (tx_presenting && tx_ready) begin
      if (tx_current.first) begin
        tx_flight_q[0].first_word = tx_words_taken;
        tx_flight_q[0].first_cycle = cycle;
        tx_started = tx_flight_q[0];
        tx_flits_started++;
      end
      tx_words_taken++;
      if (tx_current.last) begin
        sent_flit_t record = tx_flight_q.pop_front();
        record.cycle = cycle;
        sent_flit_q.push_back(record);
        tx_flits++;
      end
      tx_presenting = 1'b0;
    end
    if (!tx_presenting) begin
      if (tx_word_q.size() == 0) refill();
      tx_current = tx_word_q.pop_front();
      tx_presenting = 1'b1;
    end
    tx_data <= tx_current.word;
  endtask

  // receive framer

  // A locked lane whose good marker comes when other lanes have taken more
  // data words of the period than the deskew FIFO holds is late until it
  // loses lock, provided those lanes are at least half of the locked ones. A
  // lane that lost words meets a data word in its marker slot instead, and
  // then neither it nor the lanes it is compared with are judged.
  task automatic note_marker(input int lane, input bit good);
    int ahead;
    int locked;
    if (global_marker_cycle == 0 || cycle - global_marker_cycle > EpochWindow) begin
      global_epoch++;
      global_marker_cycle = cycle;
    end else if (good && lane_locked[lane] && !lane_late[lane]) begin
      ahead  = 0;
      locked = 0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (lane_locked[other]) locked++;
        if (other != lane && lane_usable(other) && lane_marker_good[other]
            && lane_epoch[other] == global_epoch && lane_position[other] > DeskewWords)
          ahead++;
      end
      if (ahead > 0 && 2 * ahead >= locked) begin
        lane_late[lane] = 1'b1;
        late_lanes++;
      end
    end
    lane_epoch[lane] = global_epoch;
    lane_position[lane] = 0;
    lane_marker_good[lane] = good;
  endtask

  task automatic unlock_lane(input int lane);
    if (lane_locked[lane]) lock_losses++;
    lane_locked[lane] = 1'b0;
    lane_late[lane] = 1'b0;
    lane_candidate[lane] = 1'b0;
    lane_stale[lane] = 1'b0;
    lane_q[lane].delete();
  endtask

  task automatic lane_word(input int lane, input bit [63:0] word);
    marker_t fields = marker_t'(word);
    bit marker = is_marker(word);
    bit [7:0] map = fields.lane_map;
    bit valid_map = map_allowed(map);

    // a marker naming this lane must give its rank in the map
    if (marker && valid_map && map[lane] && fields.logical_lane != 3'(logical_lane(
            map, lane
        ))) begin
      marker = 1'b0;
      partner_errors++;
    end
    if (!lane_locked[lane]) begin
      if (marker && valid_map) begin
        // the spacing follows the first marker's map, and the second may
        // carry another map, as it does in every period of back-to-back
        // switches
        if (lane_candidate[lane] && lane_position[lane] == marker_period(lane_map[lane])) begin
          lane_locked[lane] = 1'b1;
          lane_bad[lane] = 0;
        end
        lane_candidate[lane] = 1'b1;
        lane_map[lane] = map;
        note_marker(lane, 1'b1);
      end else if (lane_candidate[lane]) begin
        lane_position[lane]++;
        if (lane_position[lane] > marker_period(lane_map[lane])) lane_candidate[lane] = 1'b0;
      end
      return;
    end

    // One bad marker after a good one leaves the lane stale, because a burst
    // may have hidden a new map there. A second one in a row does not.
    if (lane_position[lane] == marker_period(lane_map[lane])) begin
      if (marker && valid_map) begin
        lane_bad[lane] = 0;
        lane_stale[lane] = 1'b0;
        lane_map[lane] = map;
        partner_recovery = fields.recovery_req && map_allowed(fields.recovery_map);
        partner_recovery_map = fields.recovery_map;
        if (!partner_recovery || partner_recovery_map != recovery_answered_map)
          recovery_answered = 1'b0;
        if (recovery_req && map == recovery_map) recovery_met();
      end else begin
        lane_bad[lane]++;
        lane_stale[lane] = lane_bad[lane] == 1;
        if (lane_bad[lane] >= LostLockMarkers) begin
          unlock_lane(lane);
          return;
        end
      end
      note_marker(lane, marker && valid_map);
      return;
    end

    if (lane_map[lane][lane] || lane_stale[lane]) begin
      rx_word_t entry;
      entry.word  = word;
      entry.epoch = lane_epoch[lane];
      entry.index = lane_position[lane];
      entry.map   = lane_map[lane];
      entry.stale = lane_stale[lane];
      entry.cycle = cycle;
      lane_q[lane].push_back(entry);
    end
    lane_position[lane]++;
  endtask

  task automatic lose_alignment();
    if (aligned && state == LINK_ACTIVE) trigger("lane lost");
    aligned = 1'b0;
    rx_flit_word = 0;
  endtask

  // A map is adopted once every lane of it is locked and its markers agree.
  // A stale lane agrees with any map and offers none.
  function automatic bit [7:0] agreed_map();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bit [7:0] map = lane_map[lane];
      bit agree = lane_usable(lane) && !lane_stale[lane] && map[lane] && (map & ~FullMap) == 0;
      for (int other = 0; other < NUM_LANES; other++)
      if (map[other] && !(lane_usable(other) && (lane_map[other] == map || lane_stale[other])))
        agree = 1'b0;
      if (agree) return map;
    end
    return 8'd0;
  endfunction

  function automatic bit words_ready(bit [7:0] map);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!map[lane]) continue;
      if (lane_q[lane].size() == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A map is adopted at the boundary of the markers that carried it, while
  // the start words of that period are still in the deskew FIFOs of its
  // lanes or yet to come.
  function automatic bit start_words_kept(bit [7:0] map);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bit kept = 1'b0;
      if (!map[lane] || lane_epoch[lane] != global_epoch || lane_position[lane] == 0) continue;
      if (lane_position[lane] > DeskewWords) return 1'b0;
      for (int index = 0; index < lane_q[lane].size(); index++)
      if (lane_q[lane][index].epoch == global_epoch && lane_q[lane][index].index == 0) begin
        kept = 1'b1;
        break;
      end
      if (!kept) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic assemble_step();
    if (!aligned) begin
      bit [7:0] map = agreed_map();
      if (map == 0) return;
      aligned = 1'b1;
      adopted = 1'b1;
      align_epoch = start_words_kept(map) ? global_epoch : global_epoch + 1;
      align_index = 0;
      rx_map = map;
      rx_flit_word = 0;
    end

    forever begin
      int lanes;
      int period;
      bit [7:0] map;
      int head_lane = -1;

      // drop what precedes the read point
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        while (lane_q[lane].size() != 0 && (lane_q[lane][0].epoch < align_epoch ||
               (lane_q[lane][0].epoch == align_epoch && lane_q[lane][0].index < align_index)))
        void'(lane_q[lane].pop_front());
        if (head_lane < 0 && lane_q[lane].size() != 0) head_lane = lane;
      end

      for (int lane = 0; lane < NUM_LANES; lane++)
      if (rx_map[lane] && !lane_usable(lane)) begin
        lose_alignment();
        return;
      end

      // A lane whose markers have left it out of the map queues no more
      // words, so a read inside a period that still needs one would wait
      // for good.
      if (align_index != 0)
        for (int lane = 0; lane < NUM_LANES; lane++)
        if (rx_map[lane] && !lane_map[lane][lane] && !lane_stale[lane] && lane_q[lane].size() == 0)
        begin
          lose_alignment();
          return;
        end

      // the map of an epoch comes from the words of its first step, on a lane
      // that is not stale
      if (align_index == 0) begin
        int lane_with_epoch = -1;
        bit stale_only = 1'b0;
        for (int lane = 0; lane < NUM_LANES; lane++)
        if (lane_q[lane].size() != 0 && lane_q[lane][0].epoch == align_epoch) begin
          if (lane_q[lane][0].stale) begin
            stale_only = 1'b1;
            continue;
          end
          lane_with_epoch = lane;
          break;
        end
        if (lane_with_epoch < 0 && stale_only) return;
        // words of a later period only, after a period that queued none
        if (lane_with_epoch < 0) begin
          for (int lane = 0; lane < NUM_LANES; lane++)
          if (lane_q[lane].size() != 0 && lane_q[lane][0].epoch > align_epoch) begin
            lose_alignment();
            break;
          end
          return;
        end
        map = lane_q[lane_with_epoch][0].map;
        for (int lane = 0; lane < NUM_LANES; lane++)
        if (map[lane] && !lane_usable(lane)) begin
          lose_alignment();
          return;
        end
        rx_map = map;
      end

      if (!words_ready(rx_map)) return;
      lanes  = lane_count(rx_map);
      period = marker_period(rx_map);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!rx_map[lane]) continue;
        if (lane_q[lane][0].epoch != align_epoch || lane_q[lane][0].index != align_index ||
            (lane_q[lane][0].map != rx_map && !lane_q[lane][0].stale)) begin
          lose_alignment();
          return;
        end
      end

      // a stale lane takes the map of the period the reader starts, its
      // marker spacing included
      if (align_index == 0)
        for (int lane = 0; lane < NUM_LANES; lane++)
        if (lane_stale[lane] && lane_epoch[lane] == align_epoch) begin
          lane_map[lane] = rx_map;
          lane_stale[lane] = 1'b0;
        end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rx_word_t entry;
        int logical = logical_lane(rx_map, lane);
        if (logical < 0) continue;
        entry = lane_q[lane].pop_front();
        if (rx_flit_word == 0) rx_flit_position = entry.index / (FlitBytes / (8 * lanes));
        rx_flit[8*(8*lanes*rx_flit_word+8*logical)+:64] = entry.word;
        if (rx_flit_word == 0 && logical == 0) rx_flit_cycle = entry.cycle;
        if (entry.cycle > rx_flit_cycle) rx_flit_cycle = entry.cycle;
      end
      rx_flit_word++;
      align_index++;
      if (rx_flit_word == FlitBytes / (8 * lanes)) begin
        rx_flit_word = 0;
        receive_flit(rx_flit, lanes, rx_flit_cycle);
      end
      if (align_index == period) begin
        align_epoch++;
        align_index = 0;
      end
    end
  endtask

  // flit check and link protocol

  function automatic bit protocol_error(header_t header, link_control_t control);
    int count[NumClasses] = '{default: 0};
    if (header.kind == KIND_INVALID || control.opcode > OP_SWITCH) return 1'b1;
    if (header.kind != KIND_PAYLOAD) return header.slot_valid != 0;
    for (int slot = 0; slot < SlotsPerFlit; slot++)
    if (header.slot_valid[slot]) begin
      int cls = header.slot_class[2*slot+:2];
      if (cls >= NumClasses) return 1'b1;
      count[cls]++;
    end
    if (state != LINK_ACTIVE && state != LINK_SYNC) return 1'b0;
    foreach (count[cls])
    if (count[cls] > rx_owned[cls] - rx_held[cls] - rx_pending[cls]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic accept_flit(input flit_t flit);
    header_t header = get_header(flit);
    link_control_t control = get_link_control(flit);
    rx_expected = header.seq + 1'b1;
    last_clean_seq = header.seq;
    rx_accepted_flits++;
    tx_credits[CLASS_REQUEST] += control.credit_request;
    tx_credits[CLASS_RESPONSE] += control.credit_response;
    tx_credits[CLASS_FLUSH] += control.credit_flush;
    if (header.kind != KIND_PAYLOAD) return;
    for (int slot = 0; slot < SlotsPerFlit; slot++) begin
      slot_t entry;
      if (!header.slot_valid[slot]) continue;
      entry.cls  = header.slot_class[2*slot+:2];
      entry.data = get_slot_data(flit, slot);
      entry.meta = get_slot_meta(flit, slot);
      entry.seq  = header.seq;
      rx_buffer_q.push_back(entry);
      rx_held[entry.cls]++;
      rx_slots++;
    end
  endtask

  task automatic hold_message(input flit_t flit);
    resync_t message = get_resync(flit);
    header_t header = get_header(flit);
    if (message.next_seq != seq_t'(header.seq + 1'b1)) message_errors++;
    held = 1'b1;
    partner_next = message.next_seq;
    partner_cold = message.cold_start;
    partner_clean = message.last_clean_seq;
    partner_grant[CLASS_REQUEST] = message.grant_request;
    partner_grant[CLASS_RESPONSE] = message.grant_response;
    partner_grant[CLASS_FLUSH] = message.grant_flush;

    // outstanding work is completed on the first message of the episode, so a
    // restart before leaving cannot move the lost range
    if (!resolved) begin
      resolve_outstanding();
      resolved = 1'b1;
    end
    if (message.ack && ack_sent) leave_sync();
  endtask

  task automatic receive_flit(input flit_t raw, input int lanes, input longint unsigned arrival);
    decode_t decoded = decode(raw, lanes);
    flit_t flit = decoded.flit;
    header_t header = get_header(flit);
    link_control_t control = get_link_control(flit);
    recv_flit_t record;
    verdict_e verdict;
    bit accepted = 1'b0;
    bit is_control = header.kind == KIND_CONTROL;

    // a flit dropped whole leaves a sequence gap, and is recorded as lost
    if (drop_rx_flits > 0) begin
      drop_rx_flits--;
      record.flit = flit;
      record.verdict = VERDICT_UNCORRECTABLE;
      record.corrected = decoded.corrected;
      record.corrected_lanes = decoded.corrected_lanes;
      record.accepted = 1'b0;
      record.cycle = arrival;
      recv_flit_q.push_back(record);
      return;
    end

    if (lose_rx_flits > 0 || (lose_rx_opcode[control.opcode] && !decoded.uncorrectable)) begin
      decoded.uncorrectable = 1'b1;
      if (lose_rx_flits > 0) lose_rx_flits--;
    end
    if (lose_rx_ack_count != 0 && !decoded.uncorrectable && is_control && get_resync(flit).ack)
    begin
      decoded.uncorrectable = 1'b1;
      if (lose_rx_ack_count > 0) lose_rx_ack_count--;
    end

    if (decoded.uncorrectable) verdict = VERDICT_UNCORRECTABLE;
    else if (crc32(flit) != flit[8*CrcByte+:32]) verdict = VERDICT_CRC;
    else if (state == LINK_ACTIVE && header.seq != rx_expected) verdict = VERDICT_SEQUENCE;
    else if (protocol_error(header, control)) verdict = VERDICT_PROTOCOL;
    else if (!is_control && header.viral) verdict = VERDICT_VIRAL;
    else verdict = VERDICT_CLEAN;
    rx_flits++;
    rx_verdicts[verdict]++;
    if (!decoded.uncorrectable && crc32(flit) == flit[8*CrcByte+:32]) begin
      reconfig_receive(control);
      if (is_control && get_resync(flit).cold_start) partner_cold_start();
    end
    rx_corrected_symbols += decoded.corrected;
    for (int logical = 0; logical < lanes; logical++)
      if (decoded.corrected_lanes[logical]) rx_corrected_per_lane[physical_lane(rx_map, logical)]++;

    case (state)
      LINK_ACTIVE: begin
        if (verdict != VERDICT_CLEAN) trigger(verdict.name());
        else if (is_control) begin
          if (newer_episode(get_resync(flit).episode)) begin
            last_trigger = "new episode";
            enter_contain(get_resync(flit).episode);
          end else rx_expected++;
        end else begin
          accept_flit(flit);
          accepted = 1'b1;
        end
      end
      LINK_SYNC: begin
        if (verdict == VERDICT_CLEAN && is_control) begin
          bit [7:0] theirs = get_resync(flit).episode;
          if (newer_episode(theirs) || (cold && theirs != episode)) begin
            episode = theirs;
            held = 1'b0;
            resolved = 1'b0;
            ack_sent = 1'b0;
          end
          if (theirs == episode) hold_message(flit);
        end else if (verdict == VERDICT_CLEAN && held && !header.viral) begin
          if (header.seq == partner_next) begin
            leave_sync();
            left_by_flit = 1'b1;
            accept_flit(flit);
            accepted = 1'b1;
          end else begin
            rx_expected = partner_next;
            trigger("sequence after resync");
          end
        end
      end
      default: begin
        if (verdict == VERDICT_CLEAN && is_control && newer_episode(get_resync(flit).episode))
          episode = get_resync(flit).episode;
      end
    endcase

    record.flit = flit;
    record.verdict = verdict;
    record.corrected = decoded.corrected;
    record.corrected_lanes = decoded.corrected_lanes;
    record.accepted = accepted;
    record.cycle = arrival;
    record.map = rx_map;
    record.position = rx_flit_position;
    recv_flit_q.push_back(record);
  endtask

  // A lane whose PHY drops block lock, as it does when the partner's
  // transmitter idles in reset, restarts its marker search. Keeping the old
  // marker phase would frame the partner's restarted stream at random.
  task automatic receive_step();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rx_block_lock[lane]) unlock_lane(lane);
      else if (rx_valid[lane]) lane_word(lane, rx_data[lane]);
    end
    assemble_step();
    recovery_step();
    settle_step();
    if (state == LINK_LOCKING && aligned) state = LINK_DRAIN;
  endtask

  // drop sent slots old enough that the partner has taken them
  task automatic age_outstanding();
    while (outstanding_q.size() != 0 && seq_distance(
        outstanding_q[0].seq, tx_seq
    ) >= seq_t'(OldSlotDistance))
      void'(outstanding_q.pop_front());
  endtask

  task automatic reset_state();
    state = LINK_LOCKING;
    episode = '0;
    tx_seq = '0;
    rx_expected = '0;
    last_clean_seq = '0;
    cold = 1'b1;
    stop_valid = 1'b0;
    stop_seq = '0;
    held = 1'b0;
    resolved = 1'b0;
    ack_sent = 1'b0;
    partner_next = '0;
    partner_clean = '0;
    partner_cold = 1'b0;
    foreach (tx_credits[cls]) begin
      tx_credits[cls] = 0;
      partner_grant[cls] = 0;
      rx_owned[cls] = 0;
      rx_held[cls] = 0;
      rx_pending[cls] = 0;
      rx_frozen[cls] = 0;
    end
    rx_buffer_q.delete();
    tx_word_q.delete();
    tx_flight_q.delete();
    outstanding_q.delete();
    tx_presenting = 1'b0;
    tx_words_taken = 0;
    tx_flits_started = 0;
    tx_period_flits = 0;
    tx_map = FullMap;
    tx_enabled = FullMap;
    bad_crc_next = 1'b0;
    corrupt_ack = 1'b0;
    corrupt_tx_opcode = '0;
    lose_rx_flits = 0;
    drop_rx_flits = 0;
    lose_rx_opcode = '0;
    corrupt_tx_kinds = '0;
    corrupt_tx_count = 0;
    corrupt_ack_count = 0;
    lose_rx_ack_count = 0;
    contain_cycle = 0;
    skip_seq_next_flag = 1'b0;
    switch_state = SWITCH_IDLE;
    switch_map = '0;
    switch_seq_valid = 1'b0;
    switch_seq = '0;
    reject_next = 1'b0;
    reject_number = '0;
    rejected_valid = 1'b0;
    rejected_number = '0;
    request_numbered = 1'b0;
    request_number = '0;
    own_switched = 1'b0;
    partner_heard = 1'b0;
    rx_map_at_grant = '0;
    stray_request_next = 1'b0;
    stray_request_again = 1'b0;
    stray_request_map = '0;
    stray_request_number = '0;
    recovery_req = 1'b0;
    recovery_map = '0;
    partner_recovery = 1'b0;
    partner_recovery_map = '0;
    recovery_answered = 1'b0;
    recovery_answered_map = '0;
    land_planned = 1'b0;
    protocol_error_next = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_locked[lane] = 1'b0;
      lane_late[lane] = 1'b0;
      lane_marker_good[lane] = 1'b0;
      lane_candidate[lane] = 1'b0;
      lane_position[lane] = 0;
      lane_bad[lane] = 0;
      lane_stale[lane] = 1'b0;
      lane_map[lane] = '0;
      lane_epoch[lane] = 0;
      lane_q[lane].delete();
      lane_lost_cycle[lane] = 0;
    end
    adopted = 1'b0;
    missing_cycles = 0;
    never_locked = FullMap;
    bring_lost = '0;
    global_epoch = 0;
    global_marker_cycle = 0;
    aligned = 1'b0;
    rx_flit_word = 0;
    rx_flit_position = 0;
    rx_map = '0;
  endtask

  initial begin
    cycle = 0;
    episodes = 0;
    cold_resolves = 0;
    rx_drain_rate = 100;
    verbose = $test$plusargs("host_verbose");
    last_trigger = "";
    switch_margin = 8;
    recovery_delay = 0;
    lock_bound = 1536;
    fence_delay = 0;
    ignore_reject = 1'b0;
    class_bypass = 1'b0;
    left_sync_cycle = 0;
    left_by_flit = 1'b0;
    switches = 0;
    switch_rejects = 0;
    recoveries = 0;
    set_limits(128, 48, 48, 32);
    reset_state();
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_state();
      tx_data <= '0;
    end else begin
      receive_step();
      fence_step();
      drain_step();
      if (state == LINK_ACTIVE) age_outstanding();
      transmit_step();
    end
    viral = state != LINK_ACTIVE;
  end

endmodule
