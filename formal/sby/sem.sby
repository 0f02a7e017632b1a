[tasks]
owner
cover

[options]
owner: mode bmc
owner: depth 11
cover: mode cover
cover: depth 12

[engines]
owner: abc bmc3
cover: smtbmc yices

[script]
read_slang -F size.f -F rtl/adc_common.f fv_sem.sv --top fv_sem
prep -top fv_sem

[files]
rtl/ ../../rtl/
size.f sem_size.f
fv_sem.sv
