tb_inq.sv
