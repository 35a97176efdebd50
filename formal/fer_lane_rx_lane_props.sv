module fer_lane_rx_lane_props
  import fer_pkg::*;
  import fer_lane_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                              phy_valid_i,
    input logic          [SilenceCountW-1:0] silent_q,
    input lane_lock_e                        state_q,
    input logic                              narrow_q,
    input logic                              at_marker_q,
    input logic          [     WordIdxW-1:0] word_count_q,
    input logic                              write,
    input logic          [              1:0] pop,
    input logic          [   DeskewPtrW-1:0] wr_ptr_q,
    input logic          [   DeskewPtrW-1:0] rd_ptr_q,
    input logic          [ DeskewCountW-1:0] fill_q,
    input deskew_entry_t                     mem_q       [DeskewDepth],

    output logic [WordIdxW-1:0] head_position
);

  // word position of every queued entry, written beside it
  logic [WordIdxW-1:0] position_q[DeskewDepth];

  always_ff @(posedge clk_i) begin
    if (write) position_q[wr_ptr_q] <= word_count_q;
  end

  assign head_position = position_q[rd_ptr_q];

  // cycles in a row without a valid word, held at the limit
  logic [SilenceCountW:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (phy_valid_i) quiet_q <= '0;
    else if (quiet_q != (SilenceCountW + 1)'(SilenceLimit)) quiet_q <= quiet_q + 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      silence_unlocked :
      assert (quiet_q < (SilenceCountW + 1)'(SilenceLimit) || state_q == LANE_SEARCH);
      silence_count : assert (state_q == LANE_SEARCH || quiet_q == {1'b0, silent_q});
      deskew_no_overflow : assert (!(write && fill_q == DeskewCountW'(DeskewDepth) && pop == '0));
      deskew_no_underflow : assert (DeskewCountW'(pop) <= fill_q);
      deskew_fill_bound : assert (fill_q <= DeskewCountW'(DeskewDepth));
      deskew_pointers : assert (DeskewPtrW'(wr_ptr_q - rd_ptr_q) == DeskewPtrW'(fill_q));
      deskew_only_locked : assert (fill_q == '0 || state_q == LANE_LOCKED);
      // a 4-lane build only ever sees x4 markers
      narrow_only : assert (NUM_LANES != 4 || state_q == LANE_SEARCH || narrow_q);
      // the 512-word count wraps to 0 as the marker falls due
      marker_due_at_wrap :
      assert (NUM_LANES != 4 || state_q != LANE_LOCKED || !at_marker_q || word_count_q == '0);
    end
  end

  // queued words are consecutive, and the start flag marks position 0
  for (genvar offset = 0; offset < DeskewDepth; offset++) begin : g_entry
    logic [DeskewPtrW-1:0] index;
    assign index = rd_ptr_q + DeskewPtrW'(offset);
    always_comb begin
      if (rst_ni && DeskewCountW'(offset) < fill_q) begin
        deskew_in_order :
        assert (position_q[index] == word_count_q - WordIdxW'(fill_q) + WordIdxW'(offset));
        deskew_start_flag : assert (mem_q[index].start == (position_q[index] == '0));
      end
    end
  end

endmodule

bind fer_lane_rx_lane fer_lane_rx_lane_props #(
    .NUM_LANES(NUM_LANES)
) u_lane_props (
    .*,
    .head_position()
);
