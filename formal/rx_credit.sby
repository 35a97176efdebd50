[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -I rtl rtl/fer_pkg.sv rtl/fer_rx_credit.sv fer_rx_credit_props.sv fer_rx_credit_fv.sv --top fer_rx_credit_fv
prep -top fer_rx_credit_fv

[files]
rtl/fer_pkg.sv rtl/fer_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_rx_credit.sv rtl/fer_rx_credit.sv
formal/fer_rx_credit_props.sv
formal/fer_rx_credit_fv.sv
