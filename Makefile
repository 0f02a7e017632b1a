# Ansan-DCU build and test targets
SHELL := /bin/bash
OUT ?= build
JOBS ?= $(shell nproc)
SIM ?= verilator
BUILDS := ingress egress

include tools/flow.mk
include tools/pnr.mk

VERILATOR ?= verilator
SLANG ?= slang

VL_WARN := -Wall
# Loops of more than VL_UNROLL iterations are kept as loops. Unrolled loops over the threads or
# cores, with every function they call inlined into the test coroutine, made the generated C++
# about ten times larger (the tracker's unit testbench compiled for 20 minutes and more).
VL_UNROLL ?= 8
VL_BUILD := $(VERILATOR) --binary --timing --assert $(VL_WARN) -Wno-fatal --unroll-count $(VL_UNROLL) \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv/tb \
  -F rtl/adc_common.f +define+{define} +define+ADC_TB_PART_{folder} -F {bench} --top {top} \
  -Mdir {work}/obj -o sim -j 4 --output-split 3000 --output-split-cfuncs 3000 -CFLAGS {optimize}
VL_RUN := {work}/obj/sim +TEST={test} +SEED={seed} +PACKETS={packets} \
  +verilator+seed+{seed} +verilator+rand+reset+2

KNOWN_FAILS := dv/known_fails.txt

.PHONY: all lint test coverage header-check test-one test-long elab model mutants formal pnr gate lines clean

all: lint test elab

# Lint of each shipped build at full and reduced size, and the RTL's formatting
lint:
	@set -e; for build in $(BUILDS); do for size in "" "-F rtl/adc_reduced.f"; do \
	  echo "lint $$build $${size:+reduced}"; \
	  $(VERILATOR) --lint-only -Wall -Irtl $$size -F rtl/adc_$$build.f --top adc_top; \
	  $(SLANG) -q -Irtl $$size -F rtl/adc_$$build.f --top adc_top; \
	done; done
	@for file in rtl/*.sv; do \
	  verible-verilog-format --flagfile=rtl/verible_format.flags $$file | cmp -s - $$file \
	  || { echo "$$file: not formatted by rtl/verible_format.flags"; exit 1; }; \
	done; echo "RTL formatting matches rtl/verible_format.flags"

# Unit and top-level tests: every list on the team simulator, and the units on Verilator, which
# runs the top level in make coverage
SIM_ARGS := --sim verilator '$(VL_BUILD)' '$(VL_RUN)' \
  --sim $(SIM_TEAM) '$(SIM_BUILD_$(SIM_TEAM))' '$(SIM_RUN_$(SIM_TEAM))'

test:
	python3 dv/run_tests.py --out $(OUT)/test --jobs $(JOBS) --known $(KNOWN_FAILS) $(SIM_ARGS) \
	  --list verilator dv/unit/tests.txt \
	  --list $(SIM_TEAM) dv/unit/tests.txt --list $(SIM_TEAM) dv/tb/tests.txt

# Line, branch and functional coverage of the unit and top-level tests under Verilator, per build.
# The top-level tests are compiled in parts (dv/tb/adc_tb_parts.svh), one image per part and build.
COV_LISTS := dv/unit/tests.txt dv/tb/tests_verilator.txt
COV_OPTIMIZE ?= -O1
VL_COV_BUILD := $(VL_BUILD) --coverage-line --coverage-user dv/cov/testbench.vlt \
  -CFLAGS $(COV_OPTIMIZE)
VL_COV_RUN := $(VL_RUN) +verilator+coverage+file+{work}/{test}.{seed}.dat

coverage:
	rm -rf $(OUT)/coverage
	python3 dv/run_tests.py --out $(OUT)/coverage/runs --jobs $(JOBS) --known $(KNOWN_FAILS) \
	  --sim verilator '$(VL_COV_BUILD)' '$(VL_COV_RUN)' $(addprefix --list verilator ,$(COV_LISTS))
	python3 dv/cov/report.py --runs $(OUT)/coverage/runs --out $(OUT)/coverage $(addprefix --list ,$(COV_LISTS)) \
	  --exclusions dv/cov/exclusions.txt --points dv/cov/cover_points.txt --known $(KNOWN_FAILS)

# The C register header against the offsets and reset values the register test printed
HEADER_LOGS ?= $(OUT)/test/logs
header-check:
	@mkdir -p $(OUT)/header
	gcc -std=c99 -Wall -Wextra -Werror -O2 -Isw dv/unit/regs/header_check.c -o $(OUT)/header/check
	@set -e; for build in ingress egress; do \
	  log=$$(ls $(HEADER_LOGS)/*tb_regs.unit.$$build.*.log 2>/dev/null | head -1); \
	  if [ -z "$$log" ]; then echo "no register test log for $$build"; exit 1; fi; \
	  grep '^reg ' "$$log" > $(OUT)/header/bench_$$build.txt || true; \
	  if [ ! -s $(OUT)/header/bench_$$build.txt ]; then echo "no register list in $$log"; exit 1; fi; \
	  $(OUT)/header/check $$build > $(OUT)/header/c_$$build.txt; \
	  diff $(OUT)/header/bench_$$build.txt $(OUT)/header/c_$$build.txt; \
	  echo "register header matches the $$build register test ($$(wc -l < $(OUT)/header/c_$$build.txt) registers)"; \
	done

# One list on one simulator, for example make test-one LIST=dv/tb/tests.txt SIM=verilator
test-one:
	python3 dv/run_tests.py --out $(OUT)/one --jobs $(JOBS) $(SIM_ARGS) --list $(SIM) $(LIST)

# One million packets
test-long:
	python3 dv/run_tests.py --out $(OUT)/long --jobs $(JOBS) --timeout 7200 $(SIM_ARGS) \
	  --list $(SIM_TEAM) dv/tb/tests_long.txt

# Synthesis lint of the whole design
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(OUT)/elab_$*
	$(ELAB_CMD)

# Planted RTL faults, each run against the unit test that must catch it
mutants:
	python3 dv/mutants/run.py dv/mutants/mutants.tsv $(MUTANTS) --out $(OUT)/mutants --jobs $(JOBS) \
	  --build-cmd '$(SIM_BUILD_$(SIM_TEAM))' --run-cmd '$(SIM_RUN_$(SIM_TEAM))'

# Proofs of the tracker and the semaphore unit at small sizes, run side by side. A task that
# fails, times out or stays undecided fails the target, unless its failure is listed as known.
FORMAL_TIMEOUT ?= 900

formal:
	python3 formal/sby/run.py --out $(abspath $(OUT))/formal --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --known $(KNOWN_FAILS) $(FORMAL_TASKS)

# Layout of the reduced configuration with its equivalence checks, and the synthesized
# netlists in the simulator, all outside CI
pnr: $(addprefix pnr-,$(BUILDS))
	$(MAKE) $(addprefix lec-,$(BUILDS))

gate: $(addprefix gate-,$(BUILDS))

# Murphi models of the ordering protocol, outside CI
model:
	$(MAKE) -C formal/murphi

lines:
	python3 dv/line_counts.py

clean:
	rm -rf $(OUT)
