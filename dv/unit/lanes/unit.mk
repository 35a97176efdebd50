TESTS += lanes_x8
lanes_x8.files := dv/unit/lanes/tb.f
lanes_x8.top := tb_lanes
lanes_x8.seeds := 1 2 3
lanes_x8.args := +scenario=x8

TESTS += lanes_x4
lanes_x4.files := dv/unit/lanes/tb.f
lanes_x4.top := tb_lanes
lanes_x4.seeds := 1 2 3
lanes_x4.args := +scenario=x4

TESTS += lanes_faults
lanes_faults.files := dv/unit/lanes/tb.f
lanes_faults.top := tb_lanes
lanes_faults.seeds := 1 2 3
lanes_faults.args := +scenario=faults

TESTS += lanes_reset
lanes_reset.files := dv/unit/lanes/tb.f
lanes_reset.top := tb_lanes
lanes_reset.seeds := 1 2 3
lanes_reset.args := +scenario=reset

TESTS += lanes_late_source
lanes_late_source.files := dv/unit/lanes/tb.f
lanes_late_source.top := tb_lanes
lanes_late_source.seeds := 1
lanes_late_source.args := +scenario=late_source

TESTS += lanes_narrow
lanes_narrow.files := dv/unit/lanes/tb.f
lanes_narrow.top := tb_lanes
lanes_narrow.seeds := 1 2 3
lanes_narrow.params := NUM_LANES=4
lanes_narrow.args := +scenario=narrow_build

TESTS += lanes_silence
lanes_silence.files := dv/unit/lanes/tb.f
lanes_silence.top := tb_lanes
lanes_silence.seeds := 1 2 3 4 5 6
lanes_silence.args := +scenario=silence

TESTS += lanes_marker_switch
lanes_marker_switch.files := dv/unit/lanes/tb.f
lanes_marker_switch.top := tb_lanes
lanes_marker_switch.seeds := 1 2 3
lanes_marker_switch.args := +scenario=marker_switch

TESTS += lanes_dead
lanes_dead.files := dv/unit/lanes/tb.f
lanes_dead.top := tb_lanes
lanes_dead.seeds := 1 2 3 4
lanes_dead.args := +scenario=dead_from_reset

TESTS += lanes_dead_narrow
lanes_dead_narrow.files := dv/unit/lanes/tb.f
lanes_dead_narrow.top := tb_lanes
lanes_dead_narrow.seeds := 1 2
lanes_dead_narrow.params := NUM_LANES=4
lanes_dead_narrow.args := +scenario=dead_from_reset

TESTS += lanes_marker_pair
lanes_marker_pair.files := dv/unit/lanes/tb.f
lanes_marker_pair.top := tb_lanes
lanes_marker_pair.seeds := 1 2 3
lanes_marker_pair.args := +scenario=marker_pair

TESTS += lanes_late
lanes_late.files := dv/unit/lanes/tb.f
lanes_late.top := tb_lanes
lanes_late.seeds := 1 2 3 4 5 6
lanes_late.args := +scenario=late_from_reset

TESTS += lanes_late_narrow
lanes_late_narrow.files := dv/unit/lanes/tb.f
lanes_late_narrow.top := tb_lanes
lanes_late_narrow.seeds := 1 2 3 4
lanes_late_narrow.params := NUM_LANES=4
lanes_late_narrow.args := +scenario=late_from_reset
