`include "fer_assert.svh"

module fer_fec_enc
  import fer_pkg::*;
  import fer_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                flit_valid_i,
    output logic                flit_ready_o,
    input  logic [FlitBits-1:0] flit_data_i,

    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output logic [BeatBits-1:0] beat_data_o,
    output logic [BeatIdxW-1:0] beat_idx_o
);

  localparam int unsigned LastBeat = BeatsPerFlit - 1;
  localparam int unsigned LastBeatBit = LastBeat * BeatBits;
  localparam int unsigned TailBits = CrcBit - LastBeatBit;
  localparam int unsigned CrcSymbol = CwDataSymbols - 1;
  localparam int unsigned FirstCrcCw = CrcByte % NumCodewords;

  localparam logic [CrcW-1:0][CrcCoverBits-1:0] CrcMasks = crc32_masks();
  localparam logic [CrcW-1:0] CrcConstant = crc32_constant();
  localparam logic [CheckBits-1:0][CwDataBits-1:0] ParityMasks = rs_parity_masks();

  typedef logic [NumCodewords-1:0][CheckBits-1:0] check_t;

  // control
  logic                                               busy_q;
  logic   [      BeatIdxW-1:0]                        beat_idx_q;
  logic                                               calc_crc_q;
  logic                                               calc_check_q;
  logic                                               beat_take;
  logic                                               last_take;
  logic                                               flit_take;

  // datapath
  logic   [  CrcCoverBits-1:0]                        flit_q;
  logic   [  BeatsPerFlit-1:0][        CrcW-1:0]      crc_part_d;
  logic   [  BeatsPerFlit-1:0][        CrcW-1:0]      crc_part_q;
  check_t                                             parity_d;
  check_t                                             parity_q;
  logic   [          CrcW-1:0]                        crc_d;
  logic   [          CrcW-1:0]                        crc_q;
  logic   [CwCheckSymbols-1:0][NumCodewords-1:0][7:0] check_d;
  logic   [CwCheckSymbols-1:0][NumCodewords-1:0][7:0] check_q;

  // the packer leaves the crc and check bytes zero
  logic                                               unused_flit_tail;
  assign unused_flit_tail = ^flit_data_i[FlitBits-1:CrcBit];

  // handshakes
  assign beat_take = beat_valid_o && beat_ready_i;
  assign last_take = beat_take && (beat_idx_q == BeatIdxW'(LastBeat));
  assign flit_ready_o = !busy_q || last_take;
  assign flit_take = flit_valid_i && flit_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beat_idx_q <= '0;
      calc_crc_q <= 1'b0;
      calc_check_q <= 1'b0;
    end else begin
      calc_crc_q   <= flit_take;
      calc_check_q <= calc_crc_q;

      if (flit_take) begin
        busy_q <= 1'b1;
        beat_idx_q <= '0;
      end else begin
        if (last_take) busy_q <= 1'b0;
        if (beat_take) beat_idx_q <= beat_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_take) flit_q <= flit_data_i[CrcCoverBits-1:0];
  end

  // stage one, crc per beat and parity of the data symbols
  always_comb begin
    logic [CwDataBits-1:0] symbols;
    for (int beat = 0; beat < int'(BeatsPerFlit); beat++) begin
      for (int out_bit = 0; out_bit < int'(CrcW); out_bit++) begin
        if (beat < int'(LastBeat)) begin
          crc_part_d[beat][out_bit] = ^(flit_q[BeatBits*beat+:BeatBits] &
                                        CrcMasks[out_bit][BeatBits*beat+:BeatBits]);
        end else begin
          crc_part_d[beat][out_bit] = ^(flit_q[LastBeatBit+:TailBits] &
                                        CrcMasks[out_bit][LastBeatBit+:TailBits]);
        end
      end
    end

    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      for (int p = 0; p < int'(CwDataSymbols); p++) begin
        if (NumCodewords * p + cw < CrcCoverBytes) begin
          symbols[8*p+:8] = flit_q[8*(NumCodewords*p+cw)+:8];
        end else begin
          symbols[8*p+:8] = '0;
        end
      end
      for (int out_bit = 0; out_bit < int'(CheckBits); out_bit++) begin
        parity_d[cw][out_bit] = ^(symbols & ParityMasks[out_bit]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_crc_q) begin
      crc_part_q <= crc_part_d;
      parity_q   <= parity_d;
    end
  end

  // stage two, crc and its share of the parity of codewords 4 to 7
  always_comb begin
    crc_d = CrcConstant;
    for (int beat = 0; beat < int'(BeatsPerFlit); beat++) crc_d ^= crc_part_q[beat];

    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      for (int q = 0; q < int'(CwCheckSymbols); q++) begin
        for (int out_bit = 0; out_bit < 8; out_bit++) begin
          check_d[q][cw][out_bit] = parity_q[cw][8*q+out_bit];
          if (cw >= int'(FirstCrcCw)) begin
            check_d[q][cw][out_bit] ^= ^(crc_d[8*(cw-FirstCrcCw)+:8] &
                                         ParityMasks[8*q+out_bit][8*CrcSymbol+:8]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_check_q) begin
      crc_q   <= crc_d;
      check_q <= check_d;
    end
  end

  // beats out
  // Beat 3 leaves three cycles after the flit is taken at the earliest, by
  // which time both calculation stages have settled.
  assign beat_valid_o = busy_q;
  assign beat_idx_o   = beat_idx_q;

  always_comb begin
    beat_data_o = {check_q, crc_q, flit_q[LastBeatBit+:TailBits]};
    for (int beat = 0; beat < int'(LastBeat); beat++) begin
      if (beat_idx_q == BeatIdxW'(beat)) beat_data_o = flit_q[BeatBits*beat+:BeatBits];
    end
  end

  // assertions
  `FER_ASSERT_KNOWN(ctl_known_a, {flit_ready_o, beat_valid_o})
  // the packer keeps binding slots and returns until the flit is taken, so
  // only the offer itself must hold
  `FER_ASSERT(flit_offer_held_a, flit_valid_i && !flit_ready_o |=> flit_valid_i)
  `FER_ASSERT_HOLD(beat_hold_a, beat_valid_o, beat_ready_i, {beat_idx_o, beat_data_o})
  `FER_ASSERT(first_beat_a, flit_take |=> beat_valid_o && beat_idx_o == '0)
  `FER_ASSERT(beat_order_a, beat_take && !last_take |=> beat_idx_o == $past(beat_idx_o) + 1'b1)
  `FER_ASSERT(flit_end_a, last_take && !flit_take |=> !beat_valid_o)
  `FER_ASSERT_IMPLY(check_settled_a, beat_valid_o && beat_idx_o == BeatIdxW'(LastBeat),
                    !calc_crc_q && !calc_check_q)
  `FER_COVER(back_to_back_c, flit_take && last_take)
  `FER_COVER(stall_last_c, beat_valid_o && !beat_ready_i && beat_idx_o == BeatIdxW'(LastBeat))

endmodule
