`include "fer_assert.svh"

module fer_rx_credit
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e link_state_i,

    // entries taken by a delivered flit, counted from its verdict
    input logic                       take_valid_i,
    input logic [NumClasses-1:0][1:0] take_count_i,

    // entry freed by a slot leaving on the media request stream
    input logic              free_valid_i,
    input logic [ClassW-1:0] free_class_i,

    input credit_t [NumClasses-1:0] class_limit_i,
    input logic                     limit_apply_i,

    input logic                                     return_take_i,
    input logic [NumClasses-1:0][CreditReturnW-1:0] return_count_i,

    input logic credit_resync_i,

    output credit_t [NumClasses-1:0] class_room_o,
    output credit_t [NumClasses-1:0] return_pending_o,
    output credit_t [NumClasses-1:0] resync_grant_o,
    output credit_t [NumClasses-1:0] held_o,
    output logic                     repartition_busy_o
);

  localparam int unsigned SumW = CreditW + 2;

  credit_t [NumClasses-1:0] limit_q;
  credit_t [NumClasses-1:0] grant_q;
  credit_t [NumClasses-1:0] owned_d;
  credit_t [NumClasses-1:0] owned_q;
  credit_t [NumClasses-1:0] held_d;
  credit_t [NumClasses-1:0] held_q;
  credit_t [NumClasses-1:0] pending_d;
  credit_t [NumClasses-1:0] pending_q;
  credit_t [NumClasses-1:0] room_d;
  credit_t [NumClasses-1:0] room_q;
  logic    [NumClasses-1:0] shrinking;
  logic    [NumClasses-1:0] below_limit;
  logic    [NumClasses-1:0] grow;
  logic    [      SumW-1:0] owned_sum;
  logic                     unowned_available;
  logic                     grant_frozen;
  logic                     busy_d;
  logic                     busy_q;

  assign grant_frozen = link_state_i == LINK_SYNC || link_state_i == LINK_DRAIN;

  // applied limits and the resync grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      grant_q <= '0;
    end else begin
      // No flit boundary exists while the lanes lock, so the limits are taken
      // as they stand and the first resync grants them.
      if (limit_apply_i || link_state_i == LINK_LOCKING) begin
        limit_q <= class_limit_i;
      end
      if (!grant_frozen) begin
        grant_q <= limit_q;
      end
    end
  end

  // repartition state
  always_comb begin
    owned_sum = '0;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      owned_sum += SumW'(owned_q[class_index]);
      shrinking[class_index]   = owned_q[class_index] > limit_q[class_index];
      below_limit[class_index] = owned_q[class_index] < limit_q[class_index];
    end
    unowned_available = owned_sum < SumW'(SLOT_DEPTH);
  end

  // one unowned entry a cycle, lowest class first
  always_comb begin
    grow = '0;
    for (int class_index = NumClasses - 1; class_index >= 0; class_index--) begin
      if (below_limit[class_index] && unowned_available) begin
        grow = '0;
        grow[class_index] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      logic freed;
      freed = free_valid_i && free_class_i == ClassW'(class_index);
      owned_d[class_index] = owned_q[class_index];
      held_d[class_index] = held_q[class_index];
      pending_d[class_index] = pending_q[class_index];

      if (take_valid_i) begin
        held_d[class_index] += credit_t'(take_count_i[class_index]);
      end
      if (return_take_i) begin
        pending_d[class_index] -= credit_t'(return_count_i[class_index]);
      end

      // a freed credit is withheld while the class owns more than its limit
      if (freed) begin
        held_d[class_index] -= credit_t'(1);
        if (shrinking[class_index]) begin
          owned_d[class_index] -= credit_t'(1);
        end else begin
          pending_d[class_index] += credit_t'(1);
        end
      end
      if (grow[class_index]) begin
        owned_d[class_index] += credit_t'(1);
        pending_d[class_index] += credit_t'(1);
      end

      // the buffer is empty when the link leaves sync
      if (credit_resync_i) begin
        owned_d[class_index]   = grant_q[class_index];
        pending_d[class_index] = '0;
      end

      // In sync the partner is about to hold the grant, so its room is the
      // grant and not the stale owned count.
      if (grant_frozen) begin
        room_d[class_index] = grant_q[class_index] - held_d[class_index];
      end else begin
        room_d[class_index] = owned_d[class_index] - held_d[class_index] - pending_d[class_index];
      end
    end
  end

  always_comb begin
    busy_d = 1'b0;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      if (shrinking[class_index] || (below_limit[class_index] && unowned_available)) begin
        busy_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      held_q <= '0;
      pending_q <= '0;
      room_q <= '0;
      busy_q <= 1'b0;
    end else begin
      owned_q <= owned_d;
      held_q <= held_d;
      pending_q <= pending_d;
      room_q <= room_d;
      busy_q <= busy_d;
    end
  end

  assign class_room_o = room_q;
  assign return_pending_o = pending_q;
  assign resync_grant_o = grant_q;
  assign held_o = held_q;
  assign repartition_busy_o = busy_q;

  // credit conservation as seen from this side
  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class_checks
    `FER_ASSERT(
        held_pending_within_owned_a,
        SumW'(held_q[class_index]) + SumW'(pending_q[class_index]) <= SumW'(owned_q[class_index]))
    `FER_ASSERT_IMPLY(take_within_room_a, take_valid_i,
                      credit_t'(take_count_i[class_index]) <= room_q[class_index])
    `FER_ASSERT_IMPLY(return_within_pending_a, return_take_i,
                      credit_t'(return_count_i[class_index]) <= pending_q[class_index])
    `FER_ASSERT_IMPLY(free_of_held_a, free_valid_i && free_class_i == ClassW'(class_index),
                      held_q[class_index] != '0)
  end
  `FER_ASSERT(owned_within_depth_a, owned_sum <= SumW'(SLOT_DEPTH))
  // the first flit after resync can be taken in the resync cycle itself
  `FER_ASSERT_IMPLY(resync_with_empty_buffer_a, credit_resync_i, held_q == '0)
  `FER_ASSERT_IMPLY(free_class_known_a, free_valid_i, free_class_i != CLASS_RSVD)

endmodule
