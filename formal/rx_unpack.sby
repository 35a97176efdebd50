[options]
# Eight entries keep the induction near two minutes. At 64 the last
# induction step had not finished after ten minutes.
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -DFER_RAM_BEHAVIOURAL -I rtl rtl/fer_pkg.sv rtl/fer_ram_1r1w.sv rtl/fer_rx_credit.sv rtl/fer_rx_unpack.sv fer_rx_credit_props.sv fer_rx_unpack_track.sv fer_rx_unpack_props.sv fer_rx_unpack_fv.sv --top fer_rx_unpack_fv -G SLOT_DEPTH=8
prep -top fer_rx_unpack_fv

[files]
rtl/fer_pkg.sv rtl/fer_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_ram_1r1w.sv rtl/fer_ram_1r1w.sv
rtl/fer_rx_credit.sv rtl/fer_rx_credit.sv
rtl/fer_rx_unpack.sv rtl/fer_rx_unpack.sv
formal/fer_rx_credit_props.sv
formal/fer_rx_unpack_track.sv
formal/fer_rx_unpack_props.sv
formal/fer_rx_unpack_fv.sv
