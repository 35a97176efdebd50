[options]
# head passing a waiting flush's barrier by the whole buffer takes ten
# cycles after reset to reach, so the base case runs eleven
mode prove
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -DFER_RAM_BEHAVIOURAL -I rtl rtl/fer_pdc_pkg.sv rtl/fer_pdc_flush.sv fer_pdc_flush_props.sv fer_pdc_flush_fv.sv --top fer_pdc_flush_fv -G DEPTH=4 -G FLUSHES=3
prep -top fer_pdc_flush_fv

[files]
rtl/fer_pdc_pkg.sv rtl/fer_pdc_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_pdc_flush.sv rtl/fer_pdc_flush.sv
formal/fer_pdc_flush_props.sv
formal/fer_pdc_flush_fv.sv
