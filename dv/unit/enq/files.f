tb_enq.sv
