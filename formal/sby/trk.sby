[tasks]
order
loss
turn
progress
expiry
cover
expiry_cover

[options]
order: mode bmc
order: depth 11
loss: mode bmc
loss: depth 11
turn: mode bmc
turn: depth 10
progress: mode bmc
progress: depth 18
expiry: mode bmc
expiry: depth 28
cover: mode cover
cover: depth 14
expiry_cover: mode cover
expiry_cover: depth 28

[engines]
order: abc bmc3
loss: abc bmc3
turn: abc bmc3
progress: abc bmc3
expiry: abc bmc3
cover: smtbmc yices
expiry_cover: smtbmc yices

[script]
order: read_slang -D FV_ORDER -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
loss: read_slang -D FV_LOSS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
turn: read_slang -D FV_TURN -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
progress: read_slang -D FV_PROGRESS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
expiry: read_slang -D FV_EXPIRY -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
expiry_cover: read_slang -D FV_EXPIRY_COVER -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
cover: read_slang -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
prep -top fv_trk

[files]
rtl/ ../../rtl/
size.f trk_size.f
fv_trk.sv
