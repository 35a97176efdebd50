`include "fer_assert.svh"

module fer_rx_unpack
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e link_state_i,

    // verdict from the flit check
    input logic                       verdict_valid_i,
    input rx_verdict_t                verdict_i,
    input slot_t       [NumSlots-1:0] slots_i,

    // media request stream
    output logic                    media_req_valid_o,
    input  logic                    media_req_ready_i,
    output logic [      ClassW-1:0] media_req_class_o,
    output logic [SlotDataBits-1:0] media_req_data_o,
    output logic [SlotMetaBits-1:0] media_req_meta_o,
    output logic [        SeqW-1:0] media_req_seq_o,

    // commit port
    output logic            commit_valid_o,
    input  logic            commit_ready_i,
    output logic [SeqW-1:0] commit_seq_o,
    output logic            commit_fence_o,
    output logic            commit_cold_o,

    // fence request from containment
    input  logic fence_req_i,
    input  logic fence_cold_i,
    input  seq_t fence_seq_i,
    output logic fence_done_o,
    output logic buffer_empty_o,

    // credits
    input  credit_t [NumClasses-1:0]                    class_limit_i,
    input  logic                                        limit_apply_i,
    output credit_t [NumClasses-1:0]                    class_room_o,
    output credit_t [NumClasses-1:0]                    return_pending_o,
    input  logic                                        return_take_i,
    input  logic    [NumClasses-1:0][CreditReturnW-1:0] return_count_i,
    input  logic                                        credit_resync_i,
    output credit_t [NumClasses-1:0]                    resync_grant_o,
    output logic                                        repartition_busy_o
);

  localparam int unsigned AddrW = $clog2(SLOT_DEPTH);
  localparam int unsigned CountW = $clog2(SLOT_DEPTH + 1);
  localparam int unsigned SlotCountW = 2;
  localparam int unsigned HeldSumW = CountW + 2;

  typedef struct packed {
    seq_t              seq;
    logic [ClassW-1:0] slot_class;
    slot_t             slot;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // slots of a delivered flit
  logic                                    take;
  logic   [  NumSlots-1:0]                 take_mask;
  logic   [NumClasses-1:0][SlotCountW-1:0] take_count;
  logic   [    CountW-1:0]                 take_total;
  logic   [  NumSlots-1:0]                 remaining_q;
  logic   [  NumSlots-1:0]                 write_mask;
  logic   [  NumSlots-1:0]                 remaining_d;
  logic   [  NumSlots-1:0]                 write_select;
  logic                                    write_valid;
  logic   [  NumSlots-1:0][    ClassW-1:0] flit_class_q;
  seq_t                                    flit_seq_q;
  entry_t                                  write_entry;

  assign take = verdict_valid_i && verdict_i.deliver;
  assign take_mask = take ? verdict_i.hdr.slot_valid : '0;

  always_comb begin
    take_count = '0;
    take_total = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (take_mask[slot]) begin
        take_total += CountW'(1);
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          if (verdict_i.hdr.slot_class[slot] == ClassW'(class_index)) begin
            take_count[class_index] += SlotCountW'(1);
          end
        end
      end
    end
  end

  // One slot is written a cycle, the first in the verdict cycle itself,
  // because the check holds the slots only until two cycles after it.
  assign write_mask  = take ? take_mask : remaining_q;
  assign write_valid = |write_mask;

  // lowest pending slot, selected one-hot
  always_comb begin
    write_select = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (write_mask[slot]) begin
        write_select = '0;
        write_select[slot] = 1'b1;
      end
    end
    remaining_d = write_mask & ~write_select;
  end

  always_comb begin
    write_entry = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (write_select[slot]) begin
        write_entry.slot |= slots_i[slot];
        write_entry.slot_class |= take ? verdict_i.hdr.slot_class[slot] : flit_class_q[slot];
      end
    end
    write_entry.seq = take ? verdict_i.hdr.seq : flit_seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else begin
      remaining_q <= remaining_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      flit_class_q <= verdict_i.hdr.slot_class;
      flit_seq_q   <= verdict_i.hdr.seq;
    end
  end

  // buffer pointers
  logic   [ AddrW-1:0] write_addr_q;
  logic   [ AddrW-1:0] read_addr_q;
  logic                written_q;
  logic   [CountW-1:0] readable_q;
  logic   [CountW-1:0] held_q;
  logic                read_enable;
  entry_t              read_entry;
  logic                staged_q;
  logic                stage_advance;
  logic                out_free;
  logic                delivered;
  entry_t              out_q;

  fer_ram_1r1w #(
      .DEPTH(SLOT_DEPTH),
      .WIDTH(EntryW)
  ) u_buffer (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid),
      .wr_addr_i(write_addr_q),
      .wr_data_i(write_entry),
      .rd_en_i  (read_enable),
      .rd_addr_i(read_addr_q),
      .rd_data_o(read_entry)
  );

  // The RAM output register is the first read stage and holds its entry
  // until the next read, so a read is issued only when it is empty or moves on.
  assign delivered = media_req_valid_o && media_req_ready_i;
  assign out_free = !media_req_valid_o || media_req_ready_i;
  assign stage_advance = staged_q && out_free;
  assign read_enable = readable_q != '0 && (!staged_q || stage_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      written_q <= 1'b0;
      readable_q <= '0;
      held_q <= '0;
      staged_q <= 1'b0;
      media_req_valid_o <= 1'b0;
    end else begin
      if (write_valid) begin
        write_addr_q <= write_addr_q == AddrW'(SLOT_DEPTH - 1) ? '0 : write_addr_q + AddrW'(1);
      end
      if (read_enable) begin
        read_addr_q <= read_addr_q == AddrW'(SLOT_DEPTH - 1) ? '0 : read_addr_q + AddrW'(1);
      end

      // An entry becomes readable one cycle after its write. This sets the
      // fixed latency and keeps reads off the address being written.
      written_q <= write_valid;
      readable_q <= readable_q + CountW'(written_q) - CountW'(read_enable);

      held_q <= held_q + take_total - CountW'(delivered);
      staged_q <= read_enable || (staged_q && !stage_advance);
      media_req_valid_o <= stage_advance || (media_req_valid_o && !media_req_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_advance) begin
      out_q <= read_entry;
    end
  end

  assign media_req_class_o = out_q.slot_class;
  assign media_req_data_o  = out_q.slot.data;
  assign media_req_meta_o  = out_q.slot.meta;
  assign media_req_seq_o   = out_q.seq;

  // credit accounting
  credit_t [NumClasses-1:0] class_held;

  fer_rx_credit #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state_i),
      .take_valid_i      (take),
      .take_count_i      (take_count),
      .free_valid_i      (delivered),
      .free_class_i      (media_req_class_o),
      .class_limit_i     (class_limit_i),
      .limit_apply_i     (limit_apply_i),
      .return_take_i     (return_take_i),
      .return_count_i    (return_count_i),
      .credit_resync_i   (credit_resync_i),
      .class_room_o      (class_room_o),
      .return_pending_o  (return_pending_o),
      .resync_grant_o    (resync_grant_o),
      .held_o            (class_held),
      .repartition_busy_o(repartition_busy_o)
  );

  // commit tokens
  logic uncovered_d;
  logic uncovered_q;
  seq_t latest_seq_d;
  seq_t latest_seq_q;
  logic accepted;
  logic token_free;
  logic fence_ready;
  logic fence_sent_q;
  logic fence_done_q;
  logic raise_fence;
  logic raise_token;

  assign buffer_empty_o = held_q == '0 && take_total == '0;

  // A flit checked while the link is active can still be delivered in the
  // next cycle, so the fence also waits for the link to leave active.
  assign fence_ready = fence_req_i && !fence_sent_q && buffer_empty_o
      && link_state_i != LINK_ACTIVE;

  assign accepted = commit_valid_o && commit_ready_i;
  assign token_free = !commit_valid_o || accepted;
  assign uncovered_d = (uncovered_q && !accepted) || delivered;
  assign latest_seq_d = delivered ? media_req_seq_o : latest_seq_q;

  // Ordinary tokens pause while a fence is requested, and the fence covers
  // everything delivered before it.
  assign raise_fence = token_free && fence_ready && !(accepted && commit_fence_o);
  assign raise_token = token_free && !fence_req_i && uncovered_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_o <= 1'b0;
      commit_fence_o <= 1'b0;
      commit_cold_o <= 1'b0;
      uncovered_q <= 1'b0;
      fence_sent_q <= 1'b0;
      fence_done_q <= 1'b0;
    end else begin
      uncovered_q  <= raise_fence ? 1'b0 : uncovered_d;
      fence_sent_q <= fence_req_i && (fence_sent_q || (accepted && commit_fence_o));
      fence_done_q <= accepted && commit_fence_o;
      if (raise_fence) begin
        commit_valid_o <= 1'b1;
        commit_fence_o <= 1'b1;
        commit_cold_o  <= fence_cold_i;
      end else if (raise_token) begin
        commit_valid_o <= 1'b1;
        commit_fence_o <= 1'b0;
        commit_cold_o  <= 1'b0;
      end else if (token_free) begin
        commit_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    latest_seq_q <= latest_seq_d;
    if (raise_fence) begin
      commit_seq_o <= fence_seq_i;
    end else if (raise_token) begin
      commit_seq_o <= latest_seq_d;
    end
  end

  assign fence_done_o = fence_done_q;

  // buffer invariants
  logic [HeldSumW-1:0] class_held_sum;
  logic                fence_shown_q;

  always_comb begin
    class_held_sum = '0;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      class_held_sum += HeldSumW'(class_held[class_index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_shown_q <= 1'b0;
    end else begin
      fence_shown_q <= fence_req_i && (fence_shown_q || (commit_valid_o && commit_fence_o));
    end
  end

  // arrival order
  // Each written slot gets the next arrival number, kept beside its entry,
  // and every delivered slot must carry the number after the one delivered
  // before it. Flit sequences cannot show order, because a slot can wait at
  // the head while the 12-bit sequence wraps.
`ifndef FER_NO_ASSERT
  logic [AddrW:0] arrival_mem        [SLOT_DEPTH];
  logic [AddrW:0] arrival_next_q;
  logic [AddrW:0] arrival_read_q;
  logic [AddrW:0] arrival_out_q;
  logic [AddrW:0] last_delivered_q;
  logic           delivered_before_q;

  always_ff @(posedge clk_i) begin
    if (write_valid) arrival_mem[write_addr_q] <= arrival_next_q;
    if (read_enable) arrival_read_q <= arrival_mem[read_addr_q];
    if (stage_advance) arrival_out_q <= arrival_read_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_next_q <= '0;
      last_delivered_q <= '0;
      delivered_before_q <= 1'b0;
    end else begin
      if (write_valid) arrival_next_q <= arrival_next_q + 1'b1;
      if (delivered) begin
        delivered_before_q <= 1'b1;
        last_delivered_q   <= arrival_out_q;
      end
    end
  end

  `FER_ASSERT_IMPLY(order_kept_a, delivered,
                    arrival_out_q == (delivered_before_q ? last_delivered_q + 1'b1 : '0))
`endif

  `FER_ASSERT(no_overflow_a, held_q <= CountW'(SLOT_DEPTH))
  `FER_ASSERT(readable_within_held_a, readable_q <= held_q)
  `FER_ASSERT(held_matches_classes_a, class_held_sum == HeldSumW'(held_q))
  `FER_ASSERT_IMPLY(write_done_before_verdict_a, verdict_valid_i, remaining_q == '0)
  `FER_ASSERT_IMPLY(verdict_spacing_a, verdict_valid_i, ##1 !verdict_valid_i [* 3])
  `FER_ASSERT_IMPLY(no_read_when_empty_a, read_enable, held_q != '0)
  `FER_ASSERT_HOLD(media_req_hold_a, media_req_valid_o, media_req_ready_i, {
                   media_req_class_o, media_req_data_o, media_req_meta_o, media_req_seq_o})
  `FER_ASSERT_HOLD(commit_hold_a, commit_valid_o, commit_ready_i, {commit_seq_o, commit_fence_o,
                                                                   commit_cold_o})
  `FER_ASSERT_IMPLY(no_slot_after_fence_a, fence_shown_q || (commit_valid_o && commit_fence_o),
                    !delivered)

endmodule
