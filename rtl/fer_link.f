+incdir+.
fer_pkg.sv
fer_gf_pkg.sv
fer_lane_pkg.sv
fer_sync.sv
fer_ram_1r1w.sv
fer_tx_packer.sv
fer_fec_enc.sv
fer_lane_tx.sv
fer_lane_rx_lane.sv
fer_lane_rx.sv
fer_fec_dec.sv
fer_rx_check.sv
fer_rx_credit.sv
fer_rx_unpack.sv
fer_contain.sv
fer_reconfig_pkg.sv
fer_reconfig_health.sv
fer_reconfig_sched.sv
fer_reconfig.sv
fer_csr_log.sv
fer_csr_events.sv
fer_csr.sv
fer_link.sv
