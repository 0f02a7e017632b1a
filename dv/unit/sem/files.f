tb_sem.sv
../../tb/adc_tb_props.sv
