`include "fer_assert.svh"

module fer_pdc_flush
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned TAG_W   = 10,
    parameter  int unsigned FLUSHES = 16,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic             flush_free_o,
    input  logic             flush_push_i,
    input  logic [TAG_W-1:0] flush_tag_i,
    input  logic [ PtrW-1:0] flush_barrier_i,

    input logic [PtrW-1:0] head_i,
    input logic [PtrW-1:0] commit_ptr_i,
    input logic            protected_i,

    // discards and losses
    input logic              drop_valid_i,
    input logic              loss_valid_i,
    input logic [IndexW-1:0] loss_entry_i,
    input logic              loss_pending_i,

    // completions
    output logic                flush_rsp_valid_o,
    input  logic                flush_rsp_ready_i,
    output logic    [TAG_W-1:0] flush_rsp_tag_o,
    output status_e             flush_rsp_status_o,

    output logic [FlushCountW-1:0] event_flushes_failed_o
);

  localparam int unsigned SlotIndexW = FLUSHES > 1 ? $clog2(FLUSHES) : 1;
  localparam int unsigned SlotPtrW = SlotIndexW + 1;
  localparam int unsigned SlotCountW = $clog2(FLUSHES + 1);
  // A loss decided by an acknowledge in cycle L is reported in L + 3, and
  // fails only the flushes taken in L or earlier.
  localparam int unsigned LossAge = 2;
  localparam int unsigned AgeW = 2;
  // signed distance between two buffer pointers, -2*DEPTH to 2*DEPTH
  localparam int unsigned DistW = PtrW + 2;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SlotIndexW-1:0] slot_index_t;
  typedef logic [SlotPtrW-1:0] slot_ptr_t;
  typedef logic signed [DistW-1:0] dist_t;

  function automatic slot_ptr_t slot_next(slot_ptr_t ptr);
    if (ptr[SlotIndexW-1:0] == slot_index_t'(FLUSHES - 1)) begin
      return {~ptr[SlotPtrW-1], slot_index_t'(0)};
    end
    return ptr + slot_ptr_t'(1);
  endfunction

  // Entries from base to ptr. A pointer up to DEPTH behind its base comes out
  // negative, which a flush barrier passed by head can be while a loss holds
  // its completion back.
  function automatic dist_t distance(ptr_t ptr, ptr_t base);
    dist_t ptr_pos;
    dist_t base_pos;
    dist_t raw;
    ptr_pos = dist_t'(ptr[IndexW-1:0]) + (ptr[PtrW-1] ? dist_t'(DEPTH) : dist_t'(0));
    base_pos = dist_t'(base[IndexW-1:0]) + (base[PtrW-1] ? dist_t'(DEPTH) : dist_t'(0));
    raw = ptr_pos - base_pos;
    if (raw < 0) begin
      raw = raw + dist_t'(2 * DEPTH);
    end
    if (raw > dist_t'(DEPTH)) begin
      raw = raw - dist_t'(2 * DEPTH);
    end
    return raw;
  endfunction

  // queue
  slot_ptr_t                               first_q;
  slot_ptr_t                               first_d;
  slot_ptr_t                               last_q;
  slot_ptr_t                               last_d;
  logic        [SlotCountW-1:0]            count;
  logic        [   FLUSHES-1:0]            valid_q;
  logic        [   FLUSHES-1:0]            valid_d;
  logic        [   FLUSHES-1:0]            done_q;
  logic        [   FLUSHES-1:0]            done_d;
  logic        [   FLUSHES-1:0]            failed_q;
  logic        [   FLUSHES-1:0]            failed_d;
  logic        [   FLUSHES-1:0]            sent_q;
  logic        [   FLUSHES-1:0]            sent_d;
  logic        [   FLUSHES-1:0][ AgeW-1:0] age_q;
  logic        [   FLUSHES-1:0][ AgeW-1:0] age_d;
  logic        [   FLUSHES-1:0][TAG_W-1:0] tag_q;
  ptr_t        [   FLUSHES-1:0]            barrier_q;
  logic                                    push;
  slot_index_t                             push_slot;
  logic                                    pop;

  // completion rules
  dist_t                                   commit_distance;
  dist_t                                   loss_distance;
  logic        [   FLUSHES-1:0]            complete_ok;
  logic        [   FLUSHES-1:0]            complete_failed;
  logic                                    push_failed;
  logic                                    settle;

  // response offer
  logic        [   FLUSHES-1:0]            ready_mask;
  logic                                    pick_valid;
  slot_index_t                             pick_slot;
  logic                                    locked_q;
  slot_index_t                             locked_slot_q;
  logic                                    offer_valid;
  slot_index_t                             offer_slot;
  logic                                    offer_take;

  // queue space
  always_comb begin
    if (first_q[SlotPtrW-1] == last_q[SlotPtrW-1]) begin
      count = SlotCountW'(last_q[SlotIndexW-1:0]) - SlotCountW'(first_q[SlotIndexW-1:0]);
    end else begin
      count = SlotCountW'(FLUSHES) - SlotCountW'(first_q[SlotIndexW-1:0]) +
          SlotCountW'(last_q[SlotIndexW-1:0]);
    end
  end

  assign flush_free_o = rst_ni && count < SlotCountW'(FLUSHES);
  assign push = flush_push_i;
  assign push_slot = last_q[SlotIndexW-1:0];
  assign pop = valid_q[first_q[SlotIndexW-1:0]] && sent_q[first_q[SlotIndexW-1:0]];

  assign commit_distance = distance(commit_ptr_i, head_i);

  // a lost entry is not retired before its loss is reported
  always_comb begin
    logic [IndexW:0] loss_index;
    logic [IndexW:0] head_index;
    loss_index = (IndexW + 1)'(loss_entry_i);
    head_index = (IndexW + 1)'(head_i[IndexW-1:0]);
    if (loss_index >= head_index) begin
      loss_distance = dist_t'(loss_index) - dist_t'(head_index);
    end else begin
      loss_distance = dist_t'(DEPTH) - dist_t'(head_index) + dist_t'(loss_index);
    end
  end

  // no completion is decided while a loss or a drop may still fail it
  assign settle = !loss_pending_i && !loss_valid_i && !drop_valid_i;

  always_comb begin
    for (int slot = 0; slot < FLUSHES; slot++) begin
      dist_t barrier_distance;
      logic  waiting;
      barrier_distance = distance(barrier_q[slot], head_i);
      waiting = valid_q[slot] && !done_q[slot];
      complete_failed[slot] = waiting &&
          ((drop_valid_i && barrier_distance > commit_distance) ||
           (loss_valid_i && 32'(age_q[slot]) >= LossAge && barrier_distance > loss_distance));
      complete_ok[slot] = waiting && settle &&
          ((protected_i && barrier_distance <= commit_distance) || barrier_distance <= 0);
    end
  end

  // A flush taken with a drop fails if its barrier holds unreleased writes.
  // One taken with a loss event came after the deciding acknowledge.
  assign push_failed = push && drop_valid_i && flush_barrier_i != commit_ptr_i;

  // response offer, oldest completion first, held until taken
  // The ready slots are rotated to start at the oldest, so that the search
  // is one priority encoder instead of a chain around the queue.
  logic [2*FLUSHES-1:0] ready_twice;
  logic [  FLUSHES-1:0] ready_rotated;
  logic [  SlotIndexW:0] pick_offset;
  logic [  SlotIndexW:0] pick_sum;

  always_comb begin
    ready_mask    = valid_q & done_q & ~sent_q;
    ready_twice   = {ready_mask, ready_mask};
    ready_rotated = FLUSHES'(ready_twice >> first_q[SlotIndexW-1:0]);
    pick_offset   = '0;
    for (int step = FLUSHES - 1; step >= 0; step--) begin
      if (ready_rotated[step]) begin
        pick_offset = (SlotIndexW + 1)'(step);
      end
    end
    pick_sum = (SlotIndexW + 1)'(first_q[SlotIndexW-1:0]) + pick_offset;
    if (pick_sum >= (SlotIndexW + 1)'(FLUSHES)) begin
      pick_sum = pick_sum - (SlotIndexW + 1)'(FLUSHES);
    end
    pick_slot = slot_index_t'(pick_sum);
  end

  assign pick_valid = |ready_mask;

  assign offer_valid = locked_q || pick_valid;
  assign offer_slot  = locked_q ? locked_slot_q : pick_slot;
  assign offer_take  = offer_valid && flush_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      locked_slot_q <= '0;
    end else begin
      locked_q      <= offer_valid && !flush_rsp_ready_i;
      locked_slot_q <= offer_slot;
    end
  end

  assign flush_rsp_valid_o  = offer_valid;
  assign flush_rsp_tag_o    = tag_q[offer_slot];
  assign flush_rsp_status_o = failed_q[offer_slot] ? STATUS_FAILED : STATUS_OK;

  // entry state
  always_comb begin
    valid_d  = valid_q;
    done_d   = done_q | complete_ok | complete_failed;
    failed_d = failed_q | complete_failed;
    sent_d   = sent_q;
    for (int slot = 0; slot < FLUSHES; slot++) begin
      age_d[slot] = 32'(age_q[slot]) >= LossAge ? age_q[slot] : age_q[slot] + AgeW'(1);
    end
    if (offer_take) begin
      sent_d[offer_slot] = 1'b1;
    end
    if (pop) begin
      valid_d[first_q[SlotIndexW-1:0]]  = 1'b0;
      done_d[first_q[SlotIndexW-1:0]]   = 1'b0;
      failed_d[first_q[SlotIndexW-1:0]] = 1'b0;
      sent_d[first_q[SlotIndexW-1:0]]   = 1'b0;
      age_d[first_q[SlotIndexW-1:0]]    = '0;
    end
    if (push) begin
      valid_d[push_slot]  = 1'b1;
      done_d[push_slot]   = push_failed;
      failed_d[push_slot] = push_failed;
      sent_d[push_slot]   = 1'b0;
      age_d[push_slot]    = '0;
    end
  end

  always_comb begin
    first_d = pop ? slot_next(first_q) : first_q;
    last_d  = push ? slot_next(last_q) : last_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      last_q   <= '0;
      valid_q  <= '0;
      done_q   <= '0;
      failed_q <= '0;
      sent_q   <= '0;
      age_q    <= '0;
    end else begin
      first_q  <= first_d;
      last_q   <= last_d;
      valid_q  <= valid_d;
      done_q   <= done_d;
      failed_q <= failed_d;
      sent_q   <= sent_d;
      age_q    <= age_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      tag_q[push_slot]     <= flush_tag_i;
      barrier_q[push_slot] <= flush_barrier_i;
    end
  end

  // failures counted in this cycle
  always_comb begin
    event_flushes_failed_o = FlushCountW'(push_failed);
    for (int slot = 0; slot < FLUSHES; slot++) begin
      event_flushes_failed_o += FlushCountW'(complete_failed[slot]);
    end
  end

  `FER_ASSERT_IMPLY(push_into_free_a, flush_push_i, flush_free_o)
  `FER_ASSERT(count_within_queue_a, count <= SlotCountW'(FLUSHES))
  `FER_ASSERT_IMPLY(push_into_empty_slot_a, flush_push_i, !valid_q[push_slot])
  `FER_ASSERT(flags_on_valid_a, ((done_q | failed_q | sent_q) & ~valid_q) == '0)
  `FER_ASSERT(sent_only_done_a, (sent_q & ~done_q) == '0)
  `FER_ASSERT(failed_is_done_a, (failed_q & ~done_q) == '0)
  `FER_ASSERT(one_outcome_a, (complete_ok & complete_failed) == '0)
  `FER_ASSERT_IMPLY(offer_is_ready_a, offer_valid, ready_mask[offer_slot])
  `FER_ASSERT_HOLD(response_hold_a, flush_rsp_valid_o, flush_rsp_ready_i, {flush_rsp_tag_o,
                                                                           flush_rsp_status_o})
  `FER_ASSERT_IMPLY(loss_entry_released_a, loss_valid_i, loss_distance < commit_distance)
  `FER_ASSERT_IMPLY(no_ok_during_loss_a, loss_pending_i || loss_valid_i || drop_valid_i,
                    complete_ok == '0)
  `FER_ASSERT_KNOWN(control_known_a, {flush_free_o, flush_rsp_valid_o})

endmodule
