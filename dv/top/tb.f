+incdir+.
-F bfm/bfm.f
fer_ref_pkg.sv
fer_media_bfm.sv
fer_apb_bfm.sv
fer_ref_model.sv
fer_timing_monitor.sv
fer_invariant_monitor.sv
tb_fer_link.sv
