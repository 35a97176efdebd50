module fer_lane_channel #(
    parameter int NUM_LANES = 8,
    parameter int LATENCY = 3,
    // in_ready high in cycle t takes the word of cycle t+1, as the block's PHY does
    parameter bit EARLY_READY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // from the transmitter
    input  logic [NUM_LANES-1:0][63:0] in_data,
    input  logic [NUM_LANES-1:0]       in_elec_idle,
    output logic                       in_ready,

    // to the receiver
    output logic [NUM_LANES-1:0][63:0] out_data,
    output logic [NUM_LANES-1:0]       out_valid,
    output logic [NUM_LANES-1:0]       out_block_lock,
    output logic [NUM_LANES-1:0]       out_elec_idle
);

  localparam int GapPeriod = 16;
  localparam int MaxSkewWords = 2;
  localparam int MaxBurstBits = 57;
  localparam int RandomBurstSpacing = 32;
  localparam int RandomBurstLead = 4;
  localparam bit [31:0] MarkerPattern = 32'h4F1D_B7A2;
  localparam int FlitsPerMarker = 64;
  localparam int FlitBytes = 256;

  typedef struct {
    bit [63:0]       word;
    longint unsigned due;
  } entry_t;

  typedef struct {
    longint unsigned start_bit;
    int              length;
  } burst_t;

  longint unsigned cycle;
  int latency;
  int ready_phase;
  bit ready_before;
  int gap_phase[NUM_LANES];
  int skew[NUM_LANES];
  longint unsigned word_count[NUM_LANES];
  longint unsigned words_in[NUM_LANES];
  longint unsigned words_lost[NUM_LANES];
  int unsigned bursts_applied[NUM_LANES];
  bit stuck[NUM_LANES];
  bit valid_stopped[NUM_LANES];
  bit dead[NUM_LANES];
  bit [63:0] stuck_value[NUM_LANES];
  longint unsigned dropout_until[NUM_LANES];
  longint unsigned lock_drop_until[NUM_LANES];
  longint unsigned idle_until[NUM_LANES];
  longint unsigned valid_low_until[NUM_LANES];
  entry_t lane_q[NUM_LANES][$];
  longint unsigned words_passed[NUM_LANES];
  bit flapping[NUM_LANES];
  int flap_markers_left[NUM_LANES];
  int flap_every[NUM_LANES];
  int flap_offset[NUM_LANES];
  int flap_words[NUM_LANES];
  int unsigned markers_passed[NUM_LANES];
  longint unsigned next_marker[NUM_LANES];
  longint unsigned last_marker[NUM_LANES];
  bit next_marker_known[NUM_LANES];
  int unsigned flaps[NUM_LANES];
  burst_t burst_q[NUM_LANES][$];

  // bursts that would fall on an alignment marker are not applied
  bit spare_markers;
  int unsigned markers_hit;
  longint unsigned last_marker_hit;
  int random_gap;
  bit [NUM_LANES-1:0] random_lanes;
  longint unsigned random_next;
  int unsigned random_bursts;

  // controls

  task automatic set_skew(input int lane, input int ui);
    if (ui < 0 || ui > 64 * MaxSkewWords) $error("%m: skew of %0d UI is out of range", ui);
    skew[lane] = (ui + 32) / 64;
  endtask

  // cycles from a word's acceptance to its earliest delivery, before skew
  task automatic set_latency(input int cycles);
    if (cycles < 1) $error("%m: latency of %0d cycles", cycles);
    latency = cycles;
  endtask

  task automatic set_gap_phase(input int lane, input int phase);
    gap_phase[lane] = phase % GapPeriod;
  endtask

  task automatic set_ready_phase(input int phase);
    ready_phase = phase % GapPeriod;
  endtask

  // start_bit counts bits of the lane's delivered stream, 64 to a word
  task automatic inject_burst(input int lane, input longint unsigned start_bit, input int length);
    burst_t burst;
    if (length < 1 || length > MaxBurstBits) $error("%m: burst of %0d bits", length);
    burst.start_bit = start_bit;
    burst.length = length;
    burst_q[lane].push_back(burst);
  endtask

  task automatic stuck_lane(input int lane, input bit [63:0] value);
    stuck[lane] = 1'b1;
    stuck_value[lane] = value;
  endtask

  // valid low for good, with block lock high and electrical idle low
  task automatic stop_valid(input int lane);
    valid_stopped[lane] = 1'b1;
  endtask

  // block lock low and electrical idle high for good, words lost
  task automatic kill_lane(input int lane);
    dead[lane] = 1'b1;
  endtask

  // A lane out of step by more than the deskew window, as after a slip in
  // the PHY. Queued words are dropped, so a lane set back to zero falls out
  // of its marker spacing and relocks in step.
  task automatic slip_lane(input int lane, input int words);
    skew[lane] = words;
    words_lost[lane] += longint'(lane_q[lane].size());
    lane_q[lane].delete();
  endtask

  // Block lock low for a few words next to every marker of the lane, or to
  // every second or later one, timed from the spacing the last marker's map
  // gives. The offset of the first word lost counts from the marker, negative
  // before it, and the window never holds the marker itself. Windows after
  // every second marker let the lane lock on the two markers between drops.
  // The lane stops after the given number of markers, or never for zero.
  task automatic flap_lane(input int lane, input int markers, input int every = 1,
                           input int offset = -8, input int words = 4);
    if (every < 1 || words < 1 || (offset < 0 && offset + words > 0) || offset == 0)
      $error("%m: lock drops of %0d words at offset %0d every %0d markers", words, offset, every);
    flapping[lane] = 1'b1;
    flap_markers_left[lane] = markers;
    flap_every[lane] = every;
    flap_offset[lane] = offset;
    flap_words[lane] = words;
    markers_passed[lane] = 0;
  endtask

  task automatic release_lane(input int lane);
    flapping[lane] = 1'b0;
    stuck[lane] = 1'b0;
    valid_stopped[lane] = 1'b0;
    dead[lane] = 1'b0;
    dropout_until[lane] = 0;
    lock_drop_until[lane] = 0;
    idle_until[lane] = 0;
    valid_low_until[lane] = 0;
  endtask

  task automatic dropout(input int lane, input int cycles);
    dropout_until[lane] = cycle + longint'(cycles);
  endtask

  // block lock low alone, or electrical idle high alone, words lost
  task automatic lock_drop(input int lane, input int cycles);
    lock_drop_until[lane] = cycle + longint'(cycles);
  endtask

  task automatic elec_idle(input int lane, input int cycles);
    idle_until[lane] = cycle + longint'(cycles);
  endtask

  // Valid held low with lock kept loses the words, as a PHY without a
  // buffer would. Holding them back would add skew that never drains.
  task automatic valid_low(input int lane, input int cycles);
    valid_low_until[lane] = cycle + longint'(cycles);
  endtask

  // a mean gap of zero stops the random bursts
  task automatic set_random_bursts(input int mean_gap, input bit [NUM_LANES-1:0] lanes);
    random_gap   = mean_gap;
    random_lanes = lanes;
    random_next  = cycle + RandomBurstSpacing + $urandom_range(2 * mean_gap);
  endtask

  // the next word the lane will deliver, zero if none is queued
  function automatic bit [63:0] next_word(input int lane);
    return lane_q[lane].size() != 0 ? lane_q[lane][0].word : '0;
  endfunction

  // first bit of the lane's stream not yet delivered
  function automatic longint unsigned next_bit(input int lane);
    return 64 * word_count[lane];
  endfunction

  // faults on delivered words

  function automatic bit [63:0] burst_mask(input int lane);
    bit [63:0] mask = '0;
    longint unsigned first = 64 * word_count[lane];
    for (int index = burst_q[lane].size() - 1; index >= 0; index--) begin
      burst_t burst = burst_q[lane][index];
      for (int offset = 0; offset < burst.length; offset++) begin
        longint unsigned position = burst.start_bit + longint'(offset);
        if (position >= first && position < first + 64) mask[position-first] = 1'b1;
      end
      if (burst.start_bit + longint'(burst.length) <= first + 64) begin
        if (burst.start_bit + longint'(burst.length) > first) bursts_applied[lane]++;
        burst_q[lane].delete(index);
      end
    end
    return mask;
  endfunction

  // Random bursts keep RandomBurstSpacing cycles apart, so no flit gets two
  // and every one stays correctable.
  task automatic random_step();
    int lane;
    int length;
    if (random_gap == 0 || random_lanes == 0 || cycle < random_next) return;
    do lane = $urandom_range(NUM_LANES - 1); while (!random_lanes[lane]);
    length = $urandom_range(MaxBurstBits, 1);
    inject_burst(lane, next_bit(lane) + 64 * RandomBurstLead + $urandom_range(63), length);
    random_bursts++;
    random_next = cycle + RandomBurstSpacing + $urandom_range(2 * random_gap);
  endtask

  // marker positions, counted in words taken off the lane whether delivered
  // or lost

  function automatic bit marker_word(bit [63:0] word);
    int lanes = $countones(word[31:24]);
    return word[63:32] == MarkerPattern && (lanes == 4 || lanes == 8);
  endfunction

  function automatic void pass_word(input int lane, input bit [63:0] word);
    if (marker_word(word)) begin
      last_marker[lane] = words_passed[lane];
      next_marker[lane] = words_passed[lane] + 1 + FlitsPerMarker * FlitBytes
          / (8 * $countones(word[31:24]));
      next_marker_known[lane] = 1'b1;
      markers_passed[lane]++;
      if (flapping[lane] && flap_markers_left[lane] > 0) begin
        flap_markers_left[lane]--;
        if (flap_markers_left[lane] == 0) flapping[lane] = 1'b0;
      end
    end
    words_passed[lane]++;
  endfunction

  function automatic bit in_flap_window(input int lane);
    longint here = longint'(words_passed[lane]);
    longint marker;
    int number;
    if (!flapping[lane] || !next_marker_known[lane]) return 1'b0;
    if (flap_offset[lane] < 0) begin
      marker = longint'(next_marker[lane]);
      number = markers_passed[lane] + 1;
    end else begin
      marker = longint'(last_marker[lane]);
      number = markers_passed[lane];
    end
    return number % flap_every[lane] == 0 && here >= marker + flap_offset[lane]
        && here < marker + flap_offset[lane] + flap_words[lane];
  endfunction

  // Words of the window are lost one a cycle. A marker met early, as after a
  // reset of the transmitter, is delivered and starts the count again.
  task automatic flap_step(input int lane);
    out_block_lock[lane] <= 1'b0;
    out_elec_idle[lane]  <= 1'b0;
    out_valid[lane]      <= 1'b0;
    if (lane_q[lane].size() != 0 && lane_q[lane][0].due <= cycle) begin
      pass_word(lane, lane_q[lane].pop_front().word);
      words_lost[lane]++;
    end
  endtask

  task automatic lane_step(input int lane);
    bit dropped = cycle < dropout_until[lane] || in_elec_idle[lane] || dead[lane];
    bit lock_low = cycle < lock_drop_until[lane];
    bit idle_high = cycle < idle_until[lane];
    bit down = dropped || lock_low || idle_high;
    out_block_lock[lane] <= !(dropped || lock_low);
    out_elec_idle[lane]  <= dropped || idle_high;
    if (down) begin
      while (lane_q[lane].size() != 0 && lane_q[lane][0].due <= cycle) begin
        pass_word(lane, lane_q[lane].pop_front().word);
        words_lost[lane]++;
      end
      out_valid[lane] <= 1'b0;
      return;
    end
    if (in_flap_window(lane) && !(lane_q[lane].size() != 0 && marker_word(lane_q[lane][0].word)))
    begin
      if (out_block_lock[lane]) flaps[lane]++;
      flap_step(lane);
      return;
    end
    if (cycle < valid_low_until[lane] || valid_stopped[lane]) begin
      while (lane_q[lane].size() != 0 && lane_q[lane][0].due <= cycle) begin
        pass_word(lane, lane_q[lane].pop_front().word);
        words_lost[lane]++;
      end
      out_valid[lane] <= 1'b0;
      return;
    end
    if (int'(cycle % GapPeriod) != gap_phase[lane] && lane_q[lane].size() != 0 &&
        lane_q[lane][0].due <= cycle) begin
      bit [63:0] word = lane_q[lane].pop_front().word;
      bit [63:0] mask = burst_mask(lane);
      pass_word(lane, word);
      if (mask != 0 && word[63:32] == MarkerPattern) begin
        markers_hit++;
        last_marker_hit = cycle;
      end
      if (!(spare_markers && word[63:32] == MarkerPattern)) word ^= mask;
      if (stuck[lane]) word = stuck_value[lane];
      out_data[lane]  <= word;
      out_valid[lane] <= 1'b1;
      word_count[lane]++;
    end else begin
      out_valid[lane] <= 1'b0;
    end
  endtask

  // The outputs start idle, because the monitors count valid words from the
  // first edge, before the first edge in reset.
  initial begin
    in_ready = 1'b0;
    out_data = '0;
    out_valid = '0;
    out_block_lock = '0;
    out_elec_idle = '1;
    cycle = 0;
    latency = LATENCY;
    ready_phase = 0;
    ready_before = 1'b0;
    spare_markers = $test$plusargs("spare_markers");
    markers_hit = 0;
    last_marker_hit = 0;
    random_gap = 0;
    random_lanes = '0;
    random_next = 0;
    random_bursts = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      gap_phase[lane] = 0;
      skew[lane] = 0;
      word_count[lane] = 0;
      words_in[lane] = 0;
      words_lost[lane] = 0;
      bursts_applied[lane] = 0;
      stuck[lane] = 1'b0;
      valid_stopped[lane] = 1'b0;
      dead[lane] = 1'b0;
      stuck_value[lane] = '0;
      dropout_until[lane] = 0;
      lock_drop_until[lane] = 0;
      idle_until[lane] = 0;
      valid_low_until[lane] = 0;
      words_passed[lane] = 0;
      flapping[lane] = 1'b0;
      flap_markers_left[lane] = 0;
      flap_every[lane] = 1;
      flap_offset[lane] = 0;
      flap_words[lane] = 0;
      markers_passed[lane] = 0;
      last_marker[lane] = 0;
      next_marker[lane] = 0;
      next_marker_known[lane] = 1'b0;
      flaps[lane] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_q[lane].delete();
        next_marker_known[lane] = 1'b0;
      end
      in_ready <= 1'b0;
      ready_before = 1'b0;
      out_data <= '0;
      out_valid <= '0;
      out_block_lock <= '0;
      out_elec_idle <= '1;
    end else begin
      if (EARLY_READY ? ready_before : in_ready)
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          entry_t entry;
          entry.word = in_data[lane];
          entry.due  = cycle + longint'(latency + skew[lane]);
          lane_q[lane].push_back(entry);
          words_in[lane]++;
        end
      random_step();
      for (int lane = 0; lane < NUM_LANES; lane++) lane_step(lane);
      ready_before = in_ready;
      in_ready <= int'((cycle + 1 + EARLY_READY) % GapPeriod) != ready_phase;
    end
    cycle++;
  end

endmodule
