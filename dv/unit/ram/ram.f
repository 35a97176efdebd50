fer_ram_1r1w_check.sv
fer_ram_1r1w_tb.sv
