tb_pdc_read.sv
