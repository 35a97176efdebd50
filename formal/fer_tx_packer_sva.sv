module fer_tx_packer_sva
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                  slot_accept,
    input logic                                  flit_take,
    input logic                                  make_control,
    input logic                                  make_payload,
    input logic                                  discard_i,
    input logic      [           1:0]            staged_count_q,
    input logic      [    ClassW-1:0]            media_rsp_class_i,
    input slot_t                                 incoming_slot,
    input flit_hdr_t                             hdr,
    input slot_t     [  NumSlots-1:0]            slot_out,
    input seq_t                                  seq_q,
    input logic      [NumClasses-1:0]            credit_take,
    input logic      [NumClasses-1:0][CreditW:0] credit_base
);

  // a random slot of every few is followed
  logic                     pick_i;
  int unsigned              failures;
  int unsigned              followed;
  logic                     tracking;
  logic                     leaving;
  logic        [       1:0] index;
  logic        [ClassW-1:0] tracked_class;
  slot_t                    tracked_slot;
  logic        [       1:0] leave_index;
  logic        [ClassW-1:0] leave_class;
  slot_t                    leave_slot;

  always_ff @(posedge clk_i) pick_i <= $urandom_range(3) == 0;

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

  always_ff @(posedge clk_i) begin
    if (rst_ni && leaving) followed <= followed + 1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // every accepted slot once, in order
  tracked_in_its_flit :
  assert property (leaving |-> hdr.slot_valid[leave_index] && slot_out[leave_index] == leave_slot
                   && hdr.slot_class[leave_index] == leave_class)
  else begin
    failures++;
    $error("%m");
  end
  tracked_waits_for_payload :
  assert property (tracking && !(flit_take && make_payload) && !discard_i |=> tracking)
  else begin
    failures++;
    $error("%m");
  end

  // at most three slots a flit, valid slots first
  three_slots_at_most :
  assert property (slot_accept |-> staged_count_q < 2'(NumSlots))
  else begin
    failures++;
    $error("%m");
  end
  slots_packed_low :
  assert property (hdr.slot_valid inside {3'b000, 3'b001, 3'b011, 3'b111})
  else begin
    failures++;
    $error("%m");
  end
  no_payload_when_control :
  assert property (make_control |-> hdr.slot_valid == '0)
  else begin
    failures++;
    $error("%m");
  end

  // one sequence number a flit
  sequence_steps :
  assert property (flit_take |=> seq_q == $past(seq_q) + seq_t'(1))
  else begin
    failures++;
    $error("%m");
  end
  sequence_holds :
  assert property (!flit_take |=> $stable(seq_q))
  else begin
    failures++;
    $error("%m");
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    credit_never_negative :
    assert property (credit_take[c] |-> credit_base[c] != '0)
    else begin
      failures++;
      $error("%m");
    end
  end

endmodule

bind fer_tx_packer fer_tx_packer_sva u_packer_sva (
    .*,
    .incoming_slot(incoming.slot)
);
