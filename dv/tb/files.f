adc_tb_if.sv
adc_tb_pkg.sv
tb_top.sv
