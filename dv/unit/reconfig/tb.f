tb_reconfig_framer.sv
tb_reconfig.sv
