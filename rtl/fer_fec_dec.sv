`include "fer_assert.svh"

module fer_fec_dec
  import fer_pkg::*;
  import fer_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     beat_valid_i,
    input logic      [BeatBits-1:0] beat_data_i,
    input logic      [BeatIdxW-1:0] beat_idx_i,
    input lane_map_t                beat_map_i,

    output logic                       flit_valid_o,
    output logic        [FlitBits-1:0] flit_data_o,
    output logic                       flit_uncorrectable_o,
    output dec_report_t                report_o
);

  localparam int unsigned LastBeat = BeatsPerFlit - 1;
  localparam int unsigned NarrowLanes = MaxLanes / 2;

  localparam logic [SyndromeBits-1:0][BeatCwBits-1:0] SyndromeMasks = syndrome_beat_masks();
  localparam gf_table_t InvTable = gf_inv_table();
  localparam gf_table_t ExpTable = gf_exp_table();

  typedef logic [CwCheckSymbols-1:0][7:0] syndrome_t;
  typedef logic [CwSymbols-1:0][NumCodewords-1:0][7:0] flit_symbols_t;

  // accumulation, control
  logic                                            last_beat;
  logic          [    BeatIdxW-1:0]                next_idx_q;
  logic                                            decode_q;
  logic                                            out_valid_q;

  // accumulation, datapath
  logic          [BeatsPerFlit-1:0][ BeatBits-1:0] flit_q;
  syndrome_t     [NumCodewords-1:0]                syndrome_d;
  syndrome_t     [NumCodewords-1:0]                syndrome_q;
  logic          [             3:0]                map_lanes;
  lane_map_t                                       map_q;
  logic                                            narrow_q;

  // correction
  logic          [    MaxLanes-1:0][  LaneIdW-1:0] lane_of;
  logic          [NumCodewords-1:0][CwSymbols-1:0] hit;
  logic          [NumCodewords-1:0]                correct;
  flit_symbols_t                                   flit_symbols;
  flit_symbols_t                                   corrected;
  dec_report_t                                     report_d;
  dec_report_t                                     report_q;
  logic          [    FlitBits-1:0]                flit_out_q;
  logic                                            uncorrectable_d;
  logic                                            uncorrectable_q;

  assign last_beat = beat_valid_i && (beat_idx_i == BeatIdxW'(LastBeat));
  assign map_lanes = map_width(beat_map_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_idx_q <= '0;
      decode_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (beat_valid_i) next_idx_q <= beat_idx_i + 1'b1;
      decode_q <= last_beat;
      out_valid_q <= decode_q;
    end
  end

  // syndromes by horner over beats, S_k(new) = S_k * alpha^(8k) + beat term
  always_comb begin
    logic [BeatCwBits-1:0] symbols;
    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      for (int q = 0; q < int'(BeatSymbols); q++) begin
        symbols[8*q+:8] = beat_data_i[8*(NumCodewords*q+cw)+:8];
      end
      for (int k = 0; k < int'(CwCheckSymbols); k++) begin
        for (int out_bit = 0; out_bit < 8; out_bit++) begin
          syndrome_d[cw][k][out_bit] = ^(symbols & SyndromeMasks[8*k+out_bit]);
        end
        if (beat_idx_i != '0) begin
          syndrome_d[cw][k] ^= gf_mul(syndrome_q[cw][k], ExpTable[BeatSymbols*k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      syndrome_q <= syndrome_d;
      flit_q[beat_idx_i] <= beat_data_i;
      map_q <= beat_map_i;
      narrow_q <= (map_lanes == 4'(NarrowLanes));
    end
  end

  // logical to physical lane, the k-th set bit of the map
  always_comb begin
    logic [LaneIdW-1:0] count;
    lane_of = '0;
    count   = '0;
    for (int lane = 0; lane < int'(MaxLanes); lane++) begin
      if (map_q[lane]) begin
        lane_of[count] = LaneIdW'(lane);
        count = count + 1'b1;
      end
    end
  end

  // single-symbol correction, locator S1/S0 matched against alpha^(31-p)
  assign flit_symbols = flit_symbols_t'(flit_q);

  always_comb begin
    gf_t s0;
    gf_t s1;
    gf_t s2;
    gf_t locator;
    logic all_zero;
    logic all_nonzero;
    logic consistent;
    logic [SymPosW-1:0] position;
    logic [LaneIdW-1:0] logical;

    corrected = flit_symbols;
    report_d  = '0;
    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      s0 = syndrome_q[cw][0];
      s1 = syndrome_q[cw][1];
      s2 = syndrome_q[cw][2];
      all_zero = (s0 == '0) && (s1 == '0) && (s2 == '0);
      all_nonzero = (s0 != '0) && (s1 != '0) && (s2 != '0);
      consistent = gf_mul(s1, s1) == gf_mul(s0, s2);
      locator = gf_mul(s1, InvTable[s0]);

      position = '0;
      for (int p = 0; p < int'(CwSymbols); p++) begin
        hit[cw][p] = (locator == ExpTable[CwSymbols-1-p]);
        if (hit[cw][p]) position |= SymPosW'(p);
      end
      correct[cw] = all_nonzero && consistent && (|hit[cw]);

      for (int p = 0; p < int'(CwSymbols); p++) begin
        if (correct[cw] && hit[cw][p]) corrected[p][cw] = flit_symbols[p][cw] ^ s0;
      end

      logical = narrow_q ? {1'b0, position[1:0]} : position[LaneIdW-1:0];
      report_d.syndrome[cw] = syndrome_q[cw];
      if (all_zero) begin
        report_d.status[cw] = CW_CLEAN;
      end else if (correct[cw]) begin
        report_d.status[cw] = CW_CORRECTED;
        report_d.position[cw] = position;
        report_d.lane[cw] = lane_of[logical];
      end else begin
        report_d.status[cw] = CW_UNCORRECTABLE;
      end
    end

    uncorrectable_d = 1'b0;
    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      if (report_d.status[cw] == CW_UNCORRECTABLE) uncorrectable_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_q) begin
      flit_out_q <= FlitBits'(corrected);
      report_q <= report_d;
      uncorrectable_q <= uncorrectable_d;
    end
  end

  assign flit_valid_o = out_valid_q;
  assign flit_data_o = flit_out_q;
  assign flit_uncorrectable_o = uncorrectable_q;
  assign report_o = report_q;

  // assertions
  `FER_ASSERT_KNOWN(valid_known_a, {beat_valid_i, flit_valid_o})
  // the framer may abandon a flit after losing alignment and restart at beat 0
  `FER_ASSERT_IMPLY(beat_order_a, beat_valid_i, beat_idx_i == next_idx_q || beat_idx_i == '0)
  `FER_ASSERT_IMPLY(map_stable_a, beat_valid_i && beat_idx_i != '0, beat_map_i == map_q)
  `FER_ASSERT_IMPLY(map_width_a, beat_valid_i,
                    map_lanes == 4'(MaxLanes) || map_lanes == 4'(NarrowLanes))
  `FER_ASSERT(latency_a, last_beat |-> ##2 flit_valid_o)
  `FER_ASSERT(no_early_flit_a, flit_valid_o |-> $past(last_beat, 2))
  for (genvar cw = 0; cw < NumCodewords; cw++) begin : g_report_check
    `FER_ASSERT_IMPLY(hit_onehot_a, decode_q, $onehot0(hit[cw]))
    `FER_ASSERT_IMPLY(status_legal_a, flit_valid_o, report_o.status[cw] != 2'd3)
    `FER_ASSERT_IMPLY(clean_zero_a, flit_valid_o && report_o.status[cw] == CW_CLEAN,
                      report_o.syndrome[cw] == '0)
    `FER_ASSERT_IMPLY(flag_set_a, flit_valid_o && report_o.status[cw] == CW_UNCORRECTABLE,
                      flit_uncorrectable_o)
    `FER_ASSERT_IMPLY(located_a, flit_valid_o && report_o.status[cw] != CW_CORRECTED,
                      report_o.position[cw] == '0 && report_o.lane[cw] == '0)
  end
  `FER_COVER(corrected_c, flit_valid_o && report_o.status[0] == CW_CORRECTED)
  `FER_COVER(back_to_back_c, decode_q && beat_valid_i)

endmodule
