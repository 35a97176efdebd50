tb_contain.sv
