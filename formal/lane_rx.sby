[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -I rtl rtl/fer_pkg.sv rtl/fer_lane_pkg.sv rtl/fer_sync.sv rtl/fer_lane_rx_lane.sv rtl/fer_lane_rx.sv fer_lane_rx_lane_props.sv fer_lane_rx_props.sv fer_lane_rx_fv.sv --top fer_lane_rx_fv
prep -top fer_lane_rx_fv

[files]
rtl/fer_pkg.sv rtl/fer_pkg.sv
rtl/fer_lane_pkg.sv rtl/fer_lane_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_sync.sv rtl/fer_sync.sv
rtl/fer_lane_rx_lane.sv rtl/fer_lane_rx_lane.sv
rtl/fer_lane_rx.sv rtl/fer_lane_rx.sv
formal/fer_lane_rx_lane_props.sv
formal/fer_lane_rx_props.sv
formal/fer_lane_rx_fv.sv
