module fer_pdc_flush_fv
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned TAG_W   = 2,
    parameter  int unsigned FLUSHES = 3,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1,
    localparam int unsigned SlotIndexW = FLUSHES > 1 ? $clog2(FLUSHES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              flush_valid_i,
    input logic [ TAG_W-1:0] flush_tag_i,
    input logic              alloc_i,
    input logic              commit_i,
    input logic              drop_i,
    input logic              retire_i,
    input logic              protected_i,
    input logic              loss_start_i,
    input logic [IndexW-1:0] loss_pick_i,
    input logic              loss_keep_i,
    input logic              flush_rsp_ready_i,
    input logic              rsp_taken_i
);

  localparam int unsigned CountW = $clog2(2 * DEPTH + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    if (ptr[IndexW-1:0] == IndexW'(DEPTH - 1)) return {~ptr[PtrW-1], IndexW'(0)};
    return ptr + ptr_t'(1);
  endfunction

  function automatic count_t span(ptr_t ptr, ptr_t base);
    if (ptr[PtrW-1] == base[PtrW-1]) return count_t'(ptr[IndexW-1:0]) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(ptr[IndexW-1:0]);
  endfunction

  function automatic count_t age(logic [IndexW-1:0] entry, ptr_t base);
    if (entry >= base[IndexW-1:0]) return count_t'(entry) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(entry);
  endfunction

  logic                      flush_free;
  logic                      flush_push;
  logic                      flush_rsp_valid;
  logic    [      TAG_W-1:0] flush_rsp_tag;
  status_e                   flush_rsp_status;
  logic    [FlushCountW-1:0] flushes_failed;
  logic    [ SlotIndexW-1:0] flush_rsp_slot;
  logic                      flush_rsp_ready;
  logic                      flush_taken;
  logic    [ SlotIndexW-1:0] flush_taken_slot;

  // The read unit holds up to two flush responses, in its stage and response
  // registers, and frees their entries in order when the port takes them.
  logic    [            1:0] held_q;
  logic    [1:0][SlotIndexW-1:0] held_slot_q;

  // buffer pointers and the drain's losses
  ptr_t                      head_q;
  ptr_t                      commit_q;
  ptr_t                      tail_q;
  logic    [            2:0] loss_stage_q;
  logic    [2:0][IndexW-1:0] loss_entry_q;
  logic                      loss_valid;
  logic                      loss_start;
  logic                      loss_pending;
  logic                      loss_holds_head;
  logic                      alloc;
  logic                      retire;

  assign flush_push = flush_valid_i && flush_free;
  // A failing acknowledge raises the pending flag in its own cycle. A loss
  // that it decides keeps the flag up for two more cycles and is reported in
  // the third, so acknowledges may fail in every cycle and their losses
  // overlap.
  assign loss_start = loss_start_i;
  assign loss_pending = loss_start || loss_stage_q[0] || loss_stage_q[1];
  assign loss_valid = loss_stage_q[2];
  assign loss_holds_head = (loss_start && head_q[IndexW-1:0] == loss_pick_i)
      || (loss_stage_q[0] && head_q[IndexW-1:0] == loss_entry_q[0])
      || (loss_stage_q[1] && head_q[IndexW-1:0] == loss_entry_q[1]);
  assign alloc = alloc_i && span(tail_q, head_q) < count_t'(DEPTH) && !drop_i;
  assign retire = retire_i && head_q != commit_q && !loss_holds_head;
  assign flush_taken = rsp_taken_i && held_q != '0;
  assign flush_taken_slot = held_slot_q[0];
  assign flush_rsp_ready = flush_rsp_ready_i && (held_q != 2'd2 || flush_taken);

  fer_pdc_flush #(
      .DEPTH  (DEPTH),
      .TAG_W  (TAG_W),
      .FLUSHES(FLUSHES)
  ) u_flush (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_free_o          (flush_free),
      .flush_push_i          (flush_push),
      .flush_tag_i           (flush_tag_i),
      .flush_barrier_i       (tail_q),
      .head_i                (head_q),
      .commit_ptr_i          (commit_q),
      .protected_i           (protected_i),
      .drop_valid_i          (drop_i),
      .loss_valid_i          (loss_valid),
      .loss_entry_i          (loss_entry_q[2]),
      .loss_pending_i        (loss_pending),
      .flush_rsp_valid_o     (flush_rsp_valid),
      .flush_rsp_ready_i     (flush_rsp_ready),
      .flush_rsp_tag_o       (flush_rsp_tag),
      .flush_rsp_status_o    (flush_rsp_status),
      .flush_rsp_slot_o      (flush_rsp_slot),
      .flush_taken_i         (flush_taken),
      .flush_taken_slot_i    (flush_taken_slot),
      .event_flushes_failed_o(flushes_failed)
  );

  // A commit releases the entries before this cycle's tail, a drop moves the
  // tail back to the commit pointer, and head passes finished entries. A
  // lost entry holds head until its loss is reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      commit_q      <= '0;
      tail_q        <= '0;
      loss_stage_q  <= '0;
      loss_entry_q  <= '0;
    end else begin
      if (retire) head_q <= ptr_next(head_q);
      if (commit_i && !drop_i) commit_q <= tail_q;
      if (drop_i) tail_q <= commit_q;
      else if (alloc) tail_q <= ptr_next(tail_q);
      loss_stage_q  <= {loss_stage_q[1:0], loss_start && loss_keep_i};
      loss_entry_q  <= {loss_entry_q[1:0], loss_pick_i};
    end
  end

  logic handing;

  assign handing = flush_rsp_valid && flush_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      held_slot_q <= '0;
    end else begin
      held_q <= held_q + 2'(handing) - 2'(flush_taken);
      if (flush_taken) begin
        held_slot_q[0] <= held_q == 2'd2 ? held_slot_q[1] : flush_rsp_slot;
        held_slot_q[1] <= flush_rsp_slot;
      end else if (handing) begin
        held_slot_q[held_q[0]] <= flush_rsp_slot;
      end
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (!loss_start || (32'(loss_pick_i) < DEPTH && age(
        loss_pick_i, head_q
    ) < span(
        commit_q, head_q
    )));
  end

  // the environment's own pointers, proof helpers
  logic loss_wrong;
  logic held_wrong;

  always_comb begin
    logic [1:0] handed;
    handed = '0;
    for (int slot = 0; slot < FLUSHES; slot++) begin
      handed += 2'(u_flush.valid_q[slot] && u_flush.sent_q[slot]);
    end
    held_wrong = handed != held_q || held_q == 2'd3;
    for (int place = 0; place < 2; place++) begin
      if (2'(place) < held_q) begin
        held_wrong |= 32'(held_slot_q[place]) >= FLUSHES
            || !u_flush.valid_q[held_slot_q[place]] || !u_flush.sent_q[held_slot_q[place]];
      end
    end
    held_wrong |= held_q == 2'd2 && held_slot_q[0] == held_slot_q[1];
    // the followed flush's response, once handed over, is held here
    held_wrong |= u_flush.u_flush_props.handed_q && !(held_q != '0
        && held_slot_q[0] == u_flush.u_flush_props.slot_q || held_q == 2'd2
        && held_slot_q[1] == u_flush.u_flush_props.slot_q);
  end

  always_comb begin
    loss_wrong = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      loss_wrong |= loss_stage_q[stage] && (32'(loss_entry_q[stage]) >= DEPTH
          || age(loss_entry_q[stage], head_q) >= span(commit_q, head_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      environment_order :
      assert (span(
          commit_q, head_q
      ) <= span(
          tail_q, head_q
      ) && span(
          tail_q, head_q
      ) <= count_t'(DEPTH) && 32'(head_q[IndexW-1:0]) < DEPTH &&
          32'(commit_q[IndexW-1:0]) < DEPTH && 32'(tail_q[IndexW-1:0]) < DEPTH);
      environment_loss : assert (!loss_wrong);
      environment_held_responses : assert (!held_wrong);
      loss_age_in_range :
      assert (32'(u_flush.age_q[0]) <= 2 && 32'(u_flush.age_q[1]) <= 2 && 32'(u_flush.age_q[2]) <= 2);
      loss_age_of_followed :
      assert (!u_flush.u_flush_props.tracking_q || (u_flush.u_flush_props.since_push_q != 2'd0
          && u_flush.age_q[u_flush.u_flush_props.slot_q] == (u_flush.u_flush_props.since_push_q == 2'd3 ?
          2'd2 : u_flush.u_flush_props.since_push_q - 2'd1)));
    end
  end

endmodule
