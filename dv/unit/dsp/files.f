tb_dsp.sv
