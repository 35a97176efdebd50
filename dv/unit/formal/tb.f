../../../formal/fer_rx_unpack_track.sv
../../../formal/fer_tx_packer_track.sv
../../../formal/fer_rx_unpack_sva.sv
../../../formal/fer_rx_credit_sva.sv
../../../formal/fer_tx_packer_sva.sv
../../../formal/fer_fec_dec_sva.sv
../../../formal/fer_lane_rx_lane_sva.sv
../../../formal/fer_lane_rx_sva.sv
tb_formal_props.sv
