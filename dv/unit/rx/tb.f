tb_rx_check.sv
tb_rx_unpack.sv
