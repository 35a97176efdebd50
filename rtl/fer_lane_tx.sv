`include "fer_assert.svh"

module fer_lane_tx
  import fer_pkg::*;
  import fer_lane_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // beats from the encoder
    input  logic                beat_valid_i,
    output logic                beat_ready_o,
    input  logic [BeatBits-1:0] beat_data_i,
    input  logic [BeatIdxW-1:0] beat_idx_i,
    output logic [    DueW-1:0] flit_due_o,
    input  logic                viral_i,

    // marker content
    input lane_map_t                 next_map_i,
    input logic                      recovery_req_i,
    input lane_map_t                 recovery_map_i,
    input logic      [NUM_LANES-1:0] lane_enable_i,

    // phy transmit
    output logic [NUM_LANES-1:0][LaneWordBits-1:0] phy_tx_data_o,
    output logic [NUM_LANES-1:0]                   phy_tx_elec_idle_o,
    input  logic                                   phy_tx_ready_i,

    output lane_map_t                map_o,
    output logic                     marker_o,
    output logic      [FlitPosW-1:0] flit_pos_o
);

  localparam lane_map_t FullMap = (NUM_LANES == 4) ? 8'h0f : 8'hff;
  localparam logic [FlitBits-1:0] ViralMask = fer_gf_pkg::viral_flip_mask();
  localparam int unsigned HalfBits = BeatBits / 2;

  // period position
  logic                                        marker_due_q;
  logic      [ WordIdxW-1:0]                   word_idx_q;
  lane_map_t                                   map_q;
  logic                                        narrow_q;

  // flit in flight
  logic                                        skip_q;
  logic                                        viral_q;
  logic                                        hold_valid_q;
  logic      [ FlitPosW-1:0]                   flit_pos_q;
  logic      [ HalfBits-1:0]                   hold_q;

  // output register
  logic      [NUM_LANES-1:0][LaneWordBits-1:0] data_q;
  logic      [NUM_LANES-1:0]                   elec_idle_q;
  logic                                        phy_take_q;

  logic      [ FlitPosW-1:0]                   flit_idx;
  logic      [          2:0]                   word_in_flit;
  logic      [ BeatIdxW-1:0]                   beat_pos;
  logic                                        second_half;
  logic                                        last_word;
  logic                                        beat_slot;
  logic                                        take;
  logic                                        flit_viral;
  logic      [ BeatBits-1:0]                   beat_mask;
  logic      [ BeatBits-1:0]                   beat_word;
  lane_map_t                                   new_map;
  logic      [     DueW-1:0]                   due_in_flit;

  // The PHY gives its ready one cycle ahead of the word it takes. The pin
  // lands on this register alone, and every consumer uses the registered copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phy_take_q <= 1'b0;
    else phy_take_q <= phy_tx_ready_i;
  end

  // position decode
  assign flit_idx = narrow_q ? word_idx_q[8:3] : word_idx_q[7:2];
  assign word_in_flit = narrow_q ? word_idx_q[2:0] : {1'b0, word_idx_q[1:0]};
  assign beat_pos = narrow_q ? word_idx_q[2:1] : word_idx_q[1:0];
  assign second_half = narrow_q && word_idx_q[0];
  assign last_word = (word_idx_q == WordIdxW'(narrow_q ? PeriodWordsNarrow - 1 : PeriodWordsWide - 1));
  assign beat_slot = !marker_due_q && !second_half;

  // beat handshake
  assign beat_ready_o = phy_take_q && beat_slot && !(skip_q && (beat_pos != '0));
  assign take = beat_ready_o && beat_valid_i;

  // viral correction, decided as beat 0 is loaded
  assign flit_viral = (beat_pos == '0) ? viral_i : viral_q;
  assign beat_mask = flit_viral ? ViralMask[BeatBits*beat_pos+:BeatBits] : '0;
  assign beat_word = beat_data_i ^ beat_mask;

  // The 4-lane build ignores the requested map, and an illegal request keeps
  // the current one so that the lanes never leave a legal width.
  assign new_map = (NUM_LANES == 4) ? FullMap : (map_legal(
      next_map_i, NUM_LANES
  ) ? next_map_i : map_q);

  // cycles to the next beat 0, the marker slot included
  assign due_in_flit = DueW'(narrow_q ? 4'd8 : 4'd4) - DueW'(word_in_flit)
      + DueW'(flit_idx == FlitPosW'(MarkerPeriodFlits - 1));
  assign flit_due_o = marker_due_q ? DueW'(1) : ((word_in_flit == '0) ? '0 : due_in_flit);

  // period counter and map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_due_q <= 1'b1;
      word_idx_q <= '0;
      map_q <= FullMap;
      narrow_q <= map_narrow(FullMap);
    end else if (phy_take_q) begin
      if (marker_due_q) begin
        marker_due_q <= 1'b0;
        word_idx_q <= '0;
        map_q <= new_map;
        narrow_q <= map_narrow(new_map);
      end else begin
        marker_due_q <= last_word;
        word_idx_q   <= last_word ? '0 : word_idx_q + 1'b1;
      end
    end
  end

  // flit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
      viral_q <= 1'b0;
      flit_pos_q <= '0;
    end else if (phy_take_q && beat_slot && (beat_pos == '0)) begin
      skip_q  <= !beat_valid_i;
      viral_q <= viral_i;
      if (beat_valid_i) flit_pos_q <= flit_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_valid_q <= 1'b0;
    else if (phy_take_q && beat_slot) hold_valid_q <= take;
  end

  always_ff @(posedge clk_i) begin
    if (take && narrow_q) hold_q <= beat_word[BeatBits-1-:HalfBits];
  end

  // output register
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [LaneWordBits-1:0] marker_word_d;
    logic [LaneWordBits-1:0] data_word_d;
    logic [     LaneIdW-1:0] logical;
    logic [     LaneIdW-1:0] rank;

    // A standby lane marks itself with its physical number, so the receiver
    // can tell it from the active lanes, whose logical numbers run 0 to 3.
    assign rank = lane_rank(map_q, lane);
    assign logical = new_map[lane] ? lane_rank(new_map, lane) : LaneIdW'(lane);
    assign marker_word_d = marker_word(new_map, recovery_map_i, recovery_req_i, logical);

    always_comb begin
      data_word_d = IdleWord;
      if (map_q[lane]) begin
        if (second_half && hold_valid_q) data_word_d = hold_q[LaneWordBits*rank[1:0]+:LaneWordBits];
        else if (take) data_word_d = beat_word[LaneWordBits*rank+:LaneWordBits];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q[lane] <= '0;
        elec_idle_q[lane] <= 1'b1;
      end else begin
        elec_idle_q[lane] <= !lane_enable_i[lane];
        if (!lane_enable_i[lane]) data_q[lane] <= '0;
        else if (phy_take_q) data_q[lane] <= marker_due_q ? marker_word_d : data_word_d;
      end
    end

    `FER_ASSERT(tx_word_held_a, !phy_take_q && lane_enable_i[lane] |=> $stable(data_q[lane]))
  end

  assign phy_tx_data_o = data_q;
  assign phy_tx_elec_idle_o = elec_idle_q;
  assign map_o = map_q;
  assign marker_o = phy_take_q && marker_due_q;
  assign flit_pos_o = flit_pos_q;

  // assertions
`ifndef FER_NO_ASSERT
  logic [WordIdxW:0] period_words_q;
  logic              first_marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_words_q <= '0;
      first_marker_q <= 1'b1;
    end else if (phy_take_q) begin
      if (marker_due_q) begin
        period_words_q <= '0;
        first_marker_q <= 1'b0;
      end else begin
        period_words_q <= period_words_q + 1'b1;
      end
    end
  end
`endif

  // phy handshake
  `FER_ASSERT(tx_take_after_ready_a, $past(rst_ni) |-> phy_take_q == $past(phy_tx_ready_i))
  `FER_ASSERT(tx_still_without_take_a, !phy_take_q |=> $stable({marker_due_q, word_idx_q, map_q}))
  `FER_ASSERT_IMPLY(tx_beat_on_take_a, beat_ready_o, phy_take_q)

  // beats and markers
  `FER_ASSERT_IMPLY(tx_beat_index_a, take, beat_idx_i == beat_pos)
  `FER_ASSERT_IMPLY(tx_beat_starved_a, beat_ready_o && (beat_pos != '0), beat_valid_i)
  `FER_ASSERT_IMPLY(
      tx_marker_spacing_a, marker_o && !first_marker_q,
      period_words_q == (WordIdxW + 1)'(narrow_q ? PeriodWordsNarrow : PeriodWordsWide))
  `FER_ASSERT_IMPLY(tx_map_at_marker_a, !marker_o, ##1 $stable(map_q))
  `FER_ASSERT_IMPLY(tx_map_legal_a, marker_o && (NUM_LANES == 8), map_legal(next_map_i, NUM_LANES))
  `FER_ASSERT_KNOWN(tx_pins_known_a, {phy_tx_data_o, phy_tx_elec_idle_o, beat_ready_o, marker_o})

endmodule
