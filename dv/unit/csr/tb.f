tb_csr.sv
fer_regs_dpi.c
