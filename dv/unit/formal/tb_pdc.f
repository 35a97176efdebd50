../../../formal/fer_pdc_buffer_sva.sv
../../../formal/fer_pdc_flush_sva.sv
../../../formal/fer_pdc_drain_sva.sv
tb_pdc_formal_props.sv
