# Commands of the team's simulator and synthesis tools, included by the Makefile

SIM_TEAM := poppy

POPPY_SOURCES := --timescale 1ns/1ps -Irtl -Idv/tb -F rtl/adc_common.f +define+{define} -F {bench} --top {top}

SIM_BUILD_poppy := poppy sim --lint-only $(POPPY_SOURCES) --cache {work}/cache
SIM_RUN_poppy := poppy sim $(POPPY_SOURCES) --cache {work}/cache --seed {seed} \
  -initreg random:{seed} +TEST={test} +SEED={seed} +PACKETS={packets}

# Synthesis lint: no latch, loop, undriven or multiply driven net. The macro stays a black box.
ELAB_CMD = gatesyn lint --top adc_top --rules chip --no-latches --check-all \
  --ours rtl/adc_fakeregfile_128x64_model.sv --blackbox fakeregfile_128x64 \
  -I rtl $$(sed -e '/^\s*$$/d' -e 's|^|rtl/|' rtl/adc_common.f) \
  --lists $(OUT)/elab_$*/ $(if $(filter egress,$*),-D ADC_EGRESS)

include tools/synth.mk
