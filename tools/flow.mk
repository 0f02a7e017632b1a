# Commands of the team's simulator and synthesis tools, included by the Makefile

SIM_TEAM := poppy

POPPY_SOURCES := --timescale 1ns/1ps -Irtl -Idv/tb -F rtl/adc_common.f +define+{define} -F {bench} --top {top}

SIM_BUILD_poppy := poppy sim --lint-only $(POPPY_SOURCES) --cache {work}/cache
SIM_RUN_poppy := poppy sim $(POPPY_SOURCES) --cache {work}/cache --seed {seed} \
  -initreg random:{seed} +TEST={test} +SEED={seed} +PACKETS={packets}

# Synthesis lint: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top adc_top --rules chip --no-latches --check-all \
  --ours rtl/adc_macro_cells.sv --empty-blackboxes \
  -I rtl $$(sed -e '/^\s*$$/d' -e 's|^|rtl/|' rtl/adc_common.f) \
  --lists $(OUT)/elab_$*/ $(if $(filter egress,$*),--define ADC_EGRESS)
