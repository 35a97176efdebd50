module fer_rx_credit_sva
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input credit_t [NumClasses-1:0] owned_q,
    input credit_t [NumClasses-1:0] held_q,
    input credit_t [NumClasses-1:0] pending_q,
    input logic                     free_valid_i,
    input logic    [    ClassW-1:0] free_class_i
);

  localparam int unsigned SumW = CreditW + 2;

  int unsigned            failures;
  logic        [SumW-1:0] owned_sum;

  always_comb begin
    owned_sum = '0;
    for (int c = 0; c < NumClasses; c++) owned_sum += SumW'(owned_q[c]);
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    held_pending_within_owned :
    assert property (SumW'(held_q[c]) + SumW'(pending_q[c]) <= SumW'(owned_q[c]))
    else begin
      failures++;
      $error("%m");
    end
  end

  owned_within_depth :
  assert property (owned_sum <= SumW'(SLOT_DEPTH))
  else begin
    failures++;
    $error("%m");
  end
  free_of_held_class :
  assert property (free_valid_i |-> free_class_i != CLASS_RSVD && held_q[free_class_i] != '0)
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_rx_credit fer_rx_credit_sva #(.SLOT_DEPTH(SLOT_DEPTH)) u_credit_sva (.*);
