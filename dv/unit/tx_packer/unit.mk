TESTS += tx_packer
tx_packer.files := dv/unit/tx_packer/tb.f
tx_packer.top := tb_tx_packer
tx_packer.seeds := 1 2 3
