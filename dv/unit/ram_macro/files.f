+define+SYNTHESIS
../../../rtl/adc_fakeregfile_128x64_model.sv
../ram/tb_ram.sv
