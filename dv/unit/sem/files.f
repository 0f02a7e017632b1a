tb_sem.sv
