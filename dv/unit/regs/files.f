+incdir+.
tb_regs.sv
