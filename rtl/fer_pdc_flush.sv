`include "fer_assert.svh"

module fer_pdc_flush
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned TAG_W   = 10,
    parameter  int unsigned FLUSHES = 16,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1,
    localparam int unsigned SlotIndexW = FLUSHES > 1 ? $clog2(FLUSHES) : 1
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
    output logic                     flush_rsp_valid_o,
    input  logic                     flush_rsp_ready_i,
    output logic    [     TAG_W-1:0] flush_rsp_tag_o,
    output status_e                  flush_rsp_status_o,
    output logic    [SlotIndexW-1:0] flush_rsp_slot_o,

    // responses taken on the response port
    input logic                  flush_taken_i,
    input logic [SlotIndexW-1:0] flush_taken_slot_i,

    output logic [FlushCountW-1:0] event_flushes_failed_o
);

  // A loss decided by an acknowledge in cycle L is reported in L + 3, and
  // fails only the flushes taken in L or earlier.
  localparam int unsigned LossAge = 2;
  localparam int unsigned AgeW = 2;
  // signed distance between two buffer pointers, -2*DEPTH to 2*DEPTH
  localparam int unsigned DistW = PtrW + 2;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [SlotIndexW-1:0] slot_index_t;
  typedef logic signed [DistW-1:0] dist_t;

  function automatic slot_index_t slot_next(slot_index_t slot);
    return slot == slot_index_t'(FLUSHES - 1) ? '0 : slot + slot_index_t'(1);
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

  // queue entries
  logic        [FLUSHES-1:0]            valid_q;
  logic        [FLUSHES-1:0]            valid_d;
  logic        [FLUSHES-1:0]            done_q;
  logic        [FLUSHES-1:0]            done_d;
  logic        [FLUSHES-1:0]            failed_q;
  logic        [FLUSHES-1:0]            failed_d;
  logic        [FLUSHES-1:0]            sent_q;
  logic        [FLUSHES-1:0]            sent_d;
  logic        [FLUSHES-1:0][ AgeW-1:0] age_q;
  logic        [FLUSHES-1:0][ AgeW-1:0] age_d;
  logic        [FLUSHES-1:0][TAG_W-1:0] tag_q;
  ptr_t        [FLUSHES-1:0]            barrier_q;
  logic                                 push;
  slot_index_t                          push_slot;
  logic                                 release_valid;
  slot_index_t                          release_slot;

  // completion rules
  dist_t                                commit_distance;
  dist_t                                loss_distance;
  logic        [FLUSHES-1:0]            complete_ok;
  logic        [FLUSHES-1:0]            complete_failed;
  logic                                 push_failed;
  logic                                 settle;

  // response offer
  logic        [FLUSHES-1:0]            ready_mask;
  logic                                 pick_valid;
  slot_index_t                          pick_slot;
  slot_index_t                          turn_q;
  logic                                 locked_q;
  slot_index_t                          locked_slot_q;
  logic                                 offer_valid;
  slot_index_t                          offer_slot;
  logic                                 offer_take;

  // A flush takes the lowest free entry and keeps it until its response is
  // taken on the response port, so entries are freed in any order.
  always_comb begin
    push_slot = '0;
    for (int slot = FLUSHES - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        push_slot = slot_index_t'(slot);
      end
    end
  end

  assign flush_free_o = rst_ni && !(&valid_q);
  assign push = flush_push_i;
  assign release_valid = flush_taken_i;
  assign release_slot = flush_taken_slot_i;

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

  // response offer, round robin from the entry after the last one taken,
  // held until taken
  // The ready slots are rotated to start at the turn, so that the search is
  // one priority encoder instead of a chain around the queue.
  logic [2*FLUSHES-1:0] ready_twice;
  logic [  FLUSHES-1:0] ready_rotated;
  logic [ SlotIndexW:0] pick_offset;
  logic [ SlotIndexW:0] pick_sum;

  always_comb begin
    ready_mask    = valid_q & done_q & ~sent_q;
    ready_twice   = {ready_mask, ready_mask};
    ready_rotated = FLUSHES'(ready_twice >> turn_q);
    pick_offset   = '0;
    for (int step = FLUSHES - 1; step >= 0; step--) begin
      if (ready_rotated[step]) begin
        pick_offset = (SlotIndexW + 1)'(step);
      end
    end
    pick_sum = (SlotIndexW + 1)'(turn_q) + pick_offset;
    if (pick_sum >= (SlotIndexW + 1)'(FLUSHES)) begin
      pick_sum = pick_sum - (SlotIndexW + 1)'(FLUSHES);
    end
    pick_slot = slot_index_t'(pick_sum);
  end

  assign pick_valid  = |ready_mask;

  assign offer_valid = locked_q || pick_valid;
  assign offer_slot  = locked_q ? locked_slot_q : pick_slot;
  assign offer_take  = offer_valid && flush_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      locked_slot_q <= '0;
      turn_q        <= '0;
    end else begin
      locked_q      <= offer_valid && !flush_rsp_ready_i;
      locked_slot_q <= offer_slot;
      if (offer_take) begin
        turn_q <= slot_next(offer_slot);
      end
    end
  end

  assign flush_rsp_valid_o  = offer_valid;
  assign flush_rsp_tag_o    = tag_q[offer_slot];
  assign flush_rsp_status_o = failed_q[offer_slot] ? STATUS_FAILED : STATUS_OK;
  assign flush_rsp_slot_o   = offer_slot;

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
    if (release_valid) begin
      valid_d[release_slot]  = 1'b0;
      done_d[release_slot]   = 1'b0;
      failed_d[release_slot] = 1'b0;
      sent_d[release_slot]   = 1'b0;
      age_d[release_slot]    = '0;
    end
    if (push) begin
      valid_d[push_slot]  = 1'b1;
      done_d[push_slot]   = push_failed;
      failed_d[push_slot] = push_failed;
      sent_d[push_slot]   = 1'b0;
      age_d[push_slot]    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      done_q   <= '0;
      failed_q <= '0;
      sent_q   <= '0;
      age_q    <= '0;
    end else begin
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

`ifndef FER_NO_ASSERT
  // entries in use, counted apart from the flags
  localparam int unsigned SlotCountW = $clog2(FLUSHES + 1);
  logic [SlotCountW-1:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_q + SlotCountW'(push) - SlotCountW'(release_valid);
    end
  end

  `FER_ASSERT(in_use_within_queue_a, 32'(in_use_q) <= FLUSHES)
  `FER_ASSERT(in_use_matches_entries_a, 32'(in_use_q) == $countones(valid_q))
`endif

  `FER_ASSERT_IMPLY(push_into_free_a, flush_push_i, flush_free_o)
  `FER_ASSERT_IMPLY(push_into_empty_slot_a, flush_push_i, !valid_q[push_slot])
  `FER_ASSERT_IMPLY(release_in_range_a, release_valid, 32'(release_slot) < FLUSHES)
  `FER_ASSERT_IMPLY(release_after_response_sent_a, release_valid,
                    valid_q[release_slot] && sent_q[release_slot])
  `FER_ASSERT(turn_in_range_a, 32'(turn_q) < FLUSHES)
  `FER_ASSERT(flags_on_valid_a, ((done_q | failed_q | sent_q) & ~valid_q) == '0)
  `FER_ASSERT(sent_only_done_a, (sent_q & ~done_q) == '0)
  `FER_ASSERT(failed_is_done_a, (failed_q & ~done_q) == '0)
  `FER_ASSERT(one_outcome_a, (complete_ok & complete_failed) == '0)
  `FER_ASSERT_IMPLY(offer_is_ready_a, offer_valid, ready_mask[offer_slot])
  `FER_ASSERT_HOLD(response_hold_a, flush_rsp_valid_o, flush_rsp_ready_i, {
                   flush_rsp_tag_o, flush_rsp_status_o, flush_rsp_slot_o})
  `FER_ASSERT_IMPLY(loss_entry_released_a, loss_valid_i, loss_distance < commit_distance)
  `FER_ASSERT_IMPLY(no_ok_during_loss_a, loss_pending_i || loss_valid_i || drop_valid_i,
                    complete_ok == '0)
  `FER_ASSERT_KNOWN(control_known_a, {flush_free_o, flush_rsp_valid_o})

endmodule
