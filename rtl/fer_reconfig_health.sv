`include "fer_assert.svh"

module fer_reconfig_health
  import fer_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // decoder report, aligned with each verdict
    input logic        verdict_valid_i,
    input dec_report_t report_i,

    input lane_map_t                 rx_map_i,
    input logic      [NUM_LANES-1:0] rx_lane_locked_i,
    input logic      [NUM_LANES-1:0] lane_enable_i,
    input logic      [          7:0] health_threshold_i,
    input logic      [         15:0] bucket_flits_i,

    output logic      degrade_o,
    output lane_map_t degrade_map_o
);

  localparam int unsigned NumBuckets = 8;
  localparam int unsigned BucketIdxW = 3;
  localparam int unsigned FlitCountW = 16;
  localparam int unsigned SymbolCountW = 4;
  localparam int unsigned BucketW = 10;
  localparam int unsigned WindowW = BucketW + BucketIdxW;
  localparam int unsigned RankW = 3;
  localparam int unsigned TargetLanes = 4;
  localparam logic [3:0] TargetWidth = 4'(TargetLanes);
  localparam logic [BucketW-1:0] BucketMax = '1;
  localparam lane_map_t LaneMask = lane_map_t'((1 << NUM_LANES) - 1);

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [WindowW-1:0] window_t;

  // syndromes and positions are for the error log
  logic unused_report;
  assign unused_report = ^{report_i.syndrome, report_i.position};

  // corrected symbols per lane in the flit
  logic [NUM_LANES-1:0][SymbolCountW-1:0] flit_symbols_d;
  logic [NUM_LANES-1:0][SymbolCountW-1:0] flit_symbols_q;
  logic                                   flit_valid_q;

  always_comb begin
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      flit_symbols_d[lane] = '0;
      for (int cw = 0; cw < int'(NumCodewords); cw++) begin
        if (report_i.status[cw] == CW_CORRECTED && report_i.lane[cw] == LaneIdW'(lane)) begin
          flit_symbols_d[lane] += SymbolCountW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q   <= 1'b0;
      flit_symbols_q <= '0;
    end else begin
      flit_valid_q <= verdict_valid_i;
      if (verdict_valid_i) flit_symbols_q <= flit_symbols_d;
    end
  end

  // bucket position
  // The bucket length is taken when a bucket opens, so a new setting changes
  // the next bucket and leaves the open one as it started. A length of zero
  // counts as one flit.
  logic [FlitCountW-1:0] flit_count_q;
  logic [FlitCountW-1:0] bucket_last_q;
  logic [BucketIdxW-1:0] bucket_idx_q;
  logic [BucketIdxW-1:0] bucket_next;
  logic                  bucket_end;
  logic [FlitCountW-1:0] new_bucket_last;

  assign bucket_end = flit_valid_q && (flit_count_q == bucket_last_q);
  assign bucket_next = bucket_idx_q + BucketIdxW'(1);
  assign new_bucket_last = (bucket_flits_i == '0) ? '0 : bucket_flits_i - FlitCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_count_q  <= '0;
      bucket_last_q <= '0;
      bucket_idx_q  <= '0;
    end else if (bucket_end) begin
      flit_count_q  <= '0;
      bucket_last_q <= new_bucket_last;
      bucket_idx_q  <= bucket_next;
    end else if (flit_valid_q) begin
      flit_count_q <= flit_count_q + FlitCountW'(1);
    end
  end

  // buckets and running window per lane
  window_t [NUM_LANES-1:0] window;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    bucket_t [NumBuckets-1:0] bucket_q;
    window_t                  window_q;
    bucket_t                  open_bucket;
    bucket_t                  added;
    bucket_t                  expired;

    // a full bucket takes no more, and the window adds only what it took
    assign open_bucket = bucket_q[bucket_idx_q];
    assign added = (BucketW'(flit_symbols_q[lane]) > BucketMax - open_bucket) ?
        BucketMax - open_bucket : BucketW'(flit_symbols_q[lane]);
    assign expired = bucket_end ? bucket_q[bucket_next] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q <= '0;
        window_q <= '0;
      end else if (flit_valid_q) begin
        bucket_q[bucket_idx_q] <= open_bucket + added;
        if (bucket_end) bucket_q[bucket_next] <= '0;
        window_q <= window_q + WindowW'(added) - WindowW'(expired);
      end
    end

    assign window[lane] = window_q;

`ifndef FER_NO_ASSERT
    window_t bucket_sum;

    always_comb begin
      bucket_sum = '0;
      for (int bucket = 0; bucket < int'(NumBuckets); bucket++) begin
        bucket_sum += WindowW'(bucket_q[bucket]);
      end
    end

    `FER_ASSERT(window_is_bucket_sum_a, window_q == bucket_sum)
`endif
  end

  // compare network, stage 1: threshold and pairwise order
  // Unhealthy lanes sort after every healthy one, and equal counts keep the
  // lower lane first, so the order is total.
  logic [NUM_LANES-1:0]                over_q;
  logic [NUM_LANES-1:0]                healthy_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] before_q;
  logic [NUM_LANES-1:0]                over_d;
  logic [NUM_LANES-1:0]                healthy_d;
  logic [NUM_LANES-1:0][    WindowW:0] sort_key;

  always_comb begin
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      over_d[lane] = (health_threshold_i != '0) && (window[lane] > WindowW'(health_threshold_i));
      healthy_d[lane] = rx_lane_locked_i[lane] && lane_enable_i[lane] && !over_d[lane];
      sort_key[lane] = {!healthy_d[lane], window[lane]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q    <= '0;
      healthy_q <= '0;
      before_q  <= '0;
    end else begin
      over_q    <= over_d;
      healthy_q <= healthy_d;
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        for (int other = 0; other < int'(NUM_LANES); other++) begin
          if (other < lane) begin
            before_q[lane][other] <= sort_key[other] <= sort_key[lane];
          end else begin
            before_q[lane][other] <= (other != lane) && (sort_key[other] < sort_key[lane]);
          end
        end
      end
    end
  end

  // compare network, stage 2: rank and choice
  logic      [NUM_LANES-1:0][RankW:0] rank;
  logic      [NUM_LANES-1:0]          chosen;
  logic      [      RankW:0]          healthy_count;
  lane_map_t                          degrade_map_q;
  logic                               degrade_q;
  lane_map_t                          over_map;
  lane_map_t                          chosen_map;

  always_comb begin
    healthy_count = '0;
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      rank[lane] = '0;
      for (int other = 0; other < int'(NUM_LANES); other++) begin
        rank[lane] += (RankW + 1)'(before_q[lane][other]);
      end
      chosen[lane] = healthy_q[lane] && (rank[lane] < (RankW + 1)'(TargetLanes));
      healthy_count += (RankW + 1)'(healthy_q[lane]);
    end
    over_map = '0;
    chosen_map = '0;
    over_map[NUM_LANES-1:0] = over_q;
    chosen_map[NUM_LANES-1:0] = chosen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degrade_q     <= 1'b0;
      degrade_map_q <= '0;
    end else begin
      degrade_q     <= |(over_map & rx_map_i);
      degrade_map_q <= (healthy_count >= (RankW + 1)'(TargetLanes)) ? chosen_map : '0;
    end
  end

  assign degrade_o = degrade_q;
  assign degrade_map_o = degrade_map_q;

  `FER_ASSERT_IMPLY(degrade_map_four_a, degrade_map_o != '0, map_width(degrade_map_o) == TargetWidth)
  `FER_ASSERT(degrade_map_in_range_a, (degrade_map_o & ~LaneMask) == '0)
  `FER_ASSERT(verdict_spacing_a, verdict_valid_i |=> !verdict_valid_i)
  `FER_COVER(bucket_turns_c, bucket_end)
  `FER_COVER(bucket_saturates_c, flit_valid_q && g_lane[0].open_bucket == BucketMax)

endmodule
