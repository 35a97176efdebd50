// Transmit side as the reconfiguration unit sees it: the packer's sequence,
// the encoder's one-flit hold and the framer's markers, widths and PHY gaps.
module tb_reconfig_framer
  import fer_pkg::*;
#(
    parameter lane_map_t FULL_MAP = 8'hff
) (
    input logic      clk_i,
    input logic      rst_ni,
    input lane_map_t next_map_i,
    input int        gap_period_i,

    output lane_map_t                map_o,
    output logic                     marker_o,
    output logic      [FlitPosW-1:0] flit_pos_o,
    output logic                     flit_sent_o,
    output seq_t                     seq_o,
    output int                       distance_o
);

  // period state
  logic marker_due;
  int word_idx;
  int words_per_flit;
  logic narrow;
  lane_map_t map;

  // packer and encoder
  logic running;
  seq_t packer_seq;
  logic enc_full;
  seq_t enc_seq;
  int enc_beat;
  logic skipping;

  // what each marker carried and which flit followed it
  int markers;
  lane_map_t marker_map[$];
  seq_t first_seq[$];
  logic await_first;
  int cycle;

  logic ready;
  logic beat_take;
  logic flit_take;
  int flit_idx;
  int word_in_flit;
  int beat_pos;
  logic beat_slot;

  assign ready = (gap_period_i == 0) || ((cycle % gap_period_i) != gap_period_i - 1);
  assign narrow = map_width(map) != 4'd8;
  assign words_per_flit = narrow ? 8 : 4;
  assign flit_idx = word_idx / words_per_flit;
  assign word_in_flit = word_idx % words_per_flit;
  assign beat_pos = narrow ? word_in_flit / 2 : word_in_flit;
  assign beat_slot = !marker_due && (!narrow || (word_in_flit % 2 == 0));
  assign beat_take = ready && beat_slot && enc_full && !(skipping && beat_pos != 0)
      && (beat_pos == enc_beat);
  assign flit_take = running && (!enc_full || (beat_take && enc_beat == BeatsPerFlit - 1));

  // Flits from the next one the packer builds to the first after the next
  // marker, counting the slot whose beat 0 is due now as not yet started.
  int slots_left;
  int unstarted;

  assign slots_left = marker_due ? (ready ? MarkerPeriodFlits : 0)
      : MarkerPeriodFlits - flit_idx - ((word_in_flit == 0) ? 0 : 1);
  assign unstarted = int'(enc_full && enc_beat == 0) + int'(flit_take);
  assign distance_o = slots_left - unstarted;

  assign marker_o = ready && marker_due;
  assign flit_sent_o = flit_take;
  assign seq_o = packer_seq;
  assign map_o = map;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      marker_due <= 1'b1;
      word_idx <= 0;
      map <= FULL_MAP;
      running <= 1'b0;
      packer_seq <= '0;
      enc_full <= 1'b0;
      enc_seq <= '0;
      enc_beat <= 0;
      skipping <= 1'b0;
      flit_pos_o <= '0;
      markers <= 0;
      await_first <= 1'b0;
      marker_map.delete();
      first_seq.delete();
    end else begin
      cycle   <= cycle + 1;
      running <= 1'b1;

      // packer hands a flit to the encoder
      if (flit_take) begin
        packer_seq <= packer_seq + seq_t'(1);
        enc_full <= 1'b1;
        enc_seq <= packer_seq;
        enc_beat <= 0;
      end else if (beat_take) begin
        enc_beat <= enc_beat + 1;
      end

      // framer word slot
      if (ready) begin
        if (marker_due) begin
          marker_due <= 1'b0;
          word_idx <= 0;
          map <= next_map_i;
          markers <= markers + 1;
          marker_map.push_back(next_map_i);
          await_first <= 1'b1;
        end else begin
          if (beat_slot && beat_pos == 0) begin
            skipping <= !(enc_full && enc_beat == 0);
            if (enc_full && enc_beat == 0) begin
              flit_pos_o <= FlitPosW'(flit_idx);
              if (await_first) begin
                first_seq.push_back(enc_seq);
                await_first <= 1'b0;
              end
            end
          end
          if (word_idx == MarkerPeriodFlits * words_per_flit - 1) begin
            marker_due <= 1'b1;
            word_idx   <= 0;
          end else begin
            word_idx <= word_idx + 1;
          end
        end
      end
    end
  end

endmodule
