module tb_lanes
  import fer_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
);

  localparam int WatchdogCycles = 80000;
  localparam int SlotsPerPeriod = 64;
  localparam int ExpectedLatency = 2;
  localparam lane_map_t FullMap = (NUM_LANES == 4) ? 8'h0f : 8'hff;
  localparam logic [FlitBits-1:0] ViralMask = fer_gf_pkg::viral_flip_mask();

  // header layout: flit type in bits 1:0, sequence in 13:2, viral in 14
  localparam int ViralBit = 14;

  logic                                        clk;
  logic                                        rst_n;
  int                                          cycle;

  // encoder side
  logic                                        beat_valid;
  logic                                        beat_ready;
  logic      [ BeatBits-1:0]                   beat_data;
  logic      [ BeatIdxW-1:0]                   beat_idx;
  logic      [     DueW-1:0]                   flit_due;
  logic                                        viral;
  lane_map_t                                   next_map;
  logic                                        recovery_req;
  lane_map_t                                   recovery_map;
  logic      [NUM_LANES-1:0]                   tx_enable;
  logic      [NUM_LANES-1:0]                   rx_enable;
  lane_map_t                                   tx_map;
  logic                                        tx_marker;
  logic      [ FlitPosW-1:0]                   tx_flit_pos;

  // pins
  logic      [NUM_LANES-1:0][LaneWordBits-1:0] tx_data;
  logic      [NUM_LANES-1:0]                   tx_idle;
  logic                                        tx_ready;
  logic                                        phy_take;
  logic                                        framer_take;
  logic      [NUM_LANES-1:0][LaneWordBits-1:0] rx_data;
  logic      [NUM_LANES-1:0]                   rx_valid;
  logic      [NUM_LANES-1:0]                   rx_lock;
  logic      [NUM_LANES-1:0]                   rx_idle;

  // receive side
  logic                                        rx_beat_valid;
  logic      [ BeatBits-1:0]                   rx_beat_data;
  logic      [ BeatIdxW-1:0]                   rx_beat_idx;
  lane_map_t                                   rx_beat_map;
  lane_map_t                                   rx_map;
  logic      [NUM_LANES-1:0]                   rx_lane_locked;
  logic                                        rx_map_locked;
  logic                                        rx_active_lost;
  logic      [NUM_LANES-1:0]                   rx_missing;
  logic                                        rx_recovery_req;
  lane_map_t                                   rx_recovery_map;
  logic                                        rx_skew_error;

  int                                          errors;
  string                                       scenario;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  fer_lane_tx #(
      .NUM_LANES(NUM_LANES)
  ) u_tx (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .beat_valid_i      (beat_valid),
      .beat_ready_o      (beat_ready),
      .beat_data_i       (beat_data),
      .beat_idx_i        (beat_idx),
      .flit_due_o        (flit_due),
      .viral_i           (viral),
      .next_map_i        (next_map),
      .recovery_req_i    (recovery_req),
      .recovery_map_i    (recovery_map),
      .lane_enable_i     (tx_enable),
      .phy_tx_data_o     (tx_data),
      .phy_tx_elec_idle_o(tx_idle),
      .phy_tx_ready_i    (tx_ready),
      .map_o             (tx_map),
      .marker_o          (tx_marker),
      .flit_pos_o        (tx_flit_pos)
  );

  tb_lanes_channel #(
      .NUM_LANES(NUM_LANES)
  ) u_channel (
      .clk          (clk),
      .cycle        (cycle),
      .tx_data      (tx_data),
      .tx_elec_idle (tx_idle),
      .tx_ready     (tx_ready),
      .rx_data      (rx_data),
      .rx_valid     (rx_valid),
      .rx_block_lock(rx_lock),
      .rx_elec_idle (rx_idle)
  );

  fer_lane_rx #(
      .NUM_LANES(NUM_LANES)
  ) u_rx (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .phy_rx_data_i      (rx_data),
      .phy_rx_valid_i     (rx_valid),
      .phy_rx_block_lock_i(rx_lock),
      .phy_rx_elec_idle_i (rx_idle),
      .lane_enable_i      (rx_enable),
      .beat_valid_o       (rx_beat_valid),
      .beat_data_o        (rx_beat_data),
      .beat_idx_o         (rx_beat_idx),
      .beat_map_o         (rx_beat_map),
      .map_o              (rx_map),
      .lane_locked_o      (rx_lane_locked),
      .map_locked_o       (rx_map_locked),
      .active_lost_o      (rx_active_lost),
      .missing_o          (rx_missing),
      .recovery_req_o     (rx_recovery_req),
      .recovery_map_o     (rx_recovery_map),
      .skew_error_o       (rx_skew_error)
  );

  // reference striping, written from the lane format

  function automatic int map_lanes(input lane_map_t lane_map);
    int count = 0;
    for (int lane = 0; lane < 8; lane++) if (lane_map[lane]) count++;
    return count;
  endfunction

  function automatic int rank_of(input lane_map_t lane_map, input int lane);
    int rank = 0;
    for (int lower = 0; lower < lane; lower++) if (lane_map[lower]) rank++;
    return rank;
  endfunction

  // crc-8 (x^8 + x^2 + x + 1), zero start, marker bytes 7 down to 1
  function automatic logic [7:0] crc8(input logic [LaneWordBits-1:0] word);
    logic [7:0] crc = 8'h00;
    for (int byte_index = 7; byte_index >= 1; byte_index--) begin
      crc ^= word[8*byte_index+:8];
      repeat (8) crc = crc[7] ? ((crc << 1) ^ 8'h07) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [LaneWordBits-1:0] marker_of(
      input lane_map_t lane_map, input lane_map_t rmap, input logic rreq, input int logical);
    logic [LaneWordBits-1:0] word;
    word = {MarkerPattern, lane_map, rmap, rreq, 3'(logical), 4'h0, 8'h00};
    word[7:0] = crc8(word);
    return word;
  endfunction

  // source of flits, standing in for the encoder
  logic [FlitBits-1:0] src_flits[int];
  logic [FlitBits-1:0] src_current;
  int src_no;
  int src_beat;
  bit src_on;

  function automatic logic [FlitBits-1:0] random_flit();
    logic [FlitBits-1:0] flit;
    for (int word = 0; word < FlitBits / 32; word++) flit[32*word+:32] = $urandom;
    flit[ViralBit] = 1'b0;
    return flit;
  endfunction

  assign beat_valid = src_on;
  assign beat_idx   = BeatIdxW'(src_beat);
  assign beat_data  = src_current[BeatBits*src_beat+:BeatBits];

  always @(posedge clk) begin
    if (!rst_n && src_beat != 0) begin
      src_flits[src_no+1] = random_flit();
      src_current <= src_flits[src_no+1];
      src_no <= src_no + 1;
      src_beat <= 0;
    end else if (beat_valid && beat_ready) begin
      if (src_beat == BeatsPerFlit - 1) begin
        src_flits[src_no+1] = random_flit();
        src_current <= src_flits[src_no+1];
        src_no <= src_no + 1;
        src_beat <= 0;
      end else begin
        src_beat <= src_beat + 1;
      end
    end
  end

  // transmit model: what the framer loads in every word time
  bit m_marker_due;
  int m_idx;
  lane_map_t m_map;
  int m_period;
  bit m_skip;
  int m_flit_pos;
  int m_ready_count;
  logic [NUM_LANES-1:0][LaneWordBits-1:0] m_pins;
  logic [NUM_LANES-1:0] m_idle;

  int slot_src[int];
  bit slot_viral[int];
  int slot_tag0[int];
  lane_map_t slot_map[int];
  int period_tag[int];
  lane_map_t period_map[int];
  int tx_words_checked;
  int viral_sent;

  function automatic logic [FlitBits-1:0] slot_flit(input int slot);
    logic [FlitBits-1:0] flit;
    if (slot_src[slot] < 0) return '0;
    flit = src_flits[slot_src[slot]];
    if (slot_viral[slot]) flit ^= ViralMask;
    return flit;
  endfunction

  // lane word of a flit: 64 bytes per word time at x8, 32 at x4
  function automatic logic [LaneWordBits-1:0] flit_word(input int slot, input int word,
                                                        input int lane);
    int bytes_per_word = (map_lanes(slot_map[slot]) == 8) ? 64 : 32;
    int offset = bytes_per_word * word + 8 * rank_of(slot_map[slot], lane);
    logic [FlitBits-1:0] flit = slot_flit(slot);
    return flit[8*offset+:LaneWordBits];
  endfunction

  always @(posedge clk) begin
    int words_per_slot;
    int word;
    int slot_in_period;
    int slot;
    int beat_pos;
    bit second_half;
    bit exp_ready;
    int exp_due;
    int tag;
    lane_map_t new_map;
    logic [NUM_LANES-1:0][LaneWordBits-1:0] next_pins;

    if (!rst_n) begin
      m_marker_due = 1'b1;
      m_idx = 0;
      m_map = FullMap;
      m_period = -1;
      m_skip = 1'b0;
      m_flit_pos = 0;
      m_pins = '0;
      m_idle = '1;
      // the first edge applies a reset that was low from time zero
      if (cycle != 0
          && (tx_data !== '0 || tx_idle !== '1 || beat_ready !== 1'b0 || rx_beat_valid !== 1'b0)) begin
        errors++;
        $error("cycle %0d: transfer or pins not idle in reset", cycle);
      end
    end else begin
      // outputs of this cycle
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (tx_data[lane] !== m_pins[lane]) begin
          errors++;
          $error("cycle %0d lane %0d: pins %h, expected %h", cycle, lane, tx_data[lane],
                 m_pins[lane]);
        end
      end
      if (tx_idle !== m_idle) begin
        errors++;
        $error("cycle %0d: electrical idle %b, expected %b", cycle, tx_idle, m_idle);
      end
      tx_words_checked++;

      words_per_slot = (map_lanes(m_map) == 8) ? 4 : 8;
      word = m_idx % words_per_slot;
      slot_in_period = m_idx / words_per_slot;
      slot = m_period * SlotsPerPeriod + slot_in_period;
      beat_pos = (words_per_slot == 8) ? word / 2 : word;
      second_half = (words_per_slot == 8) && (word % 2 == 1);
      exp_ready = framer_take && !m_marker_due && !second_half && !(m_skip && beat_pos != 0);
      exp_due = m_marker_due ? 1 : (word == 0) ? 0 :
          words_per_slot - word + ((slot_in_period == SlotsPerPeriod - 1) ? 1 : 0);
      if (beat_ready !== exp_ready || flit_due !== DueW'(exp_due)
          || tx_marker !== (framer_take && m_marker_due) || tx_map !== m_map
          || tx_flit_pos !== FlitPosW'(m_flit_pos)) begin
        errors++;
        $error("cycle %0d: ready %b/%b due %0d/%0d marker %b/%b map %h/%h pos %0d/%0d", cycle,
               beat_ready, exp_ready, flit_due, exp_due, tx_marker, framer_take && m_marker_due,
               tx_map, m_map, tx_flit_pos, m_flit_pos);
      end
      if (exp_ready && beat_valid && src_beat != beat_pos) begin
        errors++;
        $error("cycle %0d: source at beat %0d where beat %0d is due", cycle, src_beat, beat_pos);
      end

      // the load of this cycle
      next_pins = m_pins;
      if (framer_take) begin
        tag = m_ready_count + 1;
        if (m_marker_due) begin
          new_map = (NUM_LANES == 4) ? FullMap : next_map;
          m_period++;
          period_tag[m_period] = tag;
          period_map[m_period] = new_map;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            next_pins[lane] = marker_of(new_map, recovery_map, recovery_req,
                                        new_map[lane] ? rank_of(new_map, lane) : lane);
          end
          m_map = new_map;
          m_idx = 0;
          m_marker_due = 1'b0;
        end else begin
          if (word == 0) begin
            m_skip = !beat_valid;
            slot_src[slot] = beat_valid ? src_no : -1;
            slot_viral[slot] = beat_valid && viral;
            slot_tag0[slot] = tag;
            slot_map[slot] = m_map;
            if (beat_valid) m_flit_pos = slot_in_period;
            if (beat_valid && viral) viral_sent++;
          end
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            next_pins[lane] = (!m_map[lane] || m_skip) ? IdleWord : flit_word(slot, word, lane);
          end
          m_idx++;
          if (m_idx == words_per_slot * SlotsPerPeriod) m_marker_due = 1'b1;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!tx_enable[lane]) next_pins[lane] = '0;
      end
      m_pins = next_pins;
      m_idle = ~tx_enable;
    end
    if (phy_take) m_ready_count++;
  end

  // receive scoreboard
  bit sb_synced;
  int sb_slot;
  int sb_beat;
  int sb_syncs;
  int beats_checked;
  int viral_received;
  int latency_min;
  int latency_max;
  int skew_errors;
  int lock_drops;
  logic [NUM_LANES-1:0] last_locked;

  function automatic logic [BeatBits-1:0] expected_beat(input int slot, input int beat);
    lane_map_t lane_map = slot_map[slot];
    bit narrow = map_lanes(lane_map) != 8;
    logic [FlitBits-1:0] flit = slot_flit(slot);
    logic [BeatBits-1:0] data = flit[BeatBits*beat+:BeatBits];
    int tag;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_map[lane]) begin
        for (int half = 0; half < (narrow ? 2 : 1); half++) begin
          tag = slot_tag0[slot] + (narrow ? 2 * beat + half : beat);
          if (u_channel.altered[lane].exists(tag)) begin
            data[256*half+64*rank_of(lane_map, lane)+:64] ^= u_channel.altered[lane][tag];
          end
        end
      end
    end
    return data;
  endfunction

  function automatic int last_arrival(input int slot, input int beat);
    lane_map_t lane_map = slot_map[slot];
    bit narrow = map_lanes(lane_map) != 8;
    int tag = slot_tag0[slot] + (narrow ? 2 * beat + 1 : beat);
    int latest = -1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_map[lane]) begin
        if (!u_channel.arrival[lane].exists(tag)) return -1;
        if (u_channel.arrival[lane][tag] > latest) latest = u_channel.arrival[lane][tag];
      end
    end
    return latest;
  endfunction

  always @(posedge clk) begin
    logic [BeatBits-1:0] expected;
    int arrival;
    int latency;
    int slot;
    if (!rst_n) begin
      sb_synced   = 1'b0;
      last_locked = '0;
    end else begin
      if (rx_beat_valid) begin
        if (!sb_synced) begin
          for (int period = m_period; period >= 0 && period >= m_period - 4; period--) begin
            slot = period * SlotsPerPeriod;
            if (!sb_synced && slot_src.exists(
                    slot
                ) && rx_beat_idx == 0 && rx_beat_data == expected_beat(
                    slot, 0
                )) begin
              sb_synced = 1'b1;
              sb_slot   = slot;
              sb_beat   = 0;
              sb_syncs++;
            end
          end
          if (!sb_synced) begin
            errors++;
            $error("cycle %0d: received beat %0d matches no flit after a marker", cycle,
                   rx_beat_idx);
          end
        end
        if (sb_synced) begin
          expected = expected_beat(sb_slot, sb_beat);
          if (rx_beat_data !== expected || rx_beat_idx !== sb_beat
              || rx_beat_map !== slot_map[sb_slot]) begin
            errors++;
            $error("cycle %0d: slot %0d beat %0d: data %s, index %0d, map %h/%h", cycle, sb_slot,
                   sb_beat, (rx_beat_data === expected) ? "ok" : "wrong", rx_beat_idx, rx_beat_map,
                   slot_map[sb_slot]);
          end
          arrival = last_arrival(sb_slot, sb_beat);
          latency = cycle - arrival;
          if (arrival < 0 || latency != ExpectedLatency) begin
            errors++;
            $error("cycle %0d: slot %0d beat %0d visible %0d cycles after its last word", cycle,
                   sb_slot, sb_beat, latency);
          end
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          // a burst in the channel may hit the header bit itself
          if (sb_beat == 0 && slot_viral[sb_slot] && expected[ViralBit] === 1'b1) begin
            viral_received++;
            if (rx_beat_data[ViralBit] !== 1'b1) begin
              errors++;
              $error("cycle %0d: slot %0d sent viral arrives with the viral bit clear", cycle,
                     sb_slot);
            end
          end
          beats_checked++;
          sb_beat++;
          if (sb_beat == BeatsPerFlit) begin
            sb_beat = 0;
            sb_slot++;
          end
        end
      end
      if (!rx_map_locked) sb_synced = 1'b0;
      if (rx_skew_error) skew_errors++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (last_locked[lane] && !rx_lane_locked[lane]) lock_drops++;
      end
      last_locked = rx_lane_locked;
    end
  end

  // silence limit: no lane stays locked after 5 cycles without a valid word
  localparam int SilenceLimit = 5;

  int quiet[NUM_LANES];
  int silence_losses;
  int quiet_at_loss[NUM_LANES];
  logic [NUM_LANES-1:0] quiet_locked;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) quiet[lane] = 0;
      quiet_locked = '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (quiet[lane] >= SilenceLimit && rx_lane_locked[lane]) begin
          errors++;
          $error("cycle %0d: lane %0d locked after %0d cycles without a valid word", cycle, lane,
                 quiet[lane]);
        end
        if (quiet_locked[lane] && !rx_lane_locked[lane]) begin
          quiet_at_loss[lane] = quiet[lane];
          if (quiet[lane] == SilenceLimit) silence_losses++;
        end
        quiet[lane] = rx_valid[lane] ? 0 : quiet[lane] + 1;
      end
      quiet_locked = rx_lane_locked;
    end
  end

  // traffic knobs
  localparam int BurstReach = 32;
  int viral_every;
  int burst_every;

  always @(negedge clk) begin
    viral <= (viral_every != 0) && ($urandom_range(1, viral_every) == 1);
  end

  always @(negedge clk) begin
    int lane;
    if (rst_n && burst_every != 0 && $urandom_range(1, burst_every) == 1) begin
      lane = $urandom_range(0, NUM_LANES - 1);
      // a burst still in the channel keeps its word
      if (u_channel.burst_tag[lane] + BurstReach < m_ready_count) begin
        u_channel.burst_tag[lane]  = m_ready_count + 4;
        u_channel.burst_mask[lane] = u_channel.burst($urandom_range(0, 63), $urandom_range(1, 57));
      end
    end
  end

  // test steps

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_markers(input int count);
    repeat (count) begin
      do @(negedge clk); while (!tx_marker);
    end
  endtask

  // markers reach the receiver a few cycles after they leave
  task automatic settle(input int markers);
    wait_markers(markers);
    wait_cycles(30);
  endtask

  task automatic wait_map_locked(input lane_map_t lane_map, input int timeout);
    int waited = 0;
    while (!(rx_map_locked && rx_map == lane_map && sb_synced) && waited < timeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= timeout) begin
      errors++;
      $error("cycle %0d: map %h not locked within %0d cycles (map %h, locked %b, lanes %b)", cycle,
             lane_map, timeout, rx_map, rx_map_locked, rx_lane_locked);
    end
  endtask

  task automatic check_lane(input int lane, input bit locked, input string why);
    if (rx_lane_locked[lane] !== locked) begin
      errors++;
      $error("cycle %0d: lane %0d locked %b, expected %b (%s)", cycle, lane, rx_lane_locked[lane],
             locked, why);
    end
  endtask

  // Two good markers relock a lane. A random burst on one of them costs a
  // marker period or two more.
  task automatic wait_relock(input int lane, input string why);
    int markers = 0;
    settle(3);
    while (!rx_lane_locked[lane] && markers < 3) begin
      wait_markers(1);
      wait_cycles(30);
      markers++;
    end
    check_lane(lane, 1'b1, why);
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // the next marker's tag when the width stays the same
  function automatic int next_marker_tag();
    return period_tag[m_period] + 1 + ((map_lanes(m_map) == 8) ? 256 : 512);
  endfunction

  task automatic corrupt_next_marker(input int lane);
    int tag = next_marker_tag();
    u_channel.burst_tag[lane]  = tag;
    u_channel.burst_mask[lane] = 64'h0000_0100_0000_0000;
    do @(negedge clk); while (m_ready_count <= tag + 8);
  endtask

  // a random x4 map that holds the lane or leaves it out
  function automatic lane_map_t narrow_map(input int lane, input bit member,
                                           input lane_map_t avoid);
    lane_map_t lane_map;
    do begin
      lane_map = '0;
      while (map_lanes(lane_map) < 4) lane_map[$urandom_range(0, 7)] = 1'b1;
    end while (lane_map[lane] != member || lane_map == avoid);
    return lane_map;
  endfunction

  task automatic switch_map(input lane_map_t lane_map);
    next_map = lane_map;
    wait_markers(1);
    wait_map_locked(lane_map, 1200);
    check(sb_syncs == 1, "the switch dropped beats");
  endtask

  int worst_lane;

  task automatic scenario_x8;
    wait_map_locked(FullMap, 1500);
    wait_markers(3);
    check(lock_drops == 0 && sb_syncs == 1, "lanes dropped at x8 without a fault");

    // two bad markers keep the lane, a third drops it, with no random burst
    // on the markers around them
    burst_every = 0;
    wait_markers(2);
    corrupt_next_marker(2);
    corrupt_next_marker(2);
    check_lane(2, 1'b1, "after two bad markers");
    check(sb_syncs == 1, "two bad markers cost beats");
    corrupt_next_marker(6);
    corrupt_next_marker(6);
    corrupt_next_marker(6);
    check_lane(6, 1'b0, "after three bad markers");
    check(rx_active_lost && !rx_map_locked, "losing an active lane keeps the map locked");
    burst_every = 30;
    wait_map_locked(FullMap, 1500);
    check(sb_syncs == 2, "relock after the lost lane");
    wait_markers(4);
  endtask

  task automatic scenario_x4;
    lane_map_t map_a;
    lane_map_t map_b;
    lane_map_t map_c;
    wait_map_locked(FullMap, 1500);
    wait_markers(1);

    // the most skewed lane on standby, twice, then active
    map_a = narrow_map(worst_lane, 1'b0, '0);
    map_b = narrow_map(worst_lane, 1'b0, map_a);
    map_c = narrow_map(worst_lane, 1'b1, map_b);
    $display("maps %h %h %h, most skewed lane %0d", map_a, map_b, map_c, worst_lane);
    switch_map(map_a);
    wait_markers(2);
    switch_map(map_b);
    wait_markers(2);
    switch_map(map_c);
    wait_markers(1);
    switch_map(FullMap);
    wait_markers(2);
    check(lock_drops == 0, "a lane dropped across the switches");
  endtask

  task automatic scenario_faults;
    lane_map_t map_a;
    int standby;
    int active;
    wait_map_locked(FullMap, 1500);
    map_a = narrow_map(worst_lane, 1'b0, '0);
    switch_map(map_a);
    standby = worst_lane;
    do active = $urandom_range(0, 7); while (!map_a[active]);

    // recovery request in the markers, which a random burst must not hit
    burst_every = 0;
    wait_markers(1);
    recovery_map = ~map_a;
    recovery_req = 1'b1;
    settle(1);
    wait_cycles(40);
    check(rx_recovery_req && rx_recovery_map == ~map_a, "recovery request not seen");
    recovery_req = 1'b0;
    settle(1);
    wait_cycles(40);
    check(!rx_recovery_req, "recovery request held after it was withdrawn");
    burst_every = 30;

    // a stuck standby lane drops out alone
    u_channel.stuck[standby] = 1'b1;
    settle(4);
    check_lane(standby, 1'b0, "stuck standby lane");
    check(rx_map_locked && sb_syncs == 1, "a standby fault stopped the beats");
    u_channel.stuck[standby] = 1'b0;
    wait_relock(standby, "standby lane after the fault cleared");

    // block lock, electrical idle and a dropout on the standby lane
    u_channel.lock_low[standby] = 1'b1;
    wait_cycles(10);
    check_lane(standby, 1'b0, "block lock low");
    u_channel.lock_low[standby]  = 1'b0;
    u_channel.idle_high[standby] = 1'b1;
    settle(3);
    check_lane(standby, 1'b0, "electrical idle high");
    u_channel.idle_high[standby] = 1'b0;
    u_channel.dropout_until[standby] = cycle + 100;
    wait_relock(standby, "after a dropout");
    check(rx_map_locked && sb_syncs == 1, "standby faults stopped the beats");
    check(skew_errors == 0, "skew error without skew");

    // a standby lane beyond the skew window
    u_channel.skew[standby] = 14;
    settle(4);
    check(skew_errors != 0, "standby lane beyond the window raised no skew error");
    check(rx_map_locked && sb_syncs == 1, "the skewed standby lane stopped the beats");
    // the lane retrains to a legal skew, which drops the words it held back
    u_channel.skew[standby] = 2;
    u_channel.dropout_until[standby] = cycle + 20;
    wait_relock(standby, "standby lane back in the window");

    // a disabled transmit lane goes to electrical idle
    tx_enable[standby] = 1'b0;
    wait_cycles(20);
    check_lane(standby, 1'b0, "transmit lane disabled");
    tx_enable[standby] = 1'b1;
    wait_relock(standby, "transmit lane enabled again");

    // an active lane sticks: the map is lost until the transmitter leaves it
    u_channel.stuck[active] = 1'b1;
    settle(4);
    check(rx_active_lost && !rx_map_locked, "stuck active lane not reported");
    switch_map_recover(narrow_map(active, 1'b0, map_a));
    u_channel.stuck[active] = 1'b0;
    settle(3);
    switch_map_recover(FullMap);
  endtask

  task automatic switch_map_recover(input lane_map_t lane_map);
    int syncs = sb_syncs;
    next_map = lane_map;
    wait_markers(1);
    wait_map_locked(lane_map, 2500);
    wait_markers(1);
    check(sb_syncs <= syncs + 1, "more than one resync after recovery");
  endtask

  // the lane delivers nothing from the next marker on, so the read waits at
  // a boundary
  task automatic silence_from_marker(input int lane);
    u_channel.silent_tag[lane] = next_marker_tag();
    while (!u_channel.silent[lane]) @(negedge clk);
    wait_cycles(SilenceLimit + 8);
  endtask

  task automatic release_silence(input int lane);
    u_channel.silent[lane] = 1'b0;
    u_channel.silent_tag[lane] = -1;
    wait_relock(lane, "relock once valid words return");
  endtask

  function automatic int standby_of(input lane_map_t lane_map);
    int lane;
    do lane = $urandom_range(0, NUM_LANES - 1); while (lane_map[lane]);
    return lane;
  endfunction

  task automatic scenario_silence;
    lane_map_t map_a;
    lane_map_t map_b;
    lane_map_t map_c;
    int lane;
    int syncs;
    int skews;
    int losses;
    wait_map_locked(FullMap, 1500);
    wait_markers(1);
    check(lock_drops == 0, "lanes dropped at x8 without a fault");

    // an active lane stops at its marker
    lane = $urandom_range(0, NUM_LANES - 1);
    silence_from_marker(lane);
    check_lane(lane, 1'b0, "active lane silent from its marker");
    check(rx_active_lost && !rx_map_locked, "silent active lane not reported");
    check(silence_losses == 1 && quiet_at_loss[lane] == SilenceLimit,
          "active lane at a boundary not dropped by the silence limit");
    map_a = narrow_map(lane, 1'b0, '0);
    switch_map_recover(map_a);
    check(!rx_active_lost, "lane lost after recovery to a map without it");
    release_silence(lane);

    // a standby lane stops inside a period and nothing else moves
    lane   = standby_of(map_a);
    syncs  = sb_syncs;
    skews  = skew_errors;
    losses = silence_losses;
    wait_cycles($urandom_range(20, 200));
    u_channel.silent[lane] = 1'b1;
    wait_cycles(SilenceLimit + 8);
    check_lane(lane, 1'b0, "silent standby lane");
    check(silence_losses == losses + 1 && quiet_at_loss[lane] == SilenceLimit,
          "standby lane not dropped by the silence limit");
    check(rx_map_locked && !rx_active_lost && sb_syncs == syncs && skew_errors == skews,
          "a silent standby lane disturbed the active lanes");
    release_silence(lane);
    check(rx_map_locked && sb_syncs == syncs,
          "relock of a standby lane disturbed the active lanes");

    // an active lane stops at a random point at x8
    switch_map_recover(FullMap);
    lane = $urandom_range(0, NUM_LANES - 1);
    wait_cycles($urandom_range(20, 300));
    u_channel.silent[lane] = 1'b1;
    wait_cycles(SilenceLimit + 8);
    check_lane(lane, 1'b0, "active lane silent inside a period");
    check(rx_active_lost && !rx_map_locked, "silent active lane not reported");
    map_b = narrow_map(lane, 1'b0, '0);
    switch_map_recover(map_b);
    check(!rx_active_lost, "lane lost after recovery to a map without it");
    release_silence(lane);

    // a lane of the map being adopted stops at the marker that announces it
    lane = standby_of(map_b);
    losses = silence_losses;
    next_map = FullMap;
    silence_from_marker(lane);
    check_lane(lane, 1'b0, "silent lane of the announced map");
    check(silence_losses == losses + 1,
          "lane of the announced map not dropped by the silence limit");
    check(rx_active_lost && !rx_map_locked && rx_map == map_b,
          "lost lane of the announced map not reported");
    map_c = narrow_map(lane, 1'b0, '0);
    switch_map_recover(map_c);
    check(!rx_active_lost, "lane lost after recovery to a map without it");
    release_silence(lane);
    switch_map_recover(FullMap);
    wait_markers(2);
  endtask

  // one bad marker on a random lane, on the marker that carries a new map or
  // one period before it, with and without a change of width
  task automatic scenario_marker_switch;
    lane_map_t map_a;
    lane_map_t map_b;
    int lane;
    int syncs;
    bit on_switch;
    wait_map_locked(FullMap, 1500);
    burst_every = 0;
    map_a = FullMap;
    for (int round = 0; round < 16; round++) begin
      if ($urandom_range(0, 1) && map_a != FullMap) map_b = FullMap;
      else map_b = narrow_map($urandom_range(0, 7), 1'b1, map_a);
      lane = $urandom_range(0, NUM_LANES - 1);
      on_switch = $urandom_range(0, 1);
      syncs = sb_syncs;
      if (on_switch) begin
        next_map = map_b;
        corrupt_next_marker(lane);
      end else begin
        corrupt_next_marker(lane);
        next_map = map_b;
      end
      wait_map_locked(map_b, 3000);
      wait_markers(2);
      $display("%h to %h, bad marker on lane %0d %s", map_a, map_b, lane,
               on_switch ? "at the switch" : "one period before");
      check(sb_syncs == syncs && lock_drops == 0, "a bad marker at a switch cost beats or a lane");
      map_a = map_b;
    end
  endtask

  // Two bad markers in a row on a lane of a new map, the marker before the
  // switch and the one that carries the map, hold the map back until the
  // lane takes a good marker or relocks.
  localparam int MarkerPairBound = 1110;

  int marker_pair_worst;

  task automatic scenario_marker_pair;
    lane_map_t map_a;
    lane_map_t map_b;
    int lane;
    int period_b;
    int arrived;
    int took;
    wait_map_locked(FullMap, 1500);
    burst_every = 0;
    map_a = FullMap;
    marker_pair_worst = 0;
    for (int round = 0; round < 12; round++) begin
      if (map_a == FullMap) map_b = narrow_map($urandom_range(0, 7), 1'b1, map_a);
      else if (round % 3 == 2) map_b = FullMap;
      else map_b = narrow_map($urandom_range(0, 7), 1'b1, map_a);
      do lane = $urandom_range(0, NUM_LANES - 1); while (!map_b[lane]);
      corrupt_next_marker(lane);
      next_map = map_b;
      corrupt_next_marker(lane);
      period_b = m_period;
      arrived  = 0;
      for (int other = 0; other < NUM_LANES; other++) begin
        int at = u_channel.arrival[other][period_tag[period_b]];
        if (at > arrived) arrived = at;
      end
      while (!(rx_map_locked && rx_map == map_b) && cycle - arrived <= 4 * MarkerPairBound) begin
        @(negedge clk);
      end
      took = cycle - arrived;
      $display("%h to %h, two bad markers on lane %0d, map adopted %0d cycles after its marker",
               map_a, map_b, lane, took);
      check(took <= MarkerPairBound, $sformatf(
            "map %h adopted %0d cycles after its marker, bound %0d", map_b, took, MarkerPairBound));
      if (took > marker_pair_worst) marker_pair_worst = took;
      wait_map_locked(map_b, 1500);
      wait_markers(2);
      map_a = map_b;
    end
    $display("two bad markers: map adopted at most %0d cycles after its marker", marker_pair_worst);
  endtask

  task automatic scenario_reset;
    lane_map_t map_a;
    wait_map_locked(FullMap, 1500);
    map_a = narrow_map(worst_lane, 1'b0, '0);
    switch_map(map_a);
    wait_cycles($urandom_range(1, 500));
    rst_n = 1'b0;
    next_map = FullMap;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_map_locked(FullMap, 1500);
    check(sb_syncs == 2, "relock after reset");
    wait_markers(6);
  endtask

  task automatic scenario_narrow_build;
    wait_map_locked(FullMap, 2500);
    burst_every = 0;
    wait_markers(2);
    corrupt_next_marker(1);
    corrupt_next_marker(1);
    check_lane(1, 1'b1, "after two bad markers");
    burst_every = 30;
    u_channel.dropout_until[3] = cycle + 60;
    wait_markers(1);
    wait_map_locked(FullMap, 2500);
    check(sb_syncs == 2, "relock after a dropout");

    // an active lane falls silent and comes back
    wait_markers(1);
    silence_from_marker(2);
    check_lane(2, 1'b0, "active lane silent from its marker");
    check(rx_active_lost && silence_losses == 1, "silent active lane not reported");
    u_channel.silent[2] = 1'b0;
    u_channel.silent_tag[2] = -1;
    wait_map_locked(FullMap, 2500);
    check(sb_syncs == 3, "relock after a silent lane");
    wait_markers(4);
  endtask

  // The 8-lane build adopts the x4 map without the bad lane at the next
  // marker, and the 4-lane build, which has no such map, adopts none.
  task automatic adopt_without(int lane, lane_map_t bad, string what);
    lane_map_t map_a;
    if (NUM_LANES == 8) begin
      map_a = narrow_map(lane, 1'b0, '0);
      next_map = map_a;
      wait_markers(1);
      wait_map_locked(map_a, 1500);
      check(sb_syncs == 1, "the first adoption did not start the beats");
      wait_cycles(2);
      check(rx_missing == '0 && !rx_active_lost, $sformatf(
            "a lane missing on the map without the %s lane", what));
    end else begin
      settle(3);
      check(rx_map == '0 && lane_map_t'(rx_missing) == bad, $sformatf(
            "the 4-lane build adopted a map with a %s lane", what));
    end
  endtask

  // A lane dead or silent from reset is missing once the other lanes lock,
  // no map that names it is adopted, and a map without it is.
  task automatic scenario_dead_from_reset;
    int lane;
    int markers;
    bit silent_lane;
    lane_map_t dead;
    lane = $urandom_range(0, NUM_LANES - 1);
    silent_lane = $urandom_range(0, 1);
    dead = '0;
    dead[lane] = 1'b1;
    if (silent_lane) u_channel.silent[lane] = 1'b1;
    else u_channel.stuck[lane] = 1'b1;
    $display("lane %0d %s from reset", lane, silent_lane ? "silent" : "dead");

    markers = 0;
    settle(2);
    while ((lane_map_t'(rx_lane_locked) | dead) != FullMap && markers < 4) begin
      settle(1);
      markers++;
    end
    check((lane_map_t'(rx_lane_locked) | dead) == FullMap && !rx_lane_locked[lane], $sformatf(
          "locked lanes %b with lane %0d dead", rx_lane_locked, lane));
    settle(1);
    check(rx_map == '0 && !rx_map_locked && !rx_active_lost,
          "a map naming the dead lane was adopted");
    check(lane_map_t'(rx_missing) == dead, $sformatf("missing %b, expected %b", rx_missing, dead));

    adopt_without(lane, dead, "dead");

    u_channel.stuck[lane]  = 1'b0;
    u_channel.silent[lane] = 1'b0;
    if (NUM_LANES == 8) begin
      wait_relock(lane, "dead lane relocks once its words return");
      switch_map(FullMap);
    end else begin
      wait_map_locked(FullMap, 2500);
      check(sb_syncs == 1, "the first adoption did not start the beats");
    end
    check(rx_missing == '0, "a lane missing at x8 with every lane locked");
    wait_markers(6);
  endtask

  // A lane that trails the others by more than its FIFO from reset locks on
  // its markers but can never be read with them. It must count as unlocked
  // and missing, and a map without it must be adopted.
  task automatic scenario_late_from_reset;
    int lane;
    lane_map_t late;
    lane = $urandom_range(0, NUM_LANES - 1);
    late = '0;
    late[lane] = 1'b1;
    u_channel.skew[lane] = 14;
    $display("lane %0d 14 words late from reset", lane);

    settle(5);
    check(rx_map == '0 && !rx_map_locked, "a map naming the late lane was adopted");
    check(lane_map_t'(rx_lane_locked) == (FullMap & ~late), $sformatf(
          "locked lanes %b with lane %0d late", rx_lane_locked, lane));
    check(lane_map_t'(rx_missing) == late, $sformatf("missing %b, expected %b", rx_missing, late));
    check(skew_errors != 0, "the late lane raised no skew error");

    adopt_without(lane, late, "late");

    // back in step, which drops the words the lane held back
    u_channel.skew[lane] = 0;
    u_channel.dropout_until[lane] = cycle + 20;
    if (NUM_LANES == 8) begin
      wait_relock(lane, "late lane back in step");
      switch_map(FullMap);
    end else begin
      wait_map_locked(FullMap, 2500);
      check(sb_syncs == 1, "the first adoption did not start the beats");
    end
    check(rx_missing == '0, "a lane missing at x8 with every lane in step");

    // long enough for the end checks, because the 4-lane build carries no
    // beats until the lane is back in step
    wait_markers(12);
  endtask

  initial begin
    int max_skew;
    errors = 0;
    cycle = 0;
    tx_ready = 1'b0;
    phy_take = 1'b0;
    framer_take = 1'b0;
    viral = 1'b0;
    rst_n = 1'b0;
    src_no = 0;
    src_beat = 0;
    src_flits[0] = random_flit();
    src_current = src_flits[0];
    next_map = FullMap;
    recovery_req = 1'b0;
    recovery_map = '0;
    tx_enable = '1;
    rx_enable = '1;
    viral_every = 0;
    burst_every = 0;
    m_ready_count = 0;
    latency_min = 1 << 30;
    latency_max = -1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "x8";
    src_on = scenario != "late_source";

    // reference checks of the viral pattern
    check(ViralMask[ViralBit] && (ViralMask[CrcBit-1:ViralBit+1] == '0),
          "viral mask touches more than the viral bit before the CRC");

    // skew 0 to 2 words with the largest on one lane, phases at random
    worst_lane = $urandom_range(0, NUM_LANES - 1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      u_channel.skew[lane]  = (lane == worst_lane) ? 2 : $urandom_range(0, 1);
      u_channel.phase[lane] = $urandom_range(0, 15);
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (scenario == "late_source") begin
      repeat (9) @(negedge clk);
      src_on = 1'b1;
    end
    viral_every = 25;
    burst_every = 30;

    case (scenario)
      "x8", "late_source": scenario_x8();
      "x4": scenario_x4();
      "faults": scenario_faults();
      "reset": scenario_reset();
      "narrow_build": scenario_narrow_build();
      "silence": scenario_silence();
      "marker_switch": scenario_marker_switch();
      "dead_from_reset": scenario_dead_from_reset();
      "late_from_reset": scenario_late_from_reset();
      "marker_pair": scenario_marker_pair();
      default: begin
        errors++;
        $error("unknown scenario %s", scenario);
      end
    endcase

    // enough was seen
    check(beats_checked > 1500, $sformatf("only %0d beats checked", beats_checked));
    check(viral_received > 10, $sformatf("only %0d viral flits received", viral_received));
    check(sb_synced && (sb_slot > (m_period - 1) * SlotsPerPeriod), "receiver fell behind");
    $display(
        "%s: %0d transmit cycles, %0d beats, latency %0d to %0d, %0d viral flits, %0d resyncs, %0d skew errors, %0d lane drops",
        scenario, tx_words_checked, beats_checked, latency_min, latency_max, viral_received,
        sb_syncs, skew_errors, lock_drops);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  // phy transmit ready, 15 cycles in 16, one cycle ahead of the take
  always @(posedge clk) begin
    tx_ready <= (cycle + 2) % 16 != 7;
    phy_take <= tx_ready;
    framer_take <= rst_n && tx_ready;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
