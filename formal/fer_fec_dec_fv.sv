module fer_fec_dec_fv
  import fer_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     beat_valid_i,
    input logic      [BeatBits-1:0] beat_data_i,
    input logic      [BeatIdxW-1:0] beat_idx_i,
    input lane_map_t                beat_map_i
);

  logic                       flit_valid;
  logic        [FlitBits-1:0] flit_data;
  logic                       flit_uncorrectable;
  dec_report_t                report;

  fer_fec_dec u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .beat_valid_i        (beat_valid_i),
      .beat_data_i         (beat_data_i),
      .beat_idx_i          (beat_idx_i),
      .beat_map_i          (beat_map_i),
      .flit_valid_o        (flit_valid),
      .flit_data_o         (flit_data),
      .flit_uncorrectable_o(flit_uncorrectable),
      .report_o            (report)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

endmodule
