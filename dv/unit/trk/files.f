tb_trk.sv
../../tb/adc_tb_props.sv
