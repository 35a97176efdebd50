tb_fec.sv
