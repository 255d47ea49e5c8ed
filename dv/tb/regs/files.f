tb_regs_header.sv
