`include "fer_assert.svh"

module fer_lane_rx_lane
  import fer_pkg::*;
  import fer_lane_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // phy receive
    input logic [LaneWordBits-1:0] phy_data_i,
    input logic                    phy_valid_i,
    input logic                    phy_block_lock_i,
    input logic                    phy_elec_idle_i,
    input logic                    enable_i,

    // reader
    input logic gate_i,
    input logic read_i,
    input logic read_two_i,
    input logic align_i,
    input logic run_i,
    input logic pass_i,
    input logic behind_i,
    input logic ahead_i,
    input logic drop_i,
    input lane_map_t repair_map_i,

    output logic                                           locked_o,
    output lane_map_t                                      map_o,
    output logic                                           recovery_req_o,
    output lane_map_t                                      recovery_map_o,
    output logic      [DeskewCountW-1:0]                   count_o,
    output logic      [             1:0]                   head_start_o,
    output logic      [             1:0][LaneWordBits-1:0] head_data_o,
    output logic                                           skew_fault_o,
    output logic                                           stale_o
);

  logic                              block_lock;
  logic                              elec_idle;
  logic          [SilenceCountW-1:0] silent_q;
  logic                              silence;
  logic                              lane_ok;
  marker_t                           marker;
  logic                              marker_hit;

  // lock
  lane_lock_e                        state_q;
  lane_lock_e                        state_d;
  logic          [     WordIdxW-1:0] word_count_q;
  logic          [     WordIdxW-1:0] word_count_d;
  logic                              at_marker_q;
  logic                              at_marker_d;
  logic                              narrow_q;
  logic                              narrow_d;
  logic          [   MissCountW-1:0] miss_q;
  logic          [   MissCountW-1:0] miss_d;
  lane_map_t                         map_q;
  lane_map_t                         map_d;
  logic                              recovery_req_q;
  logic                              recovery_req_d;
  lane_map_t                         recovery_map_q;
  lane_map_t                         recovery_map_d;
  logic                              count_last;
  logic                              write;
  logic                              stale_q;
  logic                              start_taken;
  logic                              repair;

  // deskew fifo
  deskew_entry_t                     mem_q          [DeskewDepth];
  logic          [   DeskewPtrW-1:0] wr_ptr_q;
  logic          [   DeskewPtrW-1:0] rd_ptr_q;
  logic          [ DeskewCountW-1:0] fill_q;
  deskew_entry_t                     head0;
  deskew_entry_t                     head1;
  logic                              head0_start;
  logic                              head1_start;
  logic          [              1:0] pop;
  logic                              standby_start;
  logic                              skew_fault;
  logic                              flush;

  fer_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({phy_block_lock_i, phy_elec_idle_i}),
      .data_o({block_lock, elec_idle})
  );

  // silence
  assign silence = (state_q != LANE_SEARCH) && !phy_valid_i
      && (silent_q == SilenceCountW'(SilenceLimit - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
    end else if (phy_valid_i || (state_q == LANE_SEARCH) || silence) begin
      silent_q <= '0;
    end else begin
      silent_q <= silent_q + 1'b1;
    end
  end

  assign lane_ok = enable_i && block_lock && !elec_idle && !silence;

  // marker check
  assign marker = marker_t'(phy_data_i);
  assign marker_hit = marker_valid(
      LaneWordBits'(marker)
  ) && map_legal(
      marker.lane_map, NUM_LANES
  ) && (!marker.lane_map[LANE] || (marker.logical_lane == lane_rank(
      marker.lane_map, LANE
  )));
  assign count_last = word_count_q == WordIdxW'(narrow_q ? PeriodWordsNarrow - 1 : PeriodWordsWide - 1);

  // lock state
  always_comb begin
    state_d = state_q;
    word_count_d = word_count_q;
    at_marker_d = at_marker_q;
    narrow_d = narrow_q;
    miss_d = miss_q;
    map_d = map_q;
    recovery_req_d = recovery_req_q;
    recovery_map_d = recovery_map_q;
    write = 1'b0;

    if (!lane_ok || drop_i || skew_fault) begin
      state_d = LANE_SEARCH;
      recovery_req_d = 1'b0;
    end else if (phy_valid_i) begin
      case (state_q)
        LANE_SEARCH: begin
          if (marker_hit) begin
            state_d = LANE_CONFIRM;
            word_count_d = '0;
            at_marker_d = 1'b0;
            narrow_d = map_narrow(marker.lane_map);
          end
        end

        LANE_CONFIRM: begin
          if (at_marker_q && !marker_hit) begin
            state_d = LANE_SEARCH;
          end else if (marker_hit) begin
            if (at_marker_q) state_d = LANE_LOCKED;
            word_count_d = '0;
            at_marker_d = 1'b0;
            narrow_d = map_narrow(marker.lane_map);
            miss_d = '0;
            map_d = marker.lane_map;
            recovery_req_d = marker.recovery_req;
            recovery_map_d = marker.recovery_map;
          end else begin
            word_count_d = word_count_q + 1'b1;
            at_marker_d  = count_last;
          end
        end

        LANE_LOCKED: begin
          if (at_marker_q) begin
            word_count_d = '0;
            at_marker_d  = 1'b0;
            if (marker_hit) begin
              narrow_d = map_narrow(marker.lane_map);
              miss_d = '0;
              map_d = marker.lane_map;
              recovery_req_d = marker.recovery_req;
              recovery_map_d = marker.recovery_map;
            end else if (miss_q == MissCountW'(MarkerMissLimit - 1)) begin
              state_d = LANE_SEARCH;
              recovery_req_d = 1'b0;
            end else begin
              miss_d = miss_q + 1'b1;
            end
          end else begin
            write = 1'b1;
            word_count_d = word_count_q + 1'b1;
            at_marker_d = count_last;
          end
        end

        default: state_d = LANE_SEARCH;
      endcase
    end

    if (repair && !(phy_valid_i && at_marker_q)) begin
      map_d = repair_map_i;
      narrow_d = map_narrow(repair_map_i);
    end
  end

  // A single bad marker may have carried a new map. The lane keeps the old
  // map and spacing until the reader takes its start word, and then takes the
  // map that the reader uses for that period. A second bad marker in a row
  // more likely means a lane out of step, which must not join a new map.
  assign start_taken = head0_start && ((gate_i && read_i && align_i)
      || (!gate_i && run_i && (pass_i || behind_i)));
  assign repair = stale_q && start_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (state_q != LANE_LOCKED) begin
      stale_q <= 1'b0;
    end else if (phy_valid_i && at_marker_q) begin
      stale_q <= !marker_hit && (miss_q == '0);
    end else if (repair) begin
      stale_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LANE_SEARCH;
      word_count_q <= '0;
      at_marker_q <= 1'b0;
      narrow_q <= 1'b0;
      miss_q <= '0;
      map_q <= '0;
      recovery_req_q <= 1'b0;
      recovery_map_q <= '0;
    end else begin
      state_q <= state_d;
      word_count_q <= word_count_d;
      at_marker_q <= at_marker_d;
      narrow_q <= narrow_d;
      miss_q <= miss_d;
      map_q <= map_d;
      recovery_req_q <= recovery_req_d;
      recovery_map_q <= recovery_map_d;
    end
  end

  // fifo heads
  assign head0 = mem_q[rd_ptr_q];
  assign head1 = mem_q[rd_ptr_q+1'b1];
  assign head0_start = (fill_q != '0) && head0.start;
  assign head1_start = (fill_q >= DeskewCountW'(2)) && head1.start;

  // Words that no read waits for are drained two at a time, so a standby
  // lane never carries a backlog into the period where it becomes active.
  always_comb begin
    pop = 2'd0;
    if (gate_i && read_i) begin
      pop = read_two_i ? 2'd2 : 2'd1;
    end else if ((fill_q != '0) && !head0.start && (!gate_i || align_i)) begin
      pop = ((fill_q >= DeskewCountW'(2)) && !head1.start) ? 2'd2 : 2'd1;
    end else if (head0_start && !gate_i && run_i && (pass_i || behind_i)) begin
      pop = 2'd1;
    end else if (fill_q == DeskewCountW'(DeskewDepth)) begin
      pop = 2'd1;
    end
  end

  // standby window
  assign standby_start = (state_q == LANE_LOCKED) && run_i && !gate_i && head0_start
      && !pass_i && !behind_i;
  assign skew_fault = standby_start
      && (!ahead_i || (!align_i && (fill_q == DeskewCountW'(DeskewDepth))));

  // The pointers clear in the first cycle out of lock, not in the cycle the
  // lock is lost, to keep the marker check of the incoming word off them. No
  // word is written in that cycle, and the reader masks a lane out of lock.
  assign flush = state_q != LANE_LOCKED;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + DeskewPtrW'(write);
      rd_ptr_q <= rd_ptr_q + DeskewPtrW'(pop);
      fill_q   <= fill_q + DeskewCountW'(write) - DeskewCountW'(pop);
    end
  end

  // Leave the flush term out of the write enable to keep the marker check of
  // the incoming word off it. A data word is only written while the lane
  // stays locked, which DeskewWriteKept checks.
  always_ff @(posedge clk_i) begin
    if (write) begin
      mem_q[wr_ptr_q] <= '{start: word_count_q == '0, data: phy_data_i};
    end
  end

  assign locked_o = state_q == LANE_LOCKED;
  assign map_o = map_q;
  assign recovery_req_o = recovery_req_q;
  assign recovery_map_o = recovery_map_q;
  assign count_o = fill_q;
  assign head_start_o = {head1_start, head0_start};
  assign head_data_o = {head1.data, head0.data};
  assign skew_fault_o = skew_fault;
  assign stale_o = stale_q;

  // assertions
`ifndef FER_NO_ASSERT
  logic        [WordIdxW:0] data_words_q;
  logic                     counting_q;
  int unsigned              quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= 0;
    else if (phy_valid_i) quiet_q <= 0;
    else if (quiet_q < SilenceLimit) quiet_q <= quiet_q + 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_words_q <= '0;
      counting_q   <= 1'b0;
    end else if (state_q != LANE_LOCKED) begin
      data_words_q <= '0;
      counting_q   <= 1'b0;
    end else if (phy_valid_i) begin
      if (at_marker_q) begin
        data_words_q <= '0;
        counting_q   <= 1'b1;
      end else begin
        data_words_q <= data_words_q + 1'b1;
      end
    end
  end
`endif

  `FER_ASSERT(deskew_overflow_a, !(write && (fill_q == DeskewCountW'(DeskewDepth)) && (pop == '0)))
  `FER_ASSERT(deskew_underflow_a, DeskewCountW'(pop) <= fill_q)
  `FER_ASSERT_IMPLY(deskew_write_kept_a, write, !flush)
  `FER_ASSERT_IMPLY(deskew_pair_aligned_a, gate_i && read_i && read_two_i, !head1_start)
  `FER_ASSERT_IMPLY(
      lane_marker_spacing_a, (state_q == LANE_LOCKED) && phy_valid_i && at_marker_q && counting_q,
      data_words_q == (WordIdxW + 1)'(narrow_q ? PeriodWordsNarrow : PeriodWordsWide))
  `FER_ASSERT_IMPLY(lane_silence_unlocked_a, quiet_q >= SilenceLimit, state_q == LANE_SEARCH)
  `FER_COVER(lane_silence_lost_c, silence && (state_q == LANE_LOCKED))
  `FER_ASSERT_IMPLY(lane_repair_legal_a, repair, map_legal(repair_map_i, NUM_LANES))
  `FER_ASSERT_IMPLY(lane_map_at_marker_a,
                    (state_q == LANE_LOCKED) && !(phy_valid_i && at_marker_q) && !repair,
                    ##1 ((state_q != LANE_LOCKED) || $stable(map_q)))

endmodule
