`include "fer_assert.svh"

module fer_reconfig_sched
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // transmit framer and packer
    input lane_map_t                tx_map_i,
    input logic                     tx_marker_i,
    input logic      [FlitPosW-1:0] tx_flit_pos_i,
    input logic                     tx_flit_sent_i,
    input seq_t                     tx_seq_i,
    input logic      [FlitPosW-1:0] switch_margin_i,

    // plan a switch at the first marker at least the margin ahead, or at the
    // next marker
    input logic      plan_i,
    input logic      now_i,
    input lane_map_t map_i,

    output seq_t      plan_seq_o,
    output logic      armed_o,
    output logic      switched_o,
    output lane_map_t tx_next_map_o
);

  localparam int unsigned DistW = FlitPosW + 3;
  localparam int unsigned AheadW = 3;

  typedef logic signed [DistW-1:0] dist_t;

  // flit the framer has started
  // A new flit position means the framer took beat 0 of the next flit. The
  // encoder holds at most that flit, so the packer has already counted it
  // and its sequence is one below the packer's.
  logic [FlitPosW-1:0] pos_q;
  seq_t                start_seq_q;
  logic                after_marker_q;
  logic                started;
  seq_t                current_seq;

  assign started = tx_flit_pos_i != pos_q;
  assign current_seq = started ? tx_seq_i - seq_t'(1) : start_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q          <= '0;
      start_seq_q    <= '1;
      after_marker_q <= 1'b1;
    end else begin
      pos_q <= tx_flit_pos_i;
      if (started) start_seq_q <= tx_seq_i - seq_t'(1);
      if (tx_marker_i) begin
        after_marker_q <= 1'b1;
      end else if (started) begin
        after_marker_q <= 1'b0;
      end
    end
  end

  // distance to the first flit after the next marker
  // The flits still to start before the next marker are the rest of this
  // period, or a whole period once its marker has gone out. A marker in this
  // cycle counts as gone, because the arming below is only seen next cycle.
  seq_t               next_build;
  logic  [AheadW-1:0] ahead;
  logic               period_gone;
  logic  [FlitPosW:0] remaining;
  dist_t              first_dist;
  logic               skip_one;
  seq_t               plan_seq_d;

  assign next_build = tx_seq_i + seq_t'(tx_flit_sent_i);
  assign ahead = AheadW'(next_build - current_seq);
  assign period_gone = (after_marker_q && !started) || tx_marker_i;
  assign remaining = period_gone ? (FlitPosW + 1)'(MarkerPeriodFlits)
      : (FlitPosW + 1)'(MarkerPeriodFlits - 1) - (FlitPosW + 1)'(tx_flit_pos_i);
  assign first_dist = dist_t'(remaining) + dist_t'(1) - dist_t'(ahead);
  assign skip_one = first_dist < dist_t'(switch_margin_i);
  assign plan_seq_d = next_build + seq_t'(first_dist)
      + (skip_one ? seq_t'(MarkerPeriodFlits) : seq_t'(0));

  // armed switch
  logic      armed_q;
  logic      skip_q;
  lane_map_t target_q;
  seq_t      plan_seq_q;
  logic      switch_now;

  assign switch_now = tx_marker_i && armed_q && !skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      skip_q     <= 1'b0;
      target_q   <= '0;
      plan_seq_q <= '0;
    end else if (now_i) begin
      armed_q  <= 1'b1;
      skip_q   <= 1'b0;
      target_q <= map_i;
    end else if (plan_i) begin
      armed_q    <= 1'b1;
      skip_q     <= skip_one;
      target_q   <= map_i;
      plan_seq_q <= plan_seq_d;
    end else if (switch_now) begin
      armed_q <= 1'b0;
    end else if (tx_marker_i) begin
      skip_q <= 1'b0;
    end
  end

  assign plan_seq_o = plan_seq_q;
  assign armed_o = armed_q;
  assign switched_o = switch_now;
  assign tx_next_map_o = (armed_q && !skip_q) ? target_q : tx_map_i;

  // the first flit after the switch marker carries the planned sequence
`ifndef FER_NO_ASSERT
  logic check_q;
  logic planned_q;
  seq_t expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planned_q <= 1'b0;
      check_q   <= 1'b0;
      expect_q  <= '0;
    end else begin
      if (now_i) planned_q <= 1'b0;
      else if (plan_i) planned_q <= 1'b1;
      else if (switch_now) planned_q <= 1'b0;
      if (switch_now) begin
        check_q  <= planned_q;
        expect_q <= plan_seq_q;
      end else if (started) begin
        check_q <= 1'b0;
      end
    end
  end

  `FER_ASSERT_IMPLY(switch_seq_lands_a, check_q && started, tx_seq_i - seq_t'(1) == expect_q)

  seq_t plan_lead;
  assign plan_lead = plan_seq_d - next_build;

  `FER_ASSERT_IMPLY(plan_margin_a, plan_i, plan_lead >= seq_t'(switch_margin_i))
  `FER_ASSERT_IMPLY(plan_within_two_periods_a, plan_i, plan_lead < seq_t'(2 * MarkerPeriodFlits))
`endif

  `FER_ASSERT(framer_ahead_a, ahead <= AheadW'(3))
  `FER_COVER(plan_skips_marker_c, plan_i && skip_one)
  `FER_COVER(plan_at_marker_c, plan_i && tx_marker_i)

endmodule
