module fer_lane_rx_lane_sva
  import fer_pkg::*;
  import fer_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          phy_valid_i,
    input lane_lock_e                    state_q,
    input logic       [    WordIdxW-1:0] word_count_q,
    input logic                          write,
    input logic       [             1:0] pop,
    input logic       [  DeskewPtrW-1:0] wr_ptr_q,
    input logic       [  DeskewPtrW-1:0] rd_ptr_q,
    input logic       [DeskewCountW-1:0] fill_q
);

  int unsigned                failures;
  logic        [WordIdxW-1:0] position_q    [DeskewDepth];
  logic        [WordIdxW-1:0] head_position;

  always_ff @(posedge clk_i) begin
    if (write) position_q[wr_ptr_q] <= word_count_q;
  end

  assign head_position = position_q[rd_ptr_q];

  // cycles in a row without a valid word, held at the limit
  int unsigned quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= 0;
    else if (phy_valid_i) quiet_q <= 0;
    else if (quiet_q < SilenceLimit) quiet_q <= quiet_q + 1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); deskew_no_overflow :
  assert property (write && fill_q == DeskewCountW'(DeskewDepth) |-> pop != '0)
  else begin
    failures++;
    $error("%m");
  end
  deskew_no_underflow :
  assert property (pop != '0 |-> DeskewCountW'(pop) <= fill_q)
  else begin
    failures++;
    $error("%m");
  end
  deskew_pointers :
  assert property (fill_q <= DeskewCountW'(DeskewDepth)
                   && DeskewPtrW'(wr_ptr_q - rd_ptr_q) == DeskewPtrW'(fill_q))
  else begin
    failures++;
    $error("%m");
  end
  silence_unlocked :
  assert property (quiet_q >= SilenceLimit |-> state_q == LANE_SEARCH)
  else begin
    failures++;
    $error("%m");
  end
  deskew_only_locked :
  assert property (fill_q != '0 |-> state_q == LANE_LOCKED)
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_lane_rx_lane fer_lane_rx_lane_sva u_lane_sva (.*);
