module fer_lane_rx_lane_sva
  import fer_pkg::*;
  import fer_lane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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
  deskew_only_locked :
  assert property (fill_q != '0 |-> state_q == LANE_LOCKED)
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_lane_rx_lane fer_lane_rx_lane_sva u_lane_sva (.*);
