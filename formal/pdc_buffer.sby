[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -DFER_RAM_BEHAVIOURAL -I rtl rtl/fer_pdc_pkg.sv rtl/fer_ram_1r1w.sv rtl/fer_pdc_intake.sv rtl/fer_pdc_buffer.sv fer_pdc_buffer_props.sv fer_pdc_buffer_fv.sv --top fer_pdc_buffer_fv -G DEPTH=8 -G READS=3
prep -top fer_pdc_buffer_fv

[files]
rtl/fer_pdc_pkg.sv rtl/fer_pdc_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_ram_1r1w.sv rtl/fer_ram_1r1w.sv
rtl/fer_pdc_intake.sv rtl/fer_pdc_intake.sv
rtl/fer_pdc_buffer.sv rtl/fer_pdc_buffer.sv
formal/fer_pdc_buffer_props.sv
formal/fer_pdc_buffer_fv.sv
