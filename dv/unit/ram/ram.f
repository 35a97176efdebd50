dv/unit/ram/fer_ram_1r1w_check.sv
dv/unit/ram/fer_ram_1r1w_tb.sv
