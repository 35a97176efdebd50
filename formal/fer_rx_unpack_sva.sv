module fer_rx_unpack_sva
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
    input credit_t     [  NumClasses-1:0]             class_held
);

  // a random slot of every few is followed
  logic              pick_i;
  logic        [1:0] pick_slot_i;
  int unsigned       failures;
  int unsigned       followed;

  always_ff @(posedge clk_i) begin
    pick_i <= $urandom_range(3) == 0;
    pick_slot_i <= 2'($urandom_range(2));
  end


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

  logic [CountW+1:0] held_sum;

  always_comb begin
    held_sum = '0;
    for (int c = 0; c < NumClasses; c++) held_sum += (CountW + 2)'(class_held[c]);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && tracking && delivered && ahead == '0) followed <= followed + 1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // order, nothing lost or duplicated
  tracked_leaves_in_order :
  assert property (tracking && delivered && ahead == '0 |-> media_entry == tracked_entry)
  else begin
    failures++;
    $error("%m");
  end
  tracked_never_skipped :
  assert property (tracking && ahead == '0 && !delivered |=> tracking && ahead == '0)
  else begin
    failures++;
    $error("%m");
  end

  // progress with ready high
  tracked_leaves_in_time :
  assert property (head_wait_q <= 4'(DELIVER_BOUND))
  else begin
    failures++;
    $error("%m");
  end
  tracked_leaves_with_ready :
  assert property ((tracking && ahead == '0 && media_req_ready_i) [* DELIVER_BOUND + 1]
                   |-> delivered)
  else begin
    failures++;
    $error("%m");
  end

  // buffer bounds
  no_overflow :
  assert property (held_q <= CountW'(SLOT_DEPTH))
  else begin
    failures++;
    $error("%m");
  end
  held_counts_slots :
  assert property (held_q == outstanding)
  else begin
    failures++;
    $error("%m");
  end
  held_by_class :
  assert property (held_sum == (CountW + 2)'(held_q))
  else begin
    failures++;
    $error("%m");
  end

  // fence
  fence_after_writes :
  assert property (commit_valid_o && commit_fence_o |-> outstanding == '0 && remaining_q == '0)
  else begin
    failures++;
    $error("%m");
  end
  nothing_after_fence :
  assert property (fence_raised_q || (commit_valid_o && commit_fence_o) |-> !delivered)
  else begin
    failures++;
    $error("%m");
  end

  // handshakes
  media_req_holds :
  assert property (media_req_valid_o && !media_req_ready_i |=> media_req_valid_o && $stable(
      media_entry
  ))
  else begin
    failures++;
    $error("%m");
  end
  commit_holds :
  assert property (commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      {commit_seq_o, commit_fence_o, commit_cold_o}
  ))
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_rx_unpack fer_rx_unpack_sva #(.SLOT_DEPTH(SLOT_DEPTH)) u_unpack_sva (.*);
