[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFER_NO_ASSERT -I rtl rtl/fer_pkg.sv rtl/fer_tx_packer.sv fer_tx_packer_track.sv fer_tx_packer_props.sv fer_tx_packer_fv.sv --top fer_tx_packer_fv
prep -top fer_tx_packer_fv

[files]
rtl/fer_pkg.sv rtl/fer_pkg.sv
rtl/fer_assert.svh rtl/fer_assert.svh
rtl/fer_tx_packer.sv rtl/fer_tx_packer.sv
formal/fer_tx_packer_track.sv
formal/fer_tx_packer_props.sv
formal/fer_tx_packer_fv.sv
