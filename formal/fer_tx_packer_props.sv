module fer_tx_packer_props
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // chosen by the solver
    input logic pick_i,

    input logic                                            slot_accept,
    input logic                                            flit_take,
    input logic                                            make_control,
    input logic                                            make_payload,
    input logic                                            discard_i,
    input logic                                            media_rsp_ready_o,
    input logic      [           1:0]                      staged_count_q,
    input logic      [  NumSlots-1:0][ClassW+SlotBits-1:0] staged_q,
    input logic      [    ClassW-1:0]                      media_rsp_class_i,
    input slot_t                                           incoming_slot,
    input flit_hdr_t                                       hdr,
    input slot_t     [  NumSlots-1:0]                      slot_out,
    input seq_t                                            seq_q,
    input logic      [NumClasses-1:0]                      credit_take,
    input logic      [NumClasses-1:0][          CreditW:0] credit_base
);

  logic               tracking;
  logic               leaving;
  logic  [       1:0] index;
  logic  [ClassW-1:0] tracked_class;
  slot_t              tracked_slot;
  logic  [       1:0] leave_index;
  logic  [ClassW-1:0] leave_class;
  slot_t              leave_slot;

  fer_tx_packer_track u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pick_i        (pick_i),
      .slot_accept_i (slot_accept),
      .flit_payload_i(flit_take && make_payload),
      .discard_i     (discard_i),
      .staged_count_i(staged_count_q),
      .class_i       (media_rsp_class_i),
      .slot_i        (incoming_slot),
      .tracking_o    (tracking),
      .leaving_o     (leaving),
      .index_o       (index),
      .class_o       (tracked_class),
      .slot_o        (tracked_slot),
      .leave_index_o (leave_index),
      .leave_class_o (leave_class),
      .leave_slot_o  (leave_slot)
  );

  logic took_q;
  seq_t seq_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q <= 1'b0;
      seq_past_q <= '0;
    end else begin
      took_q <= flit_take;
      seq_past_q <= seq_q;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    always_comb begin
      if (rst_ni) credit_never_negative : assert (!(credit_take[c] && credit_base[c] == '0));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // every accepted slot once, in order
      tracked_in_its_flit :
      assert (!leaving || (hdr.slot_valid[leave_index] && slot_out[leave_index] == leave_slot
                           && hdr.slot_class[leave_index] == leave_class));
      // at most three slots a flit, valid slots first
      three_slots_at_most : assert (!slot_accept || staged_count_q < 2'(NumSlots));
      slots_packed_low : assert (hdr.slot_valid inside {3'b000, 3'b001, 3'b011, 3'b111});
      no_payload_when_control : assert (!make_control || hdr.slot_valid == '0);
      // one sequence number a flit
      sequence_steps :
      assert (seq_q == (took_q ? seq_past_q + seq_t'(1) : seq_past_q) && hdr.seq == seq_q);

      // proof invariants
      tracked_staged :
      assert (!tracking || (index < staged_count_q
                            && staged_q[index] == {tracked_class, tracked_slot}));
      staged_count_legal : assert (staged_count_q <= 2'(NumSlots));
    end
  end

endmodule

bind fer_tx_packer fer_tx_packer_props u_packer_props (
    .*,
    .pick_i(),
    .incoming_slot(incoming.slot)
);
