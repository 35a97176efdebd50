module fer_rx_credit_fv
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 64
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input link_state_e                                     link_state_i,
    input logic                                            take_valid_i,
    input logic        [NumClasses-1:0][              1:0] take_count_i,
    input logic                                            free_valid_i,
    input logic        [    ClassW-1:0]                    free_class_i,
    input credit_t     [NumClasses-1:0]                    class_limit_i,
    input logic                                            limit_apply_i,
    input logic                                            return_take_i,
    input logic        [NumClasses-1:0][CreditReturnW-1:0] return_count_i,
    input logic                                            credit_resync_i
);

  localparam int unsigned SumW = CreditW + 2;

  credit_t [NumClasses-1:0] class_room;
  credit_t [NumClasses-1:0] return_pending;
  credit_t [NumClasses-1:0] resync_grant;
  credit_t [NumClasses-1:0] held;
  logic                     repartition_busy;

  fer_rx_credit #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state_i),
      .take_valid_i      (take_valid_i),
      .take_count_i      (take_count_i),
      .free_valid_i      (free_valid_i),
      .free_class_i      (free_class_i),
      .class_limit_i     (class_limit_i),
      .limit_apply_i     (limit_apply_i),
      .return_take_i     (return_take_i),
      .return_count_i    (return_count_i),
      .credit_resync_i   (credit_resync_i),
      .class_room_o      (class_room),
      .return_pending_o  (return_pending),
      .resync_grant_o    (resync_grant),
      .held_o            (held),
      .repartition_busy_o(repartition_busy)
  );

  // environment
  logic init_q = 1'b1;
  logic active_q;
  link_state_e state_q;
  logic resync_q;
  logic [SumW-1:0] limit_sum;
  logic [2:0] take_total;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      state_q  <= LINK_LOCKING;
      resync_q <= 1'b0;
    end else begin
      active_q <= link_state_i == LINK_ACTIVE;
      state_q  <= link_state_i;
      resync_q <= credit_resync_i;
    end
  end

  always_comb begin
    limit_sum  = '0;
    take_total = '0;
    for (int c = 0; c < NumClasses; c++) begin
      limit_sum += SumW'(class_limit_i[c]);
      take_total += 3'(take_count_i[c]);
    end
  end

  // the containment unit's state machine, and active only through a resync
  function automatic logic link_state_transition(link_state_e from, link_state_e to, logic resync);
    if (from == to || to == LINK_LOCKING) return 1'b1;
    case (from)
      LINK_LOCKING: return to == LINK_DRAIN;
      LINK_DRAIN: return to == LINK_SYNC;
      LINK_SYNC: return (to == LINK_ACTIVE && resync) || to == LINK_CONTAIN;
      LINK_ACTIVE: return to == LINK_CONTAIN;
      LINK_CONTAIN: return to == LINK_SYNC;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (link_state_i inside {LINK_LOCKING, LINK_DRAIN, LINK_SYNC, LINK_ACTIVE, LINK_CONTAIN});
    if (!init_q && rst_ni) assume (link_state_transition(state_q, link_state_i, resync_q));
    assume (limit_sum <= SumW'(SLOT_DEPTH));
    assume (take_total <= 3'(NumSlots));
    assume (!take_valid_i || link_state_i == LINK_ACTIVE || active_q);
    for (int c = 0; c < NumClasses; c++) begin
      assume (!take_valid_i || credit_t'(take_count_i[c]) <= class_room[c]);
      assume (!return_take_i || credit_t'(return_count_i[c]) <= return_pending[c]);
    end
    assume (!free_valid_i || (free_class_i != CLASS_RSVD && held[free_class_i] != '0));
    assume (!credit_resync_i || (link_state_i == LINK_SYNC && held == '0 && !take_valid_i));
  end

endmodule
