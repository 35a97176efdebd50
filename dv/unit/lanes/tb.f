tb_lanes_channel.sv
tb_lanes.sv
