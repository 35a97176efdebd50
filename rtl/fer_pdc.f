+incdir+.
fer_pdc_pkg.sv
fer_sync.sv
fer_ram_1r1w.sv
fer_pdc_intake.sv
fer_pdc_buffer.sv
fer_pdc_drain.sv
fer_pdc_read.sv
fer_pdc_flush.sv
fer_pdc_energy.sv
fer_pdc_pfail.sv
fer_pdc_csr.sv
fer_pdc.sv
