tb_trk.sv
