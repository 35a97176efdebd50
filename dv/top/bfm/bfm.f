fer_tb_pkg.sv
fer_lane_channel.sv
fer_host_bfm.sv
