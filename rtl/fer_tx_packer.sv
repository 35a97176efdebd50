`include "fer_assert.svh"

module fer_tx_packer
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // media response stream
    input  logic                    media_rsp_valid_i,
    output logic                    media_rsp_ready_o,
    input  logic [      ClassW-1:0] media_rsp_class_i,
    input  logic [SlotDataBits-1:0] media_rsp_data_i,
    input  logic [SlotMetaBits-1:0] media_rsp_meta_i,

    // flit to the encoder
    output logic                flit_valid_o,
    input  logic                flit_ready_i,
    output logic [FlitBits-1:0] flit_data_o,
    input  logic [    DueW-1:0] flit_due_i,

    // containment
    input link_state_e                  link_state_i,
    input logic                         send_control_i,
    input resync_msg_t                  resync_msg_i,
    input logic                         discard_i,
    input logic                         credit_load_i,
    input credit_t     [NumClasses-1:0] credit_grant_i,

    // credit returns from the partner
    input logic                                     credit_return_valid_i,
    input logic [NumClasses-1:0][CreditReturnW-1:0] credit_return_i,

    // credit returns to the partner
    input  credit_t [NumClasses-1:0]                    return_pending_i,
    output logic                                        return_take_o,
    output logic    [NumClasses-1:0][CreditReturnW-1:0] return_count_o,

    // reconfiguration message
    input rcfg_op_e  rcfg_op_i,
    input lane_map_t rcfg_map_i,
    input seq_t      rcfg_seq_i,

    // status
    output seq_t                       tx_seq_o,
    output logic                       flit_sent_o,
    output flit_hdr_t                  flit_sent_hdr_o,
    output logic                       discarded_o,
    output credit_t   [NumClasses-1:0] tx_credit_o
);

  localparam int unsigned SlotCountW = 2;
  localparam int unsigned HdrBits = $bits(flit_hdr_t);
  localparam int unsigned LinkCtlBits = $bits(link_ctl_t);
  localparam int unsigned ResyncBits = $bits(resync_msg_t);
  localparam int unsigned SlotAreaBits = NumSlots * SlotBits;
  localparam int unsigned CreditSumW = CreditW + 1;
  localparam logic [CreditSumW-1:0] CreditMax = CreditSumW'(256);
  localparam logic [CreditReturnW-1:0] ReturnMax = '1;

  // A slot accepted with its flit due in at most four cycles has its first
  // word on the pins within six, counting one PHY gap and the framer's output
  // register. With the boundary cycle included this still opens three cycles
  // per flit at x4.
  localparam logic [DueW-1:0] AcceptDueMax = DueW'(4);

  typedef struct packed {
    logic [ClassW-1:0] slot_class;
    slot_t             slot;
  } staged_slot_t;

  // running flag, keeps both handshakes closed in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign flit_valid_o = running_q;

  logic flit_take;
  assign flit_take = flit_valid_o && flit_ready_i;

  // framer position
  // The encoder takes a flit before the framer has started it, and until the
  // framer takes its beat 0 the due count still refers to that flit. A rise
  // of the due count marks that beat 0, because the count only ever falls
  // while one flit is awaited.
  logic [DueW-1:0] due_q;
  logic            flit_held_q;
  logic            flit_held;

  assign flit_held = flit_held_q && !(flit_due_i > due_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q       <= '0;
      flit_held_q <= 1'b0;
    end else begin
      due_q       <= flit_due_i;
      flit_held_q <= flit_take || flit_held;
    end
  end

  // staging for the next flit
  staged_slot_t [NumSlots-1:0] staged_q;
  logic [SlotCountW-1:0] staged_count_q;

  // accept window
  logic window_open;
  assign window_open = running_q && !flit_held && (flit_due_i <= AcceptDueMax) &&
      !send_control_i && (link_state_i == LINK_ACTIVE) &&
      (staged_count_q < SlotCountW'(NumSlots));

  // credit of the offered class, as the load leaves it
  credit_t [NumClasses-1:0] credit_q;
  credit_t head_credit;

  always_comb begin
    head_credit = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (media_rsp_class_i == ClassW'(c)) begin
        head_credit = credit_load_i ? credit_grant_i[c] : credit_q[c];
      end
    end
  end

  logic rsp_fire;
  logic slot_accept;
  logic slot_discard;

  assign media_rsp_ready_o = running_q && (discard_i || (window_open && (head_credit != '0)));
  assign rsp_fire = media_rsp_valid_i && media_rsp_ready_o;
  assign slot_accept = rsp_fire && !discard_i;
  assign slot_discard = rsp_fire && discard_i;

  staged_slot_t incoming;
  assign incoming.slot_class = media_rsp_class_i;
  assign incoming.slot.data  = media_rsp_data_i;
  assign incoming.slot.meta  = media_rsp_meta_i;

  // flit type and slot binding
  // A slot accepted in the boundary cycle goes straight into the flit being
  // taken, so the window reaches the boundary.
  logic make_control;
  logic make_payload;
  logic [SlotCountW-1:0] slot_count;
  logic [NumSlots-1:0] slot_used;
  slot_t [NumSlots-1:0] slot_out;
  logic [NumSlots-1:0][ClassW-1:0] slot_class_out;

  assign make_control = send_control_i;
  assign slot_count   = staged_count_q + SlotCountW'(slot_accept);
  assign make_payload = !make_control && !discard_i && (slot_count != '0);

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_used[k] = make_payload && (SlotCountW'(k) < slot_count);
      slot_out[k] = '0;
      slot_class_out[k] = '0;
      if (slot_used[k]) begin
        if (SlotCountW'(k) < staged_count_q) begin
          slot_out[k] = staged_q[k].slot;
          slot_class_out[k] = staged_q[k].slot_class;
        end else begin
          slot_out[k] = incoming.slot;
          slot_class_out[k] = incoming.slot_class;
        end
      end
    end
  end

  // header
  seq_t seq_q;
  flit_hdr_t hdr;

  always_comb begin
    hdr = '0;
    hdr.slot_class = slot_class_out;
    hdr.slot_valid = slot_used;
    hdr.viral = 1'b0;
    hdr.seq = seq_q;
    if (make_control) begin
      hdr.ftype = FLIT_CONTROL;
    end else if (make_payload) begin
      hdr.ftype = FLIT_PAYLOAD;
    end else begin
      hdr.ftype = FLIT_NOP;
    end
  end

  // link control
  link_ctl_t link_ctl;

  always_comb begin
    link_ctl = '0;
    link_ctl.switch_seq = rcfg_seq_i;
    link_ctl.lane_map = rcfg_map_i;
    link_ctl.opcode = rcfg_op_i;
    for (int c = 0; c < NumClasses; c++) begin
      if (make_control) begin
        link_ctl.credit_return[c] = '0;
      end else if (return_pending_i[c] > credit_t'(ReturnMax)) begin
        link_ctl.credit_return[c] = ReturnMax;
      end else begin
        link_ctl.credit_return[c] = CreditReturnW'(return_pending_i[c]);
      end
    end
  end

  assign return_take_o  = flit_take && !make_control;
  assign return_count_o = link_ctl.credit_return;

  // control flit slot area
  resync_msg_t resync;

  always_comb begin
    resync = resync_msg_i;
    resync.next_seq = seq_q + seq_t'(1);
  end

  // flit assembly, bytes 228 to 255 left zero for the encoder
  always_comb begin
    flit_data_o = '0;
    flit_data_o[HdrBit+:HdrBits] = hdr;
    flit_data_o[LinkCtlBit+:LinkCtlBits] = link_ctl;
    if (make_control) begin
      flit_data_o[SlotAreaBit+:ResyncBits] = resync;
    end else begin
      flit_data_o[SlotAreaBit+:SlotAreaBits] = slot_out;
    end
  end

  // staging update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_count_q <= '0;
    end else if (discard_i || (flit_take && !make_control)) begin
      staged_count_q <= '0;
    end else if (slot_accept) begin
      staged_count_q <= staged_count_q + SlotCountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSlots; k++) begin
      if (slot_accept && !flit_take && (staged_count_q == SlotCountW'(k))) begin
        staged_q[k] <= incoming;
      end
    end
  end

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (flit_take) begin
      seq_q <= seq_q + seq_t'(1);
    end
  end

  assign tx_seq_o = seq_q;
  assign flit_sent_o = flit_take;
  assign flit_sent_hdr_o = hdr;

  // transmit credits
  // A load replaces the count and drops a return of the same cycle, and a take
  // of that cycle comes off the loaded value.
  logic [NumClasses-1:0][CreditSumW-1:0] credit_base;
  logic [NumClasses-1:0] credit_take;
  credit_t [NumClasses-1:0] credit_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      credit_take[c] = slot_accept && (media_rsp_class_i == ClassW'(c));
      if (credit_load_i) begin
        credit_base[c] = CreditSumW'(credit_grant_i[c]);
      end else if (credit_return_valid_i) begin
        credit_base[c] = CreditSumW'(credit_q[c]) + CreditSumW'(credit_return_i[c]);
      end else begin
        credit_base[c] = CreditSumW'(credit_q[c]);
      end
      credit_d[c] = CreditW'(credit_base[c] - CreditSumW'(credit_take[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign tx_credit_o = credit_q;

  // discard events
  logic discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discarded_q <= 1'b0;
    end else begin
      discarded_q <= slot_discard;
    end
  end

  assign discarded_o = discarded_q;

  // media stream
  `FER_ASSERT_HOLD(media_rsp_hold_a, media_rsp_valid_i, media_rsp_ready_o, {
                   media_rsp_class_i, media_rsp_data_i, media_rsp_meta_i})
  `FER_ASSERT_IMPLY(media_rsp_class_valid_a, media_rsp_valid_i, media_rsp_class_i != CLASS_RSVD)
  `FER_ASSERT_KNOWN(media_rsp_ready_known_a, media_rsp_ready_o)
  `FER_ASSERT_IMPLY(accept_has_credit_a, slot_accept, head_credit != '0)
  `FER_ASSERT_IMPLY(accept_in_window_a, slot_accept, window_open)

  // credits
  for (genvar c = 0; c < NumClasses; c++) begin : g_credit_assert
    `FER_ASSERT(credit_no_underflow_a, !(credit_take[c] && (credit_base[c] == '0)))
    `FER_ASSERT(credit_at_most_max_a, credit_base[c] <= CreditMax)
  end

  // slots and sequence
  `FER_ASSERT_IMPLY(at_most_three_slots_a, slot_accept, staged_count_q < SlotCountW'(NumSlots))
  `FER_ASSERT(slots_valid_first_a, hdr.slot_valid inside {3'b000, 3'b001, 3'b011, 3'b111})
  `FER_ASSERT(seq_steps_per_flit_a, flit_take |=> tx_seq_o == $past(tx_seq_o) + seq_t'(1))
  `FER_ASSERT(seq_holds_between_flits_a, !flit_take |=> $stable(tx_seq_o))
  `FER_ASSERT_IMPLY(no_payload_in_discard_a, discard_i, hdr.ftype != FLIT_PAYLOAD)
  `FER_ASSERT_IMPLY(flit_not_taken_while_held_a, flit_take, !flit_held_q)

  `FER_COVER(slot_into_taken_flit_c, slot_accept && flit_take)
  `FER_COVER(staging_full_c, staged_count_q == SlotCountW'(NumSlots))
  `FER_COVER(load_with_take_c, credit_load_i && slot_accept)

endmodule
