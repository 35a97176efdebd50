package fer_lane_pkg;

  import fer_pkg::*;

  // marker period, in data words per lane between two markers
  localparam int unsigned PeriodWordsWide = MarkerPeriodFlits * BeatsPerFlit;
  localparam int unsigned PeriodWordsNarrow = 2 * PeriodWordsWide;
  localparam int unsigned WordIdxW = 9;

  // deskew
  localparam int unsigned DeskewDepth = 8;
  localparam int unsigned DeskewPtrW = 3;
  localparam int unsigned DeskewCountW = 4;
  localparam int unsigned SkewWindowWords = 8;
  localparam int unsigned MarkerMissLimit = 3;
  localparam int unsigned MissCountW = 2;

  // cycles without a valid word that cost a lane its lock, one more than the
  // longest gap of the PHY
  localparam int unsigned SilenceLimit = 5;
  localparam int unsigned SilenceCountW = 3;

  // cycles a lane named by the locked lanes may stay unlocked before the first
  // adoption, two x4 marker periods with margin
  localparam int unsigned LockBound = 1536;
  localparam int unsigned LockWaitW = 12;

  typedef enum logic [1:0] {
    LANE_SEARCH  = 2'd0,
    LANE_CONFIRM = 2'd1,
    LANE_LOCKED  = 2'd2
  } lane_lock_e;

  typedef enum logic {
    READ_ACQUIRE = 1'b0,
    READ_RUN     = 1'b1
  } read_state_e;

  typedef struct packed {
    logic                    start;
    logic [LaneWordBits-1:0] data;
  } deskew_entry_t;

  // a map is x8 (every lane) or x4, and the 4-lane build runs x4 only
  function automatic logic map_legal(input lane_map_t lane_map, input int unsigned num_lanes);
    if (num_lanes == 4) return lane_map == 8'h0f;
    return (map_width(lane_map) == 4'd8) || (map_width(lane_map) == 4'd4);
  endfunction

  function automatic logic map_narrow(input lane_map_t lane_map);
    return map_width(lane_map) != 4'd8;
  endfunction

  // logical lane of a physical lane, its rank among the lanes of the map
  function automatic logic [LaneIdW-1:0] lane_rank(input lane_map_t lane_map,
                                                   input int unsigned lane);
    lane_map_t below;
    below = lane_map & lane_map_t'((32'd1 << lane) - 32'd1);
    return LaneIdW'(map_width(below));
  endfunction

  // physical lane of a logical lane of an x4 map
  function automatic logic [LaneIdW-1:0] lane_select(input lane_map_t lane_map,
                                                     input logic [1:0] logical);
    logic [LaneIdW-1:0] lane;
    lane = '0;
    for (int physical = int'(MaxLanes) - 1; physical >= 0; physical--) begin
      if (lane_map[physical] && (lane_rank(lane_map, physical) == {1'b0, logical})) begin
        lane = LaneIdW'(physical);
      end
    end
    return lane;
  endfunction

endpackage
