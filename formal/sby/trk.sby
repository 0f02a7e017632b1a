[tasks]
order
loss
turn
order_wide
loss_wide
turn_wide
retag
progress
progress_domains
expiry
cover
cover_wide
cover_retag
cover_response

[options]
vcd_sim on
order: mode bmc
order: depth 14
loss: mode bmc
loss: depth 15
turn: mode bmc
turn: depth 14
order_wide: mode bmc
order_wide: depth 11
loss_wide: mode bmc
loss_wide: depth 11
turn_wide: mode bmc
turn_wide: depth 10
retag: mode bmc
retag: depth 14
progress: mode bmc
progress: depth 21
progress_domains: mode bmc
progress_domains: depth 30
expiry: mode bmc
expiry: depth 29
cover: mode cover
cover: depth 16
cover_wide: mode cover
cover_wide: depth 14
cover_retag: mode cover
cover_retag: depth 14
cover_response: mode cover
cover_response: depth 15

[engines]
order: abc bmc3
loss: abc bmc3
turn: abc bmc3
order_wide: abc bmc3
loss_wide: abc bmc3
turn_wide: abc bmc3
retag: abc bmc3
progress: abc bmc3
progress_domains: abc bmc3
expiry: abc bmc3
cover: btor btormc
cover_wide: btor btormc
cover_retag: btor btormc
cover_response: btor btormc

[script]
order: read_slang -D FV_ORDER -F small.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
loss: read_slang -D FV_LOSS -F small.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
turn: read_slang -D FV_TURN -F small.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
order_wide: read_slang -D FV_ORDER -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
loss_wide: read_slang -D FV_LOSS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
turn_wide: read_slang -D FV_TURN -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
retag: read_slang -D FV_ORDER -D FV_NARROW -D FV_FEW_THREADS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
progress: read_slang -D FV_PROGRESS -D FV_NARROW -D FV_ONE_DOMAIN -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
progress_domains: read_slang -D FV_PROGRESS -D FV_NARROW -D FV_FEW_THREADS -G PROGRESS_BOUND=16 -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
expiry: read_slang -D FV_EXPIRY -D FV_NARROW -D FV_ONE_DOMAIN -D FV_FEW_THREADS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
cover: read_slang -D FV_COVER_REUSE -F small.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
cover_wide: read_slang -D FV_FEW_THREADS -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
cover_retag: read_slang -D FV_NARROW -D FV_FEW_THREADS -D FV_COVER_RETAG -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
cover_response: read_slang -D FV_NARROW -D FV_ONE_DOMAIN -D FV_FEW_THREADS -D FV_COVER_RESPONSE -F size.f -F rtl/adc_common.f fv_trk.sv --top fv_trk
prep -top fv_trk

[files]
rtl/ ../../rtl/
size.f trk_size.f
small.f trk_small.f
fv_trk.sv
