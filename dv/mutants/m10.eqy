# m10: the default increment of counter slots that have no register
[gold]
plugin -i slang
read_slang -D SYNTHESIS -I rtl rtl/adc_pkg.sv rtl/adc_regs.sv --top adc_regs
prep -top adc_regs

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I rtl rtl/adc_pkg.sv build/mutants/m10/rtl/adc_regs.sv --top adc_regs
prep -top adc_regs

# Only the unused slots of inc_d differ, and nothing reads them
[match adc_regs]
gold-nomatch inc_d
gate-nomatch inc_d

[strategy sby]
use sby
depth 5
engine smtbmc
