// Written for the 4-lane build, where every lane is active and the marker
// period of 512 words matches the width of the word counters.
module fer_lane_rx_props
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
    input logic                                         narrow_q,
    input lane_map_t                                    cand_map_q,
    input logic                                         cand_ok_q,
    input logic                                         cand_narrow_q,
    input lane_map_t                                    gate,
    input logic                                         read,
    input logic                                         read_narrow,
    input logic        [MaxLanes-1:0]                   locked,
    input logic        [MaxLanes-1:0][DeskewCountW-1:0] fill,
    input logic        [   Lanes-1:0][    WordIdxW-1:0] lane_word_count,
    input logic        [   Lanes-1:0][    WordIdxW-1:0] lane_head_position
);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      if (rst_ni) begin
        // every lane of a beat gives the words of the same position
        read_when_every_lane_holds :
        assert (!(read && gate[lane]) || (locked[lane]
                                          && fill[lane] >= DeskewCountW'(read_narrow ? 2 : 1)
                                          && lane_head_position[lane] == rd_idx_q));
        lane_at_reader :
        assert (!(state_q == READ_RUN && map_q[lane] && locked[lane])
                || lane_word_count[lane] - WordIdxW'(fill[lane]) == rd_idx_q);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      reader_narrow : assert (state_q != READ_RUN || map_q == 8'h0f);
      reader_even : assert (!rd_idx_q[0]);
      acquire_at_boundary : assert (state_q == READ_RUN || rd_idx_q == '0);
      map_legal_4 : assert (map_q == '0 || map_q == 8'h0f);
      candidate_narrow : assert (!cand_ok_q || (cand_narrow_q && cand_map_q == 8'h0f));
      reader_narrow_width : assert (state_q != READ_RUN || narrow_q);
    end
  end

endmodule

bind fer_lane_rx fer_lane_rx_props u_rx_props (
    .*,
    .lane_word_count({
      g_lane[3].g_used.u_lane.word_count_q,
      g_lane[2].g_used.u_lane.word_count_q,
      g_lane[1].g_used.u_lane.word_count_q,
      g_lane[0].g_used.u_lane.word_count_q
    }),
    .lane_head_position({
      g_lane[3].g_used.u_lane.u_lane_props.head_position,
      g_lane[2].g_used.u_lane.u_lane_props.head_position,
      g_lane[1].g_used.u_lane.u_lane_props.head_position,
      g_lane[0].g_used.u_lane.u_lane_props.head_position
    })
);
