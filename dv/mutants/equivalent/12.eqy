[gold]
read_slang --single-unit -I gold equivalent/checks_off.svh gold/fer_pkg.sv gold/fer_lane_pkg.sv gold/fer_sync.sv gold/fer_lane_rx_lane.sv --top fer_lane_rx_lane
prep -top fer_lane_rx_lane

[gate]
read_slang --single-unit -I rtl equivalent/checks_off.svh rtl/fer_pkg.sv rtl/fer_lane_pkg.sv rtl/fer_sync.sv rtl/fer_lane_rx_lane.sv --top fer_lane_rx_lane
prep -top fer_lane_rx_lane

[strategy sat]
use sat
depth 10
