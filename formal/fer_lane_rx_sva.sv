// Written for the 4-lane build, like the proof.
module fer_lane_rx_sva
  import fer_pkg::*;
  import fer_lane_pkg::*;
#(
    localparam int unsigned Lanes = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input read_state_e                                  state_q,
    input logic        [WordIdxW-1:0]                   rd_idx_q,
    input lane_map_t                                    map_q,
    input lane_map_t                                    gate,
    input logic                                         read,
    input logic                                         read_narrow,
    input logic        [MaxLanes-1:0]                   locked,
    input logic        [MaxLanes-1:0][DeskewCountW-1:0] fill,
    input logic        [   Lanes-1:0][    WordIdxW-1:0] lane_word_count,
    input logic        [   Lanes-1:0][    WordIdxW-1:0] lane_head_position
);

  int unsigned failures;
  int unsigned reads;

  always_ff @(posedge clk_i) begin
    if (rst_ni && read) reads <= reads + 1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // every lane of a beat gives the words of the same position
    read_when_every_lane_holds :
    assert property (read && gate[lane] |-> locked[lane]
                     && fill[lane] >= DeskewCountW'(read_narrow ? 2 : 1)
                     && lane_head_position[lane] == rd_idx_q)
    else begin
      failures++;
      $error("%m");
    end
    lane_at_reader :
    assert property (state_q == READ_RUN && map_q[lane] && locked[lane]
                     |-> lane_word_count[lane] - WordIdxW'(fill[lane]) == rd_idx_q)
    else begin
      failures++;
      $error("%m");
    end
  end

endmodule

bind fer_lane_rx fer_lane_rx_sva u_rx_sva (
    .*,
    .lane_word_count({
      g_lane[3].g_used.u_lane.word_count_q,
      g_lane[2].g_used.u_lane.word_count_q,
      g_lane[1].g_used.u_lane.word_count_q,
      g_lane[0].g_used.u_lane.word_count_q
    }),
    .lane_head_position({
      g_lane[3].g_used.u_lane.u_lane_sva.head_position,
      g_lane[2].g_used.u_lane.u_lane_sva.head_position,
      g_lane[1].g_used.u_lane.u_lane_sva.head_position,
      g_lane[0].g_used.u_lane.u_lane_sva.head_position
    })
);
