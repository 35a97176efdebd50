module fer_rx_unpack_props
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128,
    parameter int unsigned DELIVER_BOUND = 4,
    localparam int unsigned AddrW = $clog2(SLOT_DEPTH),
    localparam int unsigned CountW = $clog2(SLOT_DEPTH + 1),
    localparam int unsigned EntryW = SeqW + ClassW + SlotBits
) (
    input logic clk_i,
    input logic rst_ni,

    // chosen by the solver
    input logic       pick_i,
    input logic [1:0] pick_slot_i,

    input link_state_e                                link_state_i,
    input rx_verdict_t                                verdict_i,
    input slot_t       [    NumSlots-1:0]             slots_i,
    input logic                                       media_req_valid_o,
    input logic                                       media_req_ready_i,
    input logic        [      ClassW-1:0]             media_req_class_o,
    input logic        [SlotDataBits-1:0]             media_req_data_o,
    input logic        [SlotMetaBits-1:0]             media_req_meta_o,
    input logic        [        SeqW-1:0]             media_req_seq_o,
    input logic                                       commit_valid_o,
    input logic                                       commit_ready_i,
    input logic        [        SeqW-1:0]             commit_seq_o,
    input logic                                       commit_fence_o,
    input logic                                       commit_cold_o,
    input logic                                       fence_req_i,
    input logic                                       take,
    input logic        [    NumSlots-1:0]             take_mask,
    input logic        [      CountW-1:0]             take_total,
    input logic        [    NumSlots-1:0]             remaining_q,
    input logic        [    NumSlots-1:0]             write_select,
    input logic                                       write_valid,
    input logic        [       AddrW-1:0]             write_addr_q,
    input logic        [       AddrW-1:0]             read_addr_q,
    input logic                                       read_enable,
    input logic                                       written_q,
    input logic        [      CountW-1:0]             readable_q,
    input logic        [      CountW-1:0]             held_q,
    input logic                                       staged_q,
    input logic                                       stage_advance,
    input logic                                       delivered,
    input logic        [    NumSlots-1:0][ClassW-1:0] flit_class_q,
    input seq_t                                       flit_seq_q,
    input logic        [      EntryW-1:0]             out_q,
    input logic        [      EntryW-1:0]             read_entry,
    input credit_t     [  NumClasses-1:0]             class_held,
    input logic        [      EntryW-1:0]             ram_i            [SLOT_DEPTH]
);

  localparam int unsigned ClassBit = SlotBits;

  logic                tracking;
  logic [  CountW-1:0] ahead;
  logic [  CountW-1:0] outstanding;
  logic [NumSlots-1:0] tracked_slot;
  logic                in_write;
  logic                in_ram;
  logic                in_stage;
  logic                in_out;
  logic [   AddrW-1:0] tracked_addr;
  logic [  EntryW-1:0] tracked_entry;

  fer_rx_unpack_track #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pick_i         (pick_i),
      .pick_slot_i    (pick_slot_i),
      .take_i         (take),
      .take_mask_i    (take_mask),
      .hdr_i          (verdict_i.hdr),
      .slots_i        (slots_i),
      .delivered_i    (delivered),
      .write_addr_i   (write_addr_q),
      .write_select_i (write_select),
      .write_valid_i  (write_valid),
      .read_addr_i    (read_addr_q),
      .read_enable_i  (read_enable),
      .stage_advance_i(stage_advance),
      .tracking_o     (tracking),
      .ahead_o        (ahead),
      .outstanding_o  (outstanding),
      .slot_o         (tracked_slot),
      .in_write_o     (in_write),
      .in_ram_o       (in_ram),
      .in_stage_o     (in_stage),
      .in_out_o       (in_out),
      .addr_o         (tracked_addr),
      .entry_o        (tracked_entry)
  );

  // history
  logic [EntryW-1:0] media_entry;
  logic              fence_raised_q;
  logic [       3:0] head_wait_q;
  logic              stalled_q;
  logic [EntryW-1:0] media_entry_q;
  logic              commit_stalled_q;
  logic [  SeqW+1:0] commit_q;

  assign media_entry = {media_req_seq_o, media_req_class_o, media_req_meta_o, media_req_data_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_raised_q <= 1'b0;
      head_wait_q <= '0;
      stalled_q <= 1'b0;
      commit_stalled_q <= 1'b0;
    end else begin
      fence_raised_q <= fence_req_i && (fence_raised_q || (commit_valid_o && commit_fence_o));
      if (!tracking || ahead != '0 || delivered) head_wait_q <= '0;
      else if (media_req_ready_i && head_wait_q != '1) head_wait_q <= head_wait_q + 4'd1;
      stalled_q <= media_req_valid_o && !media_req_ready_i;
      commit_stalled_q <= commit_valid_o && !commit_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    media_entry_q <= media_entry;
    commit_q <= {commit_seq_o, commit_fence_o, commit_cold_o};
  end

  // ram contents in the queue, by class
  logic [NumClasses:0][CountW-1:0] queued_class;
  logic [CountW+1:0] held_sum;
  logic [CountW-1:0] in_ram_count;

  always_comb begin
    queued_class = '0;
    in_ram_count = readable_q + CountW'(written_q);
    for (int addr = 0; addr < SLOT_DEPTH; addr++) begin
      logic queued;
      queued = CountW'(AddrW'(AddrW'(addr) - read_addr_q)) < in_ram_count;
      for (int c = 0; c <= NumClasses; c++) begin
        if (queued && ram_i[addr][ClassBit+:ClassW] == ClassW'(c)) queued_class[c] += CountW'(1);
      end
    end
    held_sum = '0;
    for (int c = 0; c < NumClasses; c++) held_sum += (CountW + 2)'(class_held[c]);
    for (int c = 0; c <= NumClasses; c++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (remaining_q[slot] && flit_class_q[slot] == ClassW'(c)) queued_class[c] += CountW'(1);
      end
      if (staged_q && read_entry[ClassBit+:ClassW] == ClassW'(c)) queued_class[c] += CountW'(1);
      if (media_req_valid_o && media_req_class_o == ClassW'(c)) queued_class[c] += CountW'(1);
    end
  end

  // the tracked slot's place in the pipeline
  logic [  CountW-1:0] ahead_expected;
  logic [NumSlots-1:0] lower_slots;

  always_comb begin
    lower_slots = tracked_slot - NumSlots'(1);
    ahead_expected = '0;
    if (!in_out) ahead_expected += CountW'(media_req_valid_o);
    if (!in_stage && !in_out) ahead_expected += CountW'(staged_q);
    if (in_ram) ahead_expected += CountW'(AddrW'(tracked_addr - read_addr_q));
    if (in_write) begin
      ahead_expected += in_ram_count;
      for (int slot = 0; slot < NumSlots; slot++) begin
        ahead_expected += CountW'(remaining_q[slot] && lower_slots[slot]);
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    always_comb begin
      if (rst_ni) class_held_counts : assert (class_held[c] == credit_t'(queued_class[c]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // order, nothing lost or duplicated
      tracked_leaves_in_order :
      assert (!(tracking && delivered && ahead == '0) || media_entry == tracked_entry);
      // progress with ready high
      tracked_leaves_in_time : assert (head_wait_q <= 4'(DELIVER_BOUND));

      // buffer bounds
      no_overflow : assert (held_q <= CountW'(SLOT_DEPTH));
      held_counts_slots : assert (held_q == outstanding);
      held_by_class : assert (held_sum == (CountW + 2)'(held_q));
      no_reserved_class : assert (queued_class[NumClasses] == '0);
      pipeline_sum :
      assert ((CountW + 2)'(held_q) == (CountW + 2)'(readable_q) + (CountW + 2)'(written_q)
              + (CountW + 2)'($countones(
          remaining_q
      )) + (CountW + 2)'(staged_q) + (CountW + 2)'(media_req_valid_o));
      pointers_agree : assert (write_addr_q == read_addr_q + AddrW'(in_ram_count));

      // fence
      fence_after_writes :
      assert (!(commit_valid_o && commit_fence_o) || (outstanding == '0 && remaining_q == '0));
      fence_keeps_empty : assert (!fence_raised_q || outstanding == '0);
      nothing_after_fence :
      assert (!(fence_raised_q || (commit_valid_o && commit_fence_o)) || !delivered);

      // handshakes
      media_req_holds : assert (!stalled_q || (media_req_valid_o && media_entry == media_entry_q));
      commit_holds :
      assert (!commit_stalled_q || (commit_valid_o
                                    && {commit_seq_o, commit_fence_o, commit_cold_o} == commit_q));

      // proof invariants
      one_stage : assert (!tracking || $countones({in_write, in_ram, in_stage, in_out}) == 1);
      idle_stages : assert (tracking || {in_write, in_ram, in_stage, in_out} == '0);
      tracked_place : assert (!tracking || ahead == ahead_expected);
      tracked_writing :
      assert (!in_write || ((remaining_q & tracked_slot) != '0 && $countones(
          tracked_slot
      ) == 1 && {flit_seq_q, flit_class_q[$clog2(
          tracked_slot
      )], slots_i[$clog2(
          tracked_slot
      )]} == tracked_entry));
      tracked_in_ram :
      assert (!in_ram || (ram_i[tracked_addr] == tracked_entry
                          && AddrW'(tracked_addr - read_addr_q) < in_ram_count));
      tracked_staged : assert (!in_stage || (staged_q && read_entry == tracked_entry));
      tracked_out : assert (!in_out || (media_req_valid_o && media_entry == tracked_entry));
      first_written_at_verdict : assert (!remaining_q[0]);
      head_never_waits_to_write : assert (!(in_write && ahead == '0));
      head_written :
      assert (!(in_ram && ahead == '0) || (head_wait_q <= 4'd2
                             && tracked_addr == read_addr_q && (readable_q != '0 || written_q)
                             && (readable_q != '0 || head_wait_q <= 4'd1)));
      head_staged : assert (!(in_stage && ahead == '0) || head_wait_q <= 4'd3);
      head_out : assert (!(in_out && ahead == '0) || head_wait_q <= 4'd4);
      head_wait_only_at_head : assert (head_wait_q == '0 || (tracking && ahead == '0));
    end
  end

endmodule

bind fer_rx_unpack fer_rx_unpack_props #(
    .SLOT_DEPTH(SLOT_DEPTH)
) u_unpack_props (
    .*,
    .pick_i(),
    .pick_slot_i(),
    .ram_i(u_buffer.g_flops.mem_q)
);
