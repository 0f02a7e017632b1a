tb_err.sv
