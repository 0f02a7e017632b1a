adc_tb_if.sv
adc_tb_pkg.sv
adc_tb_props.sv
tb_top.sv
