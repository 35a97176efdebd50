+incdir+.
fer_pdc_tb_pkg.sv
fer_pdc_req_bfm.sv
fer_pdc_media_bfm.sv
fer_pdc_supply.sv
../fer_apb_bfm.sv
fer_pdc_ref_model.sv
fer_pdc_invariant_monitor.sv
tb_fer_pdc.sv
