package fer_reconfig_pkg;

  import fer_pkg::*;

  typedef enum logic [2:0] {
    SWITCH_IDLE     = 3'd0,
    SWITCH_REQUEST  = 3'd1,
    SWITCH_GRANT    = 3'd2,
    SWITCH_ANNOUNCE = 3'd3,
    SWITCH_SETTLE   = 3'd4
  } switch_state_e;

  // a map of four or eight enabled locked lanes, which only the 8-lane build has
  function automatic logic map_usable(input lane_map_t lane_map, input lane_map_t usable_lanes,
                                      input int unsigned num_lanes);
    logic legal;
    legal = (map_width(lane_map) == 4'd4) || (map_width(lane_map) == 4'd8);
    return legal && (num_lanes == 8) && ((lane_map & ~usable_lanes) == '0);
  endfunction

endpackage
