`include "fer_assert.svh"

module fer_lane_rx
  import fer_pkg::*;
  import fer_lane_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // phy receive
    input logic [NUM_LANES-1:0][LaneWordBits-1:0] phy_rx_data_i,
    input logic [NUM_LANES-1:0]                   phy_rx_valid_i,
    input logic [NUM_LANES-1:0]                   phy_rx_block_lock_i,
    input logic [NUM_LANES-1:0]                   phy_rx_elec_idle_i,
    input logic [NUM_LANES-1:0]                   lane_enable_i,

    // beats to the decoder
    output logic                     beat_valid_o,
    output logic      [BeatBits-1:0] beat_data_o,
    output logic      [BeatIdxW-1:0] beat_idx_o,
    output lane_map_t                beat_map_o,

    // status
    output lane_map_t                 map_o,
    output logic      [NUM_LANES-1:0] lane_locked_o,
    output logic                      map_locked_o,
    output logic                      active_lost_o,
    output logic      [NUM_LANES-1:0] missing_o,
    output logic                      recovery_req_o,
    output lane_map_t                 recovery_map_o,
    output logic                      skew_error_o
);

  localparam int unsigned NarrowLanes = 4;

  // lane status
  logic        [   MaxLanes-1:0]                                     locked;
  lane_map_t                                                         in_step;
  lane_map_t   [   MaxLanes-1:0]                                     lane_map;
  logic        [   MaxLanes-1:0]                                     lane_recovery_req;
  lane_map_t   [   MaxLanes-1:0]                                     lane_recovery_map;
  logic        [   MaxLanes-1:0][DeskewCountW-1:0]                   fill;
  logic        [   MaxLanes-1:0][             1:0]                   head_start;
  logic        [   MaxLanes-1:0][             1:0][LaneWordBits-1:0] head_data;
  logic        [   MaxLanes-1:0]                                     skew_fault;
  logic        [   MaxLanes-1:0]                                     stale;
  lane_map_t                                                         repair_map;
  logic        [  NUM_LANES-1:0]                                     drop;

  // reader
  read_state_e                                                       state_q;
  logic        [   WordIdxW-1:0]                                     rd_idx_q;
  lane_map_t                                                         map_q;
  logic                                                              narrow_q;
  logic        [NarrowLanes-1:0][     LaneIdW-1:0]                   select_q;

  // candidate map from the markers
  logic        [   MaxLanes-1:0]                                     agree;
  lane_map_t                                                         cand_map_d;
  lane_map_t                                                         cand_map_q;
  logic                                                              cand_ok_q;
  logic                                                              cand_narrow_q;
  logic        [NarrowLanes-1:0][     LaneIdW-1:0]                   cand_select_q;

  // read decision
  logic                                                              run;
  logic                                                              at_boundary;
  lane_map_t                                                         gate;
  logic                                                              read_narrow;
  logic        [NarrowLanes-1:0][     LaneIdW-1:0]                   read_select;
  logic        [   MaxLanes-1:0]                                     enough;
  logic        [   MaxLanes-1:0]                                     aligned;
  logic        [   MaxLanes-1:0]                                     full;
  logic                                                              read;
  logic                                                              pass;
  logic                                                              period_end;
  logic                                                              behind;
  logic                                                              ahead;
  logic                                                              lost;
  logic                                                              misaligned;
  logic                                                              stall;
  logic                                                              stuck;
  lane_map_t                                                         named;
  lane_map_t                                                         head_first;
  lane_map_t                                                         group;
  lane_map_t                                                         dropping;
  lane_map_t                                                         with_start;
  lane_map_t                                                         without_start;
  logic                                                              overrun;
  logic        [      LaneIdW:0]                                     start_count;
  logic        [      LaneIdW:0]                                     late_count;
  lane_map_t                                                         late_set;
  lane_map_t                                                         late_q;
  lane_map_t                                                         awaited;
  lane_map_t                                                         missing_q;
  logic        [   BeatBits-1:0]                                     beat_d;
  logic        [   BeatIdxW-1:0]                                     beat_idx_d;

  // beat register
  logic                                                              beat_valid_q;
  logic        [   BeatBits-1:0]                                     beat_data_q;
  logic        [   BeatIdxW-1:0]                                     beat_idx_q;
  lane_map_t                                                         beat_map_q;
  logic                                                              recovery_req_q;
  lane_map_t                                                         recovery_map_q;
  logic                                                              skew_error_q;

  // lanes
  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_lane
    if (lane < NUM_LANES) begin : g_used
      fer_lane_rx_lane #(
          .NUM_LANES(NUM_LANES),
          .LANE     (lane)
      ) u_lane (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .phy_data_i      (phy_rx_data_i[lane]),
          .phy_valid_i     (phy_rx_valid_i[lane]),
          .phy_block_lock_i(phy_rx_block_lock_i[lane]),
          .phy_elec_idle_i (phy_rx_elec_idle_i[lane]),
          .enable_i        (lane_enable_i[lane]),
          .gate_i          (gate[lane]),
          .read_i          (read),
          .read_two_i      (read_narrow),
          .align_i         (at_boundary),
          .run_i           (run),
          .pass_i          (pass),
          .behind_i        (behind),
          .ahead_i         (ahead),
          .drop_i          (drop[lane]),
          .repair_map_i    (repair_map),
          .locked_o        (locked[lane]),
          .map_o           (lane_map[lane]),
          .recovery_req_o  (lane_recovery_req[lane]),
          .recovery_map_o  (lane_recovery_map[lane]),
          .count_o         (fill[lane]),
          .head_start_o    (head_start[lane]),
          .head_data_o     (head_data[lane]),
          .skew_fault_o    (skew_fault[lane]),
          .stale_o         (stale[lane])
      );
    end else begin : g_absent
      assign locked[lane] = 1'b0;
      assign lane_map[lane] = '0;
      assign lane_recovery_req[lane] = 1'b0;
      assign lane_recovery_map[lane] = '0;
      assign fill[lane] = '0;
      assign head_start[lane] = '0;
      assign head_data[lane] = '0;
      assign skew_fault[lane] = 1'b0;
      assign stale[lane] = 1'b0;
    end
  end

  // Candidate map, agreed by every lane it names. A lane whose last marker
  // was bad agrees with any map but offers none of its own.
  always_comb begin
    cand_map_d = '0;
    for (int lane = int'(MaxLanes) - 1; lane >= 0; lane--) begin
      agree[lane] = in_step[lane] && !stale[lane] && map_legal(lane_map[lane], NUM_LANES);
      for (int other = 0; other < int'(MaxLanes); other++) begin
        if (lane_map[lane][other]
            && !(in_step[other] && (stale[other] || (lane_map[other] == lane_map[lane])))) begin
          agree[lane] = 1'b0;
        end
      end
      if (agree[lane]) cand_map_d = lane_map[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_map_q <= '0;
      cand_ok_q <= 1'b0;
      cand_narrow_q <= 1'b0;
      cand_select_q <= '0;
    end else begin
      cand_map_q <= cand_map_d;
      cand_ok_q <= |agree;
      cand_narrow_q <= map_narrow(cand_map_d);
      for (int logical = 0; logical < int'(NarrowLanes); logical++) begin
        cand_select_q[logical] <= lane_select(cand_map_d, 2'(logical));
      end
    end
  end

  // read decision
  assign run = state_q == READ_RUN;
  assign at_boundary = rd_idx_q == '0;
  assign gate = at_boundary ? cand_map_q : map_q;
  assign read_narrow = at_boundary ? cand_narrow_q : narrow_q;
  assign read_select = at_boundary ? cand_select_q : select_q;

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_ready
    assign enough[lane] = fill[lane] >= DeskewCountW'(read_narrow ? 2 : 1);
    assign aligned[lane] = (head_start[lane][0] == at_boundary) && !(read_narrow && head_start[lane][1]);
    assign full[lane] = fill[lane] == DeskewCountW'(DeskewDepth);
  end

  assign read = (!at_boundary || cand_ok_q) && (gate != '0) && (&(~gate | (locked & enough & aligned)));
  assign pass = read && at_boundary;
  assign repair_map = pass ? cand_map_q : map_q;
  assign period_end = rd_idx_q == WordIdxW'(narrow_q ? PeriodWordsNarrow - 2 : PeriodWordsWide - 1);

  // standby window around the boundary just passed or the next one
  assign behind = run && !at_boundary && (rd_idx_q < WordIdxW'(SkewWindowWords));
  assign ahead = run && (at_boundary || (rd_idx_q >= WordIdxW'(narrow_q ?
      PeriodWordsNarrow - SkewWindowWords : PeriodWordsWide - SkewWindowWords)));

  // loss of alignment
  assign lost = run && ((map_q & ~locked) != '0);
  assign misaligned = run && !at_boundary && (&(~gate | (locked & enough)))
      && !(&(~gate | aligned));
  assign stall = run && !at_boundary && !read && ((gate & locked & full) != '0);
  assign stuck = run && at_boundary && !read && ((locked & full) != '0);
  assign drop = stall ? (gate[NUM_LANES-1:0] & ~enough[NUM_LANES-1:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= READ_ACQUIRE;
      rd_idx_q <= '0;
      map_q <= '0;
      narrow_q <= 1'b0;
      select_q <= '0;
    end else if (pass) begin
      state_q <= READ_RUN;
      rd_idx_q <= read_narrow ? WordIdxW'(2) : WordIdxW'(1);
      map_q <= cand_map_q;
      narrow_q <= cand_narrow_q;
      select_q <= cand_select_q;
    end else if (read) begin
      rd_idx_q <= period_end ? '0 : rd_idx_q + (narrow_q ? WordIdxW'(2) : WordIdxW'(1));
    end else if (lost || misaligned || stall || stuck) begin
      state_q  <= READ_ACQUIRE;
      rd_idx_q <= '0;
    end
  end

  // A map announced by the active lanes can only be adopted once all its
  // lanes are locked, so a lost lane of that map counts as an active one.
  always_comb begin
    named = map_q;
    for (int lane = 0; lane < int'(MaxLanes); lane++) begin
      if (map_q[lane] && in_step[lane]) named = named | lane_map[lane];
    end
  end

  // Before the first adoption every locked lane names the lanes it waits for,
  // so a lane that never locks still shows as missing.
  always_comb begin
    awaited = named;
    if (map_q == '0) begin
      for (int lane = 0; lane < int'(MaxLanes); lane++) begin
        if (in_step[lane]) awaited = awaited | lane_map[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_q <= '0;
    end else begin
      missing_q <= awaited & ~in_step;
    end
  end

  // lanes behind the deskew window
  // A locked lane whose start word comes after another lane has overrun its
  // FIFO at a boundary can never be read, yet keeps its lock, so it is held
  // out as unlocked until it loses lock. With no agreed candidate every lane
  // in step is compared, so that a late lane is found before a recovery map
  // is chosen. Only the first overrun in DeskewDepth cycles is judged and only
  // the smaller group is held out, because the early lanes overrun together
  // and the late ones overrun in turn after them.
  logic [DeskewCountW-1:0] round_q;

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_head
    assign head_first[lane] = head_start[lane][0];
  end

  assign group = cand_ok_q ? (gate & in_step) : in_step;
  assign dropping = (at_boundary && !read) ? (locked & full & head_first) : '0;
  assign with_start = group & head_first;
  assign without_start = group & ~head_first;
  assign overrun = (round_q == '0) && ((with_start & dropping) != '0);
  assign start_count = map_width(with_start);
  assign late_count = map_width(without_start);
  assign late_set = (overrun && (start_count >= late_count)) ? without_start : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q  <= '0;
      round_q <= '0;
    end else begin
      late_q <= (late_q | late_set) & locked;
      if (overrun) begin
        round_q <= DeskewCountW'(DeskewDepth);
      end else if (round_q != '0) begin
        round_q <= round_q - DeskewCountW'(1);
      end
    end
  end

  assign in_step = locked & ~late_q;

  // remap to logical lanes and gather the beat
  for (genvar slot = 0; slot < MaxLanes; slot++) begin : g_slot
    localparam int unsigned Logical = slot % NarrowLanes;
    localparam int unsigned Half = slot / NarrowLanes;
    assign beat_d[LaneWordBits*slot+:LaneWordBits] = read_narrow ?
        head_data[read_select[Logical]][Half] : head_data[slot][0];
  end

  assign beat_idx_d = read_narrow ? rd_idx_q[2:1] : rd_idx_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_idx_q <= '0;
      beat_map_q <= '0;
      recovery_req_q <= 1'b0;
      recovery_map_q <= '0;
      skew_error_q <= 1'b0;
    end else begin
      beat_valid_q <= read;
      if (read) begin
        beat_idx_q <= beat_idx_d;
        beat_map_q <= gate;
      end
      recovery_req_q <= (lane_recovery_req & locked) != '0;
      recovery_map_q <= '0;
      for (int lane = int'(MaxLanes) - 1; lane >= 0; lane--) begin
        if (lane_recovery_req[lane] && locked[lane]) recovery_map_q <= lane_recovery_map[lane];
      end
      skew_error_q <= (skew_fault != '0) || stall || (late_set != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) beat_data_q <= beat_d;
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_data_o = beat_data_q;
  assign beat_idx_o = beat_idx_q;
  assign beat_map_o = beat_map_q;
  assign map_o = map_q;
  assign lane_locked_o = in_step[NUM_LANES-1:0];
  assign map_locked_o = run && !lost;
  assign active_lost_o = (named & ~in_step) != '0;
  assign missing_o = missing_q[NUM_LANES-1:0];
  assign recovery_req_o = recovery_req_q;
  assign recovery_map_o = recovery_map_q;
  assign skew_error_o = skew_error_q;

  // assertions
`ifndef FER_NO_ASSERT
  logic                order_seen_q;
  logic [BeatIdxW-1:0] order_idx_q;
  logic                spacing_seen_q;
  logic [WordIdxW-1:0] spacing_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= 1'b0;
      order_idx_q <= '0;
      spacing_seen_q <= 1'b0;
      spacing_beats_q <= '0;
    end else if (!run) begin
      order_seen_q   <= 1'b0;
      spacing_seen_q <= 1'b0;
    end else begin
      if (beat_valid_q) begin
        order_seen_q <= 1'b1;
        order_idx_q  <= beat_idx_q;
      end
      if (pass) begin
        spacing_seen_q  <= 1'b1;
        spacing_beats_q <= WordIdxW'(1);
      end else if (read) begin
        spacing_beats_q <= spacing_beats_q + 1'b1;
      end
    end
  end
`endif

  `FER_ASSERT_IMPLY(rx_beat_order_a, beat_valid_o && order_seen_q, beat_idx_o == order_idx_q + 1'b1)
  `FER_ASSERT_IMPLY(rx_marker_spacing_a, pass && run && spacing_seen_q,
                    spacing_beats_q == WordIdxW'(MarkerPeriodFlits * BeatsPerFlit))
  `FER_ASSERT_IMPLY(rx_map_at_marker_a, !pass, ##1 $stable(map_q))
  `FER_ASSERT_IMPLY(rx_no_extra_wait_a,
                    run && !at_boundary && (&(~gate | (locked & enough & aligned))), read)
  `FER_ASSERT_IMPLY(rx_beat_lanes_locked_a, read, (gate & ~locked) == '0)
  `FER_ASSERT_KNOWN(rx_status_known_a, {beat_valid_o, map_locked_o, lane_locked_o, skew_error_o})
  `FER_ASSERT(rx_missing_unlocked_a, (missing_q & $past(in_step)) == '0)
  `FER_ASSERT_IMPLY(rx_missing_active_a, active_lost_o, ##1 (missing_q != '0))
  `FER_COVER(rx_missing_unadopted_c, (map_q == '0) && (missing_q != '0))
  `FER_ASSERT_IMPLY(rx_map_locked_four_a, map_locked_o, map_width(map_q & locked) >= 4'd4)
  `FER_ASSERT_IMPLY(rx_late_not_read_a, read, (gate & late_q) == '0)
  `FER_ASSERT(rx_late_not_candidate_a, (cand_map_d & late_q) == '0)
  `FER_COVER(rx_late_c, late_set != '0)

endmodule
