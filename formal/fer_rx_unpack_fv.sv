module fer_rx_unpack_fv
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 64
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input link_state_e                                     link_state_i,
    input logic                                            verdict_valid_i,
    input rx_verdict_t                                     verdict_i,
    input slot_t       [  NumSlots-1:0]                    slots_i,
    input logic                                            media_req_ready_i,
    input logic                                            commit_ready_i,
    input logic                                            fence_req_i,
    input logic                                            fence_cold_i,
    input seq_t                                            fence_seq_i,
    input credit_t     [NumClasses-1:0]                    class_limit_i,
    input logic                                            limit_apply_i,
    input logic                                            return_take_i,
    input logic        [NumClasses-1:0][CreditReturnW-1:0] return_count_i,
    input logic                                            credit_resync_i
);

  localparam int unsigned SumW = CreditW + 2;

  logic                       media_req_valid;
  logic    [      ClassW-1:0] media_req_class;
  logic    [SlotDataBits-1:0] media_req_data;
  logic    [SlotMetaBits-1:0] media_req_meta;
  logic    [        SeqW-1:0] media_req_seq;
  logic                       commit_valid;
  logic    [        SeqW-1:0] commit_seq;
  logic                       commit_fence;
  logic                       commit_cold;
  logic                       fence_done;
  logic                       buffer_empty;
  credit_t [  NumClasses-1:0] class_room;
  credit_t [  NumClasses-1:0] return_pending;
  credit_t [  NumClasses-1:0] resync_grant;
  logic                       repartition_busy;

  fer_rx_unpack #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state_i),
      .verdict_valid_i   (verdict_valid_i),
      .verdict_i         (verdict_i),
      .slots_i           (slots_i),
      .media_req_valid_o (media_req_valid),
      .media_req_ready_i (media_req_ready_i),
      .media_req_class_o (media_req_class),
      .media_req_data_o  (media_req_data),
      .media_req_meta_o  (media_req_meta),
      .media_req_seq_o   (media_req_seq),
      .commit_valid_o    (commit_valid),
      .commit_ready_i    (commit_ready_i),
      .commit_seq_o      (commit_seq),
      .commit_fence_o    (commit_fence),
      .commit_cold_o     (commit_cold),
      .fence_req_i       (fence_req_i),
      .fence_cold_i      (fence_cold_i),
      .fence_seq_i       (fence_seq_i),
      .fence_done_o      (fence_done),
      .buffer_empty_o    (buffer_empty),
      .class_limit_i     (class_limit_i),
      .limit_apply_i     (limit_apply_i),
      .class_room_o      (class_room),
      .return_pending_o  (return_pending),
      .return_take_i     (return_take_i),
      .return_count_i    (return_count_i),
      .credit_resync_i   (credit_resync_i),
      .resync_grant_o    (resync_grant),
      .repartition_busy_o(repartition_busy)
  );

  // environment
  logic                                      init_q = 1'b1;
  logic                                      active_q;
  link_state_e                               state_q;
  logic                                      resync_q;
  logic        [           2:0]              verdict_history_q;
  logic        [           1:0]              take_history_q;
  slot_t       [  NumSlots-1:0]              slots_q;
  logic        [      SumW-1:0]              limit_sum;
  logic                                      take;
  logic        [NumClasses-1:0][CreditW-1:0] take_count;

  assign take = verdict_valid_i && verdict_i.deliver;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    slots_q <= slots_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      state_q <= LINK_LOCKING;
      resync_q <= 1'b0;
      verdict_history_q <= '0;
      take_history_q <= '0;
    end else begin
      active_q <= link_state_i == LINK_ACTIVE;
      state_q <= link_state_i;
      resync_q <= credit_resync_i;
      verdict_history_q <= {verdict_history_q[1:0], verdict_valid_i};
      take_history_q <= {take_history_q[0], take};
    end
  end

  always_comb begin
    limit_sum  = '0;
    take_count = '0;
    for (int c = 0; c < NumClasses; c++) limit_sum += SumW'(class_limit_i[c]);
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (verdict_i.hdr.slot_valid[slot]) take_count[verdict_i.hdr.slot_class[slot]] += 1'b1;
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

    // flit check output: flits four cycles apart, delivered only around
    // active, within the room, slots held for two cycles
    assume (!verdict_valid_i || verdict_history_q == '0);
    assume (!take || link_state_i == LINK_ACTIVE || active_q);
    for (int slot = 0; slot < NumSlots; slot++) begin
      assume (!(take && verdict_i.hdr.slot_valid[slot]) || verdict_i.hdr.slot_class[slot] != CLASS_RSVD);
    end
    for (int c = 0; c < NumClasses; c++) begin
      assume (!take || take_count[c] <= class_room[c]);
      assume (!return_take_i || credit_t'(return_count_i[c]) <= return_pending[c]);
    end
    assume (take_history_q == '0 || slots_i == slots_q);

    // containment
    assume (!credit_resync_i || (link_state_i == LINK_SYNC && buffer_empty));
    assume (!fence_req_i || link_state_i != LINK_ACTIVE);
    assume (!(commit_valid && commit_fence) || link_state_i != LINK_ACTIVE);
  end

endmodule
