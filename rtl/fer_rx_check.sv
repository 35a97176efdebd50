`include "fer_assert.svh"

module fer_rx_check
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // corrected flit from the decoder
    input logic                       flit_valid_i,
    input logic        [FlitBits-1:0] flit_data_i,
    input logic                       flit_uncorrectable_i,
    input dec_report_t                report_i,

    input link_state_e                  link_state_i,
    input logic                         seq_load_i,
    input seq_t                         seq_load_value_i,
    input logic                         resync_held_i,
    input seq_t                         resync_next_i,
    input credit_t     [NumClasses-1:0] class_room_i,

    output logic                       verdict_valid_o,
    output rx_verdict_t                verdict_o,
    output slot_t       [NumSlots-1:0] slots_o,
    output dec_report_t                report_o,
    output seq_t                       expected_seq_o,

    output logic                                     credit_return_valid_o,
    output logic [NumClasses-1:0][CreditReturnW-1:0] credit_return_o
);

  localparam int unsigned CrcBits = fer_gf_pkg::CrcCoverBits;
  localparam int unsigned CrcChunks = 4;
  localparam int unsigned ChunkBits = CrcBits / CrcChunks;
  localparam int unsigned SlotAreaBits = NumSlots * SlotBits;
  localparam int unsigned SlotCountW = 2;
  localparam logic [CrcW-1:0][CrcBits-1:0] CrcRows = fer_gf_pkg::crc32_masks();
  localparam logic [CrcW-1:0] CrcOffset = fer_gf_pkg::crc32_constant();

  // flit capture and partial crc terms
  logic                                  check_valid_q;
  logic                                  uncorrectable_q;
  logic        [  CrcBits-1:0]           covered_q;
  logic        [     CrcW-1:0]           stored_crc_q;
  logic        [CrcChunks-1:0][CrcW-1:0] partial_crc_d;
  logic        [CrcChunks-1:0][CrcW-1:0] partial_crc_q;
  dec_report_t                           report_q;

  always_comb begin
    for (int chunk = 0; chunk < CrcChunks; chunk++) begin
      for (int crc_bit = 0; crc_bit < CrcW; crc_bit++) begin
        partial_crc_d[chunk][crc_bit] = ^(flit_data_i[chunk*ChunkBits+:ChunkBits]
                                          & CrcRows[crc_bit][chunk*ChunkBits+:ChunkBits]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= flit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_valid_i) begin
      uncorrectable_q <= flit_uncorrectable_i;
      covered_q <= flit_data_i[CrcBits-1:0];
      stored_crc_q <= flit_data_i[CrcBit+:CrcW];
      partial_crc_q <= partial_crc_d;
      report_q <= report_i;
    end
  end

  // field decode
  flit_hdr_t                                    hdr;
  link_ctl_t                                    link_ctl;
  resync_msg_t                                  resync;
  logic        [      CrcW-1:0]                 crc;
  logic        [NumClasses-1:0][SlotCountW-1:0] class_count;
  logic                                         crc_error;
  logic                                         seq_error;
  logic                                         slot_error;
  logic                                         room_error;
  logic                                         protocol_error;
  logic                                         carries_slots;

  assign hdr = flit_hdr_t'(covered_q[HdrBit+:$bits(flit_hdr_t)]);
  assign link_ctl = link_ctl_t'(covered_q[LinkCtlBit+:$bits(link_ctl_t)]);
  assign resync = resync_msg_t'(covered_q[SlotAreaBit+:$bits(resync_msg_t)]);
  assign carries_slots = hdr.ftype == FLIT_PAYLOAD;

  always_comb begin
    crc = CrcOffset;
    for (int chunk = 0; chunk < CrcChunks; chunk++) begin
      crc ^= partial_crc_q[chunk];
    end
  end

  // valid slots per class
  always_comb begin
    class_count = '0;
    slot_error  = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (hdr.slot_valid[slot]) begin
        if (hdr.slot_class[slot] == CLASS_RSVD || !carries_slots) begin
          slot_error = 1'b1;
        end else begin
          for (int class_index = 0; class_index < NumClasses; class_index++) begin
            if (hdr.slot_class[slot] == ClassW'(class_index)) begin
              class_count[class_index] += SlotCountW'(1);
            end
          end
        end
      end
    end
  end

  always_comb begin
    room_error = 1'b0;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      if (credit_t'(class_count[class_index]) > class_room_i[class_index]) begin
        room_error = 1'b1;
      end
    end
  end

  assign crc_error = crc != stored_crc_q;
  assign seq_error = link_state_i == LINK_ACTIVE && hdr.seq != expected_seq_o;
  assign protocol_error = hdr.ftype == FLIT_RSVD || link_ctl.opcode > RCFG_SWITCH
      || slot_error || room_error;

  // verdict
  rx_verdict_t verdict_d;
  dec_report_t report_out_q;
  logic        passed_crc;
  logic        delivered_q;
  seq_t        expected_q;

  always_comb begin
    verdict_d = '0;
    verdict_d.hdr = hdr;
    verdict_d.link_ctl = link_ctl;
    verdict_d.resync = resync;
    if (uncorrectable_q) begin
      verdict_d.verdict = VERDICT_UNCORRECTABLE;
    end else if (crc_error) begin
      verdict_d.verdict = VERDICT_CRC;
    end else if (seq_error) begin
      verdict_d.verdict = VERDICT_SEQ;
    end else if (protocol_error) begin
      verdict_d.verdict = VERDICT_PROTOCOL;
    end else if (hdr.viral && (hdr.ftype == FLIT_PAYLOAD || hdr.ftype == FLIT_NOP)) begin
      verdict_d.verdict = VERDICT_VIRAL;
    end else begin
      verdict_d.verdict = VERDICT_CLEAN;
    end
    // In sync the partner's first flit at its announced sequence ends resync
    // and is delivered as the first flit after it.
    verdict_d.deliver = verdict_d.verdict == VERDICT_CLEAN
        && (hdr.ftype == FLIT_PAYLOAD || hdr.ftype == FLIT_NOP)
        && (link_state_i == LINK_ACTIVE
            || (link_state_i == LINK_SYNC && resync_held_i && hdr.seq == resync_next_i));
  end

  assign passed_crc = !uncorrectable_q && !crc_error && !seq_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      delivered_q <= 1'b0;
      expected_q <= '0;
    end else begin
      verdict_valid_o <= check_valid_q;
      delivered_q <= check_valid_q && verdict_d.deliver;
      if (seq_load_i) begin
        expected_q <= seq_load_value_i;
      end else if (check_valid_q && passed_crc) begin
        expected_q <= hdr.seq + seq_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      verdict_o <= verdict_d;
      report_out_q <= report_q;
    end
  end

  // The slots come straight from the first-stage register, which holds them until
  // the next flit arrives at least four cycles later. The unpacker writes them
  // in the verdict cycle and the two after it, so no second copy is kept.
  assign slots_o = covered_q[SlotAreaBit+:SlotAreaBits];
  assign report_o = report_out_q;
  assign expected_seq_o = expected_q;
  assign credit_return_valid_o = delivered_q;
  assign credit_return_o = verdict_o.link_ctl.credit_return;

  // flits arrive at least four cycles apart
  `FER_ASSERT_IMPLY(flit_spacing_a, flit_valid_i, ##1 !flit_valid_i [* 3])
  `FER_ASSERT(verdict_latency_a, verdict_valid_o == $past(flit_valid_i, 2))
  `FER_ASSERT_IMPLY(verdict_known_a, verdict_valid_o, !$isunknown(verdict_o.verdict))
  `FER_ASSERT_IMPLY(
      verdict_encoding_a, verdict_valid_o,
      verdict_o.verdict inside {VERDICT_CLEAN, VERDICT_UNCORRECTABLE, VERDICT_CRC, VERDICT_SEQ, VERDICT_VIRAL, VERDICT_PROTOCOL})
  `FER_ASSERT_IMPLY(deliver_clean_a, verdict_valid_o && verdict_o.deliver,
                    verdict_o.verdict == VERDICT_CLEAN && verdict_o.hdr.ftype != FLIT_CONTROL)
  `FER_ASSERT_IMPLY(deliver_slots_payload_a, verdict_valid_o && verdict_o.deliver,
                    verdict_o.hdr.slot_valid == '0 || verdict_o.hdr.ftype == FLIT_PAYLOAD)
  `FER_ASSERT(credit_return_only_delivered_a,
              credit_return_valid_o == (verdict_valid_o && verdict_o.deliver))

endmodule
