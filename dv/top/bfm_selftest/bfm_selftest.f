-F ../bfm/bfm.f
fer_bfm_loop_tb.sv
