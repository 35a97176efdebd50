module fer_rx_credit_props
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input link_state_e                  link_state_i,
    input logic                         grant_frozen,
    input credit_t     [NumClasses-1:0] limit_q,
    input credit_t     [NumClasses-1:0] grant_q,
    input credit_t     [NumClasses-1:0] owned_q,
    input credit_t     [NumClasses-1:0] held_q,
    input credit_t     [NumClasses-1:0] pending_q,
    input credit_t     [NumClasses-1:0] room_q,
    input logic                         free_valid_i,
    input logic        [    ClassW-1:0] free_class_i
);

  localparam int unsigned SumW = CreditW + 2;

  logic [SumW-1:0] owned_sum;
  logic [SumW-1:0] grant_sum;
  logic [SumW-1:0] limit_sum;
  logic            frozen_q;

  always_comb begin
    owned_sum = '0;
    grant_sum = '0;
    limit_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      owned_sum += SumW'(owned_q[c]);
      grant_sum += SumW'(grant_q[c]);
      limit_sum += SumW'(limit_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frozen_q <= 1'b0;
    else frozen_q <= grant_frozen;
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    always_comb begin
      if (rst_ni) begin
        held_pending_within_owned :
        assert (SumW'(held_q[c]) + SumW'(pending_q[c]) <= SumW'(owned_q[c]));
        room_matches_state :
        assert (room_q[c] == (frozen_q ? grant_q[c] - held_q[c] :
                              owned_q[c] - held_q[c] - pending_q[c]));
      end
    end
  end

  // conservation
  always_comb begin
    if (rst_ni) begin
      owned_within_depth : assert (owned_sum <= SumW'(SLOT_DEPTH));
      free_of_held_class :
      assert (!free_valid_i || (free_class_i != CLASS_RSVD && held_q[free_class_i] != '0));
    end
  end

  // room as the partner sees it, and the bounds that keep it true
  always_comb begin
    if (rst_ni) begin
      grant_within_depth : assert (grant_sum <= SumW'(SLOT_DEPTH));
      limit_within_depth : assert (limit_sum <= SumW'(SLOT_DEPTH));
    end
  end

endmodule

bind fer_rx_credit fer_rx_credit_props #(.SLOT_DEPTH(SLOT_DEPTH)) u_credit_props (.*);
