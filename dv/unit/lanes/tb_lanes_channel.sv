module tb_lanes_channel
  import fer_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input int   cycle,

    input logic [NUM_LANES-1:0][LaneWordBits-1:0] tx_data,
    input logic [NUM_LANES-1:0]                   tx_elec_idle,
    input logic                                   tx_ready,

    output logic [NUM_LANES-1:0][LaneWordBits-1:0] rx_data,
    output logic [NUM_LANES-1:0]                   rx_valid,
    output logic [NUM_LANES-1:0]                   rx_block_lock,
    output logic [NUM_LANES-1:0]                   rx_elec_idle
);

  localparam int BaseLatency = 3;
  localparam int GapPeriod = 16;

  typedef struct {
    logic [LaneWordBits-1:0] data;
    int                      tag;
    int                      sent;
  } lane_word_t;

  // knobs, written by the test between clock edges
  int                            skew         [NUM_LANES];
  int                            phase        [NUM_LANES];
  bit                            gaps;
  bit                            stuck        [NUM_LANES];
  bit                            silent       [NUM_LANES];
  int                            silent_tag   [NUM_LANES];
  int                            dropout_until[NUM_LANES];
  bit                            lock_low     [NUM_LANES];
  bit                            idle_high    [NUM_LANES];
  int                            burst_tag    [NUM_LANES];
  logic       [LaneWordBits-1:0] burst_mask   [NUM_LANES];

  // what crossed the channel
  int                            tx_count;
  int                            arrival      [NUM_LANES] [int];
  logic       [LaneWordBits-1:0] altered      [NUM_LANES] [int];
  lane_word_t                    lane_queue   [NUM_LANES] [$];
  int                            lost_words;
  bit                            take;

  initial begin
    tx_count = 0;
    lost_words = 0;
    take = 1'b0;
    gaps = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      skew[lane] = 0;
      phase[lane] = lane;
      stuck[lane] = 1'b0;
      silent[lane] = 1'b0;
      silent_tag[lane] = -1;
      dropout_until[lane] = -1;
      lock_low[lane] = 1'b0;
      idle_high[lane] = 1'b0;
      burst_tag[lane] = -1;
      burst_mask[lane] = '0;
    end
    rx_data = '0;
    rx_valid = '0;
    rx_block_lock = '0;
    rx_elec_idle = '1;
  end

  // burst of up to 57 bits inside one word
  function automatic logic [LaneWordBits-1:0] burst(input int first_bit, input int length);
    logic [LaneWordBits-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < length; bit_index++) begin
      if (first_bit + bit_index < LaneWordBits) mask[first_bit+bit_index] = $urandom_range(0, 1);
    end
    mask[first_bit] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk) begin
    lane_word_t                    word;
    logic       [LaneWordBits-1:0] data;
    bit                            open;
    bit                            dropped;

    // words taken from the transmitter, one cycle after the ready
    if (take) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_queue[lane].push_back('{data: tx_elec_idle[lane] ? '0 : tx_data[lane], tag: tx_count,
                                   sent: cycle});
      end
      tx_count++;
    end
    take = tx_ready;

    // delivery in the next cycle
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      open = !gaps || (((cycle + 1 + phase[lane]) % GapPeriod) != 0);
      dropped = dropout_until[lane] > cycle;
      if (silent_tag[lane] >= 0 && lane_queue[lane].size() != 0
          && lane_queue[lane][0].tag >= silent_tag[lane]) begin
        silent[lane] = 1'b1;
      end
      rx_valid[lane] <= 1'b0;
      rx_data[lane]  <= {$urandom, $urandom};
      // A dropout loses every word that falls due in it, backlog included. A
      // silent lane loses them the same way but keeps its block lock.
      while ((dropped || silent[lane]) && (lane_queue[lane].size() != 0)
             && (lane_queue[lane][0].sent + BaseLatency + skew[lane] <= cycle + 1)) begin
        void'(lane_queue[lane].pop_front());
        lost_words++;
      end
      if (open && (lane_queue[lane].size() != 0)
          && (lane_queue[lane][0].sent + BaseLatency + skew[lane] <= cycle + 1)) begin
        word = lane_queue[lane].pop_front();
        begin
          data = word.data;
          if (word.tag == burst_tag[lane]) data ^= burst_mask[lane];
          if (stuck[lane]) data = 64'hffff_0000_ffff_0000;
          if (data !== word.data) altered[lane][word.tag] = data ^ word.data;
          arrival[lane][word.tag] = cycle + 1;
          rx_valid[lane] <= 1'b1;
          rx_data[lane]  <= data;
        end
      end
      rx_block_lock[lane] <= !(dropped || lock_low[lane]);
      rx_elec_idle[lane]  <= idle_high[lane] || tx_elec_idle[lane];
    end
  end

endmodule
