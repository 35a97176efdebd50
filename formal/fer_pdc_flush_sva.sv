module fer_pdc_flush_sva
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

    input logic                                flush_push_i,
    input logic    [     TAG_W-1:0]            flush_tag_i,
    input logic    [      PtrW-1:0]            flush_barrier_i,
    input logic    [      PtrW-1:0]            head_i,
    input logic    [      PtrW-1:0]            commit_ptr_i,
    input logic                                protected_i,
    input logic                                drop_valid_i,
    input logic                                loss_valid_i,
    input logic    [    IndexW-1:0]            loss_entry_i,
    input logic                                loss_pending_i,
    input logic                                flush_rsp_valid_o,
    input logic                                flush_rsp_ready_i,
    input logic    [     TAG_W-1:0]            flush_rsp_tag_o,
    input status_e                             flush_rsp_status_o,
    input logic                                flush_taken_i,
    input logic    [SlotIndexW-1:0]            flush_taken_slot_i,
    input logic    [   FLUSHES-1:0]            valid_q,
    input logic    [   FLUSHES-1:0]            done_q,
    input logic    [   FLUSHES-1:0]            failed_q,
    input logic    [   FLUSHES-1:0]            sent_q,
    input logic    [   FLUSHES-1:0][TAG_W-1:0] tag_q,
    input logic    [   FLUSHES-1:0][ PtrW-1:0] barrier_q,
    input logic    [SlotIndexW-1:0]            push_slot,
    input logic                                offer_take,
    input logic    [SlotIndexW-1:0]            offer_slot,
    input logic                                locked_q,
    input logic    [SlotIndexW-1:0]            locked_slot_q,
    input logic    [SlotIndexW-1:0]            turn_q
);

  localparam int unsigned CountW = $clog2(2 * DEPTH + 1);
  localparam int unsigned QueueW = $clog2(FLUSHES + 1) + 1;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  function automatic count_t span(ptr_t ptr, ptr_t base);
    if (ptr[PtrW-1] == base[PtrW-1]) return count_t'(ptr[IndexW-1:0]) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(ptr[IndexW-1:0]);
  endfunction

  function automatic count_t age(logic [IndexW-1:0] entry, ptr_t base);
    if (entry >= base[IndexW-1:0]) return count_t'(entry) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(entry);
  endfunction

  // a random flush of every few is followed
  logic        pick_i;
  int unsigned failures;
  int unsigned followed;

  always_ff @(posedge clk_i) pick_i <= $urandom_range(3) == 0;

  // slots in use and flushes owed a response
  logic [QueueW-1:0] in_use;
  logic [QueueW-1:0] in_use_q;
  logic [QueueW-1:0] owed;
  logic [QueueW-1:0] owed_q;

  always_comb begin
    in_use = '0;
    owed   = '0;
    for (int slot = 0; slot < FLUSHES; slot++) begin
      in_use += QueueW'(valid_q[slot]);
      owed += QueueW'(valid_q[slot] && !sent_q[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      in_use_q <= '0;
    end else begin
      owed_q   <= owed_q + QueueW'(flush_push_i) - QueueW'(offer_take);
      in_use_q <= in_use_q + QueueW'(flush_push_i) - QueueW'(flush_taken_i);
    end
  end

  // the followed flush
  logic                  tracking_q;
  logic                  handed_q;
  logic [SlotIndexW-1:0] slot_q;
  logic [     TAG_W-1:0] tracked_tag_q;
  ptr_t                  tracked_barrier_q;
  logic                  passed_q;
  logic                  doomed_q;
  logic                  ok_allowed_q;
  logic                  waiting_q;
  logic [           1:0] since_push_q;
  logic                  due_q;
  logic [    QueueW-1:0] waited_q;
  logic                  start;
  logic                  waiting;
  logic                  passed;
  logic                  ok_rule;
  logic                  doom;
  logic                  taken;


  // A loss is reported in the third cycle after the acknowledge that decides
  // it, and fails the flushes taken in or before the cycle of that acknowledge.
  assign start = pick_i && flush_push_i && !tracking_q && !handed_q;
  assign waiting = tracking_q && !done_q[slot_q];
  assign passed = passed_q || head_i == tracked_barrier_q;
  assign taken = tracking_q && offer_take && offer_slot == slot_q;

  // a write before the barrier dropped or lost while the flush waits
  always_comb begin
    doom = 1'b0;
    if (start) begin
      doom = drop_valid_i && flush_barrier_i != commit_ptr_i;
    end else if (waiting && !passed) begin
      doom = (drop_valid_i && span(commit_ptr_i, head_i) < span(tracked_barrier_q, head_i)) ||
          (loss_valid_i && since_push_q == 2'd3 &&
           age(loss_entry_i, head_i) < span(tracked_barrier_q, head_i));
    end
  end

  // Position after the round-robin turn. A response waits for at most the
  // positions before it, or, behind a held offer of another entry, for that
  // offer and the positions between it and the followed entry.
  function automatic logic [QueueW-1:0] position(logic [SlotIndexW-1:0] slot,
                                                  logic [SlotIndexW-1:0] from);
    if (slot >= from) return QueueW'(slot) - QueueW'(from);
    return QueueW'(FLUSHES) - QueueW'(from) + QueueW'(slot);
  endfunction

  logic [QueueW-1:0] ahead;

  always_comb begin
    if (!locked_q) ahead = position(slot_q, turn_q);
    else if (locked_slot_q == slot_q) ahead = '0;
    else if (32'(locked_slot_q) == FLUSHES - 1) ahead = 1'b1 + position(slot_q, '0);
    else ahead = 1'b1 + position(slot_q, locked_slot_q + 1'b1);
  end

  assign ok_rule = passed || (protected_i && span(
      commit_ptr_i, head_i
  ) >= span(
      tracked_barrier_q, head_i
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q          <= 1'b0;
      handed_q            <= 1'b0;
      slot_q              <= '0;
      tracked_tag_q       <= '0;
      tracked_barrier_q   <= '0;
      passed_q            <= 1'b0;
      doomed_q            <= 1'b0;
      ok_allowed_q        <= 1'b0;
      waiting_q           <= 1'b0;
      since_push_q        <= '0;
      due_q               <= 1'b0;
      waited_q            <= '0;
    end else begin
      waiting_q <= waiting && !taken;
      if (since_push_q != 2'd3) since_push_q <= since_push_q + 1'b1;
      due_q <= waiting && !doom && ok_rule && !loss_pending_i && !loss_valid_i && !drop_valid_i;
      if (start) begin
        tracking_q          <= 1'b1;
        slot_q              <= push_slot;
        tracked_tag_q       <= flush_tag_i;
        tracked_barrier_q   <= flush_barrier_i;
        since_push_q        <= 2'd1;
        passed_q            <= flush_barrier_i == head_i;
        doomed_q            <= doom;
        ok_allowed_q        <= 1'b0;
        waited_q            <= '0;
      end else if (taken) begin
        tracking_q <= 1'b0;
        handed_q   <= 1'b1;
      end else if (handed_q && flush_taken_i && flush_taken_slot_i == slot_q) begin
        handed_q <= 1'b0;
      end else if (tracking_q) begin
        passed_q <= passed;
        doomed_q <= doomed_q || doom;
        if (waiting) ok_allowed_q <= ok_rule && !doom;
        if (done_q[slot_q] && flush_rsp_ready_i) waited_q <= waited_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && taken) followed <= followed + 1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); entries_in_use_within_queue :
  assert property (in_use == in_use_q && in_use <= QueueW'(FLUSHES))
  else begin
    failures++;
    $error("%m");
  end
  freed_only_after_response_taken :
  assert property (flush_taken_i |-> 32'(flush_taken_slot_i) < FLUSHES && valid_q[flush_taken_slot_i] && sent_q[flush_taken_slot_i])
  else begin
    failures++;
    $error("%m");
  end
  followed_entry_kept_until_freed :
  assert property (handed_q |-> valid_q[slot_q] && sent_q[slot_q] && tag_q[slot_q] == tracked_tag_q)
  else begin
    failures++;
    $error("%m");
  end
  every_push_owed_one_response :
  assert property (owed == owed_q)
  else begin
    failures++;
    $error("%m");
  end
  response_of_done_unsent_flush :
  assert property (flush_rsp_valid_o |-> 32'(offer_slot) < FLUSHES && valid_q[offer_slot] && done_q[offer_slot] && !sent_q[offer_slot])
  else begin
    failures++;
    $error("%m");
  end
  sent_only_when_done :
  assert property ((sent_q & ~done_q) == '0 && (failed_q & ~done_q) == '0)
  else begin
    failures++;
    $error("%m");
  end
  flags_only_in_use :
  assert property (((done_q | sent_q | failed_q) & ~valid_q) == '0)
  else begin
    failures++;
    $error("%m");
  end
  followed_flush_kept :
  assert property (tracking_q |-> 32'(slot_q) < FLUSHES && valid_q[slot_q] && !sent_q[slot_q] && tag_q[slot_q] == tracked_tag_q)
  else begin
    failures++;
    $error("%m");
  end
  followed_barrier_kept :
  assert property (tracking_q |-> barrier_q[slot_q] == tracked_barrier_q)
  else begin
    failures++;
    $error("%m");
  end
  barrier_ahead_until_passed :
  assert property (tracking_q && waiting && !passed_q |-> span(
      tracked_barrier_q, head_i
  ) <= count_t'(DEPTH))
  else begin
    failures++;
    $error("%m");
  end
  failed_at_once_when_write_dropped_or_lost :
  assert property (tracking_q && doomed_q |-> done_q[slot_q] && failed_q[slot_q])
  else begin
    failures++;
    $error("%m");
  end
  failed_only_when_write_dropped_or_lost :
  assert property (tracking_q && failed_q[slot_q] |-> doomed_q)
  else begin
    failures++;
    $error("%m");
  end
  ok_only_by_rule :
  assert property (tracking_q && waiting_q && done_q[slot_q] && !failed_q[slot_q] |-> ok_allowed_q)
  else begin
    failures++;
    $error("%m");
  end
  completes_when_due :
  assert property (tracking_q && due_q |-> done_q[slot_q])
  else begin
    failures++;
    $error("%m");
  end
  response_within_queue_length :
  assert property (tracking_q |-> waited_q <= QueueW'(FLUSHES))
  else begin
    failures++;
    $error("%m");
  end
  waited_and_ahead_within_queue :
  assert property (tracking_q |-> (done_q[slot_q] ? waited_q + ahead <= QueueW'(FLUSHES - 1) : waited_q == '0))
  else begin
    failures++;
    $error("%m");
  end
  response_carries_tag :
  assert property (taken |-> flush_rsp_tag_o == tracked_tag_q)
  else begin
    failures++;
    $error("%m");
  end
  response_status :
  assert property (taken |-> flush_rsp_status_o == (doomed_q ? STATUS_FAILED : STATUS_OK))
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_pdc_flush fer_pdc_flush_sva #(
    .DEPTH  (DEPTH),
    .TAG_W  (TAG_W),
    .FLUSHES(FLUSHES)
) u_flush_sva (.*);
