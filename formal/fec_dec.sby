[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -I rtl rtl/fer_pkg.sv rtl/fer_gf_pkg.sv rtl/fer_fec_dec.sv fer_fec_dec_props.sv fer_fec_dec_fv.sv --top fer_fec_dec_fv
prep -top fer_fec_dec_fv

[files]
rtl/fer_pkg.sv rtl/fer_pkg.sv
rtl/fer_gf_pkg.sv rtl/fer_gf_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_fec_dec.sv rtl/fer_fec_dec.sv
formal/fer_fec_dec_props.sv
formal/fer_fec_dec_fv.sv
