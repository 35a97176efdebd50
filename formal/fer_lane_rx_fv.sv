module fer_lane_rx_fv
  import fer_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [NUM_LANES-1:0][LaneWordBits-1:0] phy_rx_data_i,
    input logic [NUM_LANES-1:0]                   phy_rx_valid_i,
    input logic [NUM_LANES-1:0]                   phy_rx_block_lock_i,
    input logic [NUM_LANES-1:0]                   phy_rx_elec_idle_i,
    input logic [NUM_LANES-1:0]                   lane_enable_i
);

  logic                      beat_valid;
  logic      [ BeatBits-1:0] beat_data;
  logic      [ BeatIdxW-1:0] beat_idx;
  lane_map_t                 beat_map;
  lane_map_t                 map;
  logic      [NUM_LANES-1:0] lane_locked;
  logic                      map_locked;
  logic                      active_lost;
  logic                      recovery_req;
  lane_map_t                 recovery_map;
  logic                      skew_error;

  fer_lane_rx #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phy_rx_data_i      (phy_rx_data_i),
      .phy_rx_valid_i     (phy_rx_valid_i),
      .phy_rx_block_lock_i(phy_rx_block_lock_i),
      .phy_rx_elec_idle_i (phy_rx_elec_idle_i),
      .lane_enable_i      (lane_enable_i),
      .beat_valid_o       (beat_valid),
      .beat_data_o        (beat_data),
      .beat_idx_o         (beat_idx),
      .beat_map_o         (beat_map),
      .map_o              (map),
      .lane_locked_o      (lane_locked),
      .map_locked_o       (map_locked),
      .active_lost_o      (active_lost),
      .recovery_req_o     (recovery_req),
      .recovery_map_o     (recovery_map),
      .skew_error_o       (skew_error)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

endmodule
