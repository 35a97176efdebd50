tb_pdc_buffer.sv
