# Ansan-DCU build and test targets
SHELL := /bin/bash
OUT ?= build
JOBS ?= $(shell nproc)
SIM ?= verilator
BUILDS := ingress egress

include tools/flow.mk

VERILATOR ?= verilator
SLANG ?= slang

VL_WARN := -Wall
VL_BUILD := $(VERILATOR) --binary --timing --assert $(VL_WARN) -Wno-fatal \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv/tb \
  -F rtl/adc_common.f +define+{define} -F {bench} --top {top} \
  -Mdir {work}/obj -o sim -j 8 --output-split 3000 --output-split-cfuncs 3000 -CFLAGS -O1
VL_RUN := {work}/obj/sim +TEST={test} +SEED={seed} +PACKETS={packets} \
  +verilator+seed+{seed} +verilator+rand+reset+2

SIM_BUILD_verilator := $(VL_BUILD)
SIM_RUN_verilator := $(VL_RUN)

TEST_LISTS ?= dv/unit/tests.txt dv/tb/tests.txt
KNOWN_FAILS := dv/known_fails.txt

.PHONY: all lint test test-all test-long elab model mutants clean

all: lint test elab

# Lint of each shipped build
lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint $$build"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -F rtl/adc_$$build.f --top adc_top; \
	  $(SLANG) -q -Irtl -F rtl/adc_$$build.f --top adc_top; \
	done

# Unit and top-level tests on one simulator
test:
	python3 dv/run_tests.py $(TEST_LISTS) --out $(OUT)/test_$(SIM) --jobs $(JOBS) \
	  --known $(KNOWN_FAILS) \
	  --build-cmd '$(SIM_BUILD_$(SIM))' --run-cmd '$(SIM_RUN_$(SIM))'

# Both simulators
test-all:
	$(MAKE) test SIM=verilator
	$(MAKE) test SIM=$(SIM_TEAM)

# One million packets
test-long:
	python3 dv/run_tests.py dv/tb/tests_long.txt --out $(OUT)/long_$(SIM) --jobs $(JOBS) \
	  --timeout 7200 --build-cmd '$(SIM_BUILD_$(SIM))' --run-cmd '$(SIM_RUN_$(SIM))'

# Synthesis lint of the whole design
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(OUT)/elab_$*
	$(ELAB_CMD)

# Planted RTL faults, each run against the unit test that must catch it
mutants:
	python3 dv/mutants/run.py dv/mutants/mutants.tsv --out $(OUT)/mutants --jobs $(JOBS) \
	  --build-cmd '$(VL_BUILD)' --run-cmd '$(VL_RUN)'

# Murphi models of the ordering protocol, outside CI
model:
	$(MAKE) -C formal/murphi

clean:
	rm -rf $(OUT)
