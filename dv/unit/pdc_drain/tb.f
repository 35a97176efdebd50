tb_pdc_drain.sv
