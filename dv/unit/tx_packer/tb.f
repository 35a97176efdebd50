tb_tx_packer.sv
