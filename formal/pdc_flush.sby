[options]
# A loss reported after the buffer has filled past the head of its start
# takes nine cycles to reach, so the base case runs ten.
mode prove
depth 10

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
