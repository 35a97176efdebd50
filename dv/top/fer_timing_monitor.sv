module fer_timing_monitor
  import fer_ref_pkg::*;
#(
    parameter int NUM_LANES = 8,
    parameter int HistoryCycles = 2048
) (
    input logic clk,

    input logic [NUM_LANES-1:0][WordBits-1:0] rx_data,
    input logic [NUM_LANES-1:0]               rx_valid,

    input logic [NUM_LANES-1:0][WordBits-1:0] tx_data,
    input logic                               tx_ready
);

  // index counts the valid words of a receive lane, which the channel
  // delivers in the order the host sent them
  typedef struct {
    logic [WordBits-1:0] word;
    longint              cycle;
    longint              index;
  } stamp_t;

  localparam logic [31:0] MarkerPattern = 32'h4F1D_B7A2;

  longint cycle;
  longint rx_words[NUM_LANES];
  stamp_t rx_history[NUM_LANES][$];
  stamp_t tx_history[NUM_LANES][$];
  longint tx_gap_cycles[$];
  longint tx_marker_cycles[$];
  int tx_markers_seen;
  logic tx_take;

  initial begin
    cycle = 0;
    tx_markers_seen = 0;
    tx_take = 1'b0;
    foreach (rx_words[lane]) rx_words[lane] = 0;
  end

  // words as the pins carry them, rx when valid and tx when taken, which is
  // the cycle after the ready
  always @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rx_valid[lane] === 1'b1) begin
        rx_history[lane].push_back('{rx_data[lane], cycle, rx_words[lane]});
        rx_words[lane]++;
      end
      if (tx_take === 1'b1) tx_history[lane].push_back('{tx_data[lane], cycle, 0});
      while (rx_history[lane].size() > 0 && rx_history[lane][0].cycle < cycle - HistoryCycles)
      void'(rx_history[lane].pop_front());
      while (tx_history[lane].size() > 0 && tx_history[lane][0].cycle < cycle - HistoryCycles)
      void'(tx_history[lane].pop_front());
    end
    if (tx_take !== 1'b1) tx_gap_cycles.push_back(cycle);
    else if (tx_data[0][63:32] == MarkerPattern) begin
      tx_marker_cycles.push_back(cycle);
      tx_markers_seen++;
    end
    while (tx_gap_cycles.size() > 0 && tx_gap_cycles[0] < cycle - HistoryCycles)
    void'(tx_gap_cycles.pop_front());
    while (tx_marker_cycles.size() > 0 && tx_marker_cycles[0] < cycle - HistoryCycles)
    void'(tx_marker_cycles.pop_front());
    tx_take = tx_ready;
    cycle <= cycle + 1;
  end

  function automatic longint latest(ref stamp_t history[$], input logic [WordBits-1:0] word);
    for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].word === word) return history[i].cycle;
    return -1;
  endfunction

  // receive cycle of the word with this index on a lane, -1 if not seen
  function automatic longint rx_word_cycle(int lane, longint index);
    longint offset;
    if (rx_history[lane].size() == 0) return -1;
    offset = index - rx_history[lane][0].index;
    if (offset < 0 || offset >= rx_history[lane].size()) return -1;
    return rx_history[lane][offset].cycle;
  endfunction

  // cycle 0 of a received flit: its last word on the last lane to deliver it
  function automatic longint rx_last_word(longint first_word, logic [7:0] lane_map);
    int width;
    longint last;
    width = $countones(lane_map);
    last  = -1;
    for (int lane = 0; lane < width; lane++) begin
      longint seen;
      seen = rx_word_cycle(physical_lane(lane_map, lane), first_word + words_per_lane(width) - 1);
      if (seen < 0) return -1;
      if (seen > last) last = seen;
    end
    return last;
  endfunction

  // the cycle the first word of a sent flit was taken on the lane of logical lane 0
  function automatic longint tx_first_word(flit_t flit, logic [7:0] lane_map);
    int width;
    width = $countones(lane_map);
    return latest(tx_history[physical_lane(lane_map, 0)], lane_word(flit, 0, 0, width));
  endfunction

  // every word of the flit reached the pins as sent
  function automatic bit rx_words_intact(flit_t flit, longint first_word, logic [7:0] lane_map);
    int width;
    width = $countones(lane_map);
    for (int lane = 0; lane < width; lane++) begin
      int physical;
      longint offset;
      physical = physical_lane(lane_map, lane);
      if (rx_history[physical].size() == 0) return 1'b0;
      offset = first_word - rx_history[physical][0].index;
      for (int word = 0; word < words_per_lane(width); word++) begin
        if (offset + word < 0 || offset + word >= rx_history[physical].size()) return 1'b0;
        if (rx_history[physical][offset+word].word !== lane_word(flit, lane, word, width))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit tx_gap_between(longint first, longint last);
    foreach (tx_gap_cycles[i])
    if (tx_gap_cycles[i] >= first && tx_gap_cycles[i] <= last) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit tx_marker_between(longint first, longint last);
    foreach (tx_marker_cycles[i])
    if (tx_marker_cycles[i] >= first && tx_marker_cycles[i] <= last) return 1'b1;
    return 1'b0;
  endfunction

endmodule
