# Reduced synthesis, layout, equivalence and gate-level runs, included by the Makefile

PNR_OUT = $(abspath $(OUT))/pnr
PNR_CONFIG := $(CURDIR)/pnr/config.mk
PNR_CORES ?= 4
PNR_EXE ?= $(shell command -v laypnr)
PNR_REDUCED := rtl/adc_reduced.f
PNR_RESULTS = $(PNR_OUT)/$(1)/flow/results/asap7/adc/$(1)

# Cell models for the netlist runs, typical corner, timing paths left out
GATE_MODELS := $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS := $(addprefix -v $(GATE_MODELS)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_SMOKE_SEED_ingress := 3
GATE_SMOKE_SEED_egress := 4

.PHONY: $(addprefix pnr-synth-,$(BUILDS)) $(addprefix pnr-,$(BUILDS)) $(addprefix pnr-layout-,$(BUILDS)) \
  $(addprefix lec-,$(BUILDS)) $(addprefix gate-,$(BUILDS))

# Netlist of the reduced configuration, with the stage records for the equivalence check
$(addprefix pnr-synth-,$(BUILDS)): pnr-synth-%:
	@rm -rf $(PNR_OUT)/$*/synth && mkdir -p $(PNR_OUT)/$*/synth
	@echo "synthesis of the reduced $* build, log in $(PNR_OUT)/$*/synth"
	@gatesyn tools/synth.tcl layout $(PNR_OUT)/$*/synth $(SYNTH_TOP) $(SYNTH_SDC) \
	  "$(SYNTH_LIBS_SLOW)" "$(SYNTH_LEFS)" $(PNR_REDUCED) rtl/adc_$*.f \
	  > $(PNR_OUT)/$*/synth/synth.log 2>&1 || { tail -20 $(PNR_OUT)/$*/synth/synth.log; exit 1; }
	@cat $(PNR_OUT)/$*/synth/slow.txt

# The stock flow from that netlist to a routed layout, then its figures
define PNR_LAYOUT
	@test -x "$(PNR_EXE)" || { echo "no place and route tool" >&2; exit 1; }
	@test -f $(PNR_OUT)/$(1)/synth/netlist.v || { echo "no $(1) netlist, run make pnr-synth-$(1)" >&2; exit 1; }
	@rm -rf $(PNR_OUT)/$(1)/flow && mkdir -p $(PNR_OUT)/$(1)/flow
	@echo "layout of the reduced $(1) build, log in $(PNR_OUT)/$(1)/flow.log"
	@cd $(PNR_OUT)/$(1)/flow && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_OUT)/$(1)/flow \
	  FLOW_VARIANT=$(1) SYNTH_NETLIST_FILES=$(PNR_OUT)/$(1)/synth/netlist.v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_OUT)/$(1)/flow.log 2>&1 || { tail -30 $(PNR_OUT)/$(1)/flow.log; exit 1; }
	python3 pnr/figures.py $(PNR_OUT)/$(1)/flow/reports/asap7/adc/$(1) \
	  $(PNR_OUT)/$(1)/flow/logs/asap7/adc/$(1) | tee $(PNR_OUT)/$(1)/figures.txt; \
	  exit $${PIPESTATUS[0]}
endef

$(addprefix pnr-,$(BUILDS)): pnr-%: pnr-synth-%
	$(call PNR_LAYOUT,$*)

# The layout alone, from the netlist of an earlier pnr-synth run
$(addprefix pnr-layout-,$(BUILDS)): pnr-layout-%:
	$(call PNR_LAYOUT,$*)

# Routed netlist against the RTL, in two checks that chain: the synthesized netlist against the
# routed one, register by register, then the RTL reference against the synthesized netlist with
# the stage records as hints. The routed netlist alone against the RTL found no answer in an hour,
# because the layout resizes, buffers and rebuilds logic that the stage records do not know.
# The checker refuses inputs in its working folder, so they lie one folder below it.
LEC_THREADS ?= 2
LEC_BUDGET ?= 3600
LEC_LIBS = $(shell printf "'%s', " $(SYNTH_LIBS_SLOW) | sed 's/, $$//')

define LEC_JOB
	@sed -e 's|@TOP@|$(SYNTH_TOP)|g' -e "s|@LIBS@|$(LEC_LIBS)|" -e 's|@THREADS@|$(LEC_THREADS)|' \
	  -e 's|@BUDGET@|$(LEC_BUDGET)|' $(1) > $(2)/job.yaml
	@echo "equivalence, $(3), log in $(2)"
	@cd $(2) && eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  grep -v "search is at work" eqcheck.log | tail -2; \
	  if [ $$status -ne 0 ]; then echo "$(3): not proved equal (exit $$status)" >&2; exit 1; fi
endef

$(addprefix lec-,$(BUILDS)): lec-%:
	@test -f $(call PNR_RESULTS,$*)/6_final.v || { echo "no routed $* netlist, run make pnr-$*" >&2; exit 1; }
	@test -d $(PNR_OUT)/$*/synth/stages || { echo "no $* stage records, run make pnr-synth-$*" >&2; exit 1; }
	@rm -rf $(PNR_OUT)/$*/lec && mkdir -p $(PNR_OUT)/$*/lec/rtl/in $(PNR_OUT)/$*/lec/routed/in
	@gatesyn ref --top $(SYNTH_TOP) -F $(PNR_REDUCED) -F rtl/adc_$*.f \
	  -o $(PNR_OUT)/$*/lec/rtl/in/ref.v --findings $(PNR_OUT)/$*/lec/rtl/findings.txt \
	  > $(PNR_OUT)/$*/lec/rtl/ref.log 2>&1 || { tail -20 $(PNR_OUT)/$*/lec/rtl/ref.log; exit 1; }
	@cp $(PNR_OUT)/$*/synth/netlist.v $(PNR_OUT)/$*/lec/rtl/in/netlist.v
	@cp -r $(PNR_OUT)/$*/synth/stages $(PNR_OUT)/$*/lec/rtl/in/stages
	@cp $(PNR_OUT)/$*/synth/netlist.v $(PNR_OUT)/$*/lec/routed/in/netlist.v
	@cp $(call PNR_RESULTS,$*)/6_final.v $(PNR_OUT)/$*/lec/routed/in/routed.v
	@cmp -s $(PNR_OUT)/$*/synth/netlist.v $(call PNR_RESULTS,$*)/1_2_yosys.v \
	  || { echo "the $* layout was not made from this netlist" >&2; exit 1; }
	$(call LEC_JOB,tools/lec_routed.yaml,$(PNR_OUT)/$*/lec/routed,synthesized and routed $* netlists)
	$(call LEC_JOB,tools/lec.yaml,$(PNR_OUT)/$*/lec/rtl,RTL and synthesized $* netlist)

# Synthesized reduced netlist in the simulator: the X-start reset check, then one top-level test
$(addprefix gate-,$(BUILDS)): gate-%:
	@test -f $(PNR_OUT)/$*/synth/netlist.v || { echo "no $* netlist, run make pnr-synth-$*" >&2; exit 1; }
	@rm -rf $(PNR_OUT)/$*/gate && mkdir -p $(PNR_OUT)/$*/gate
	@sed -e '0,/^module $(SYNTH_TOP)(/s//module $(SYNTH_TOP)_netlist(/' \
	  $(PNR_OUT)/$*/synth/netlist.v > $(PNR_OUT)/$*/gate/netlist.v
	poppy sim --timescale 1ns/1ps -nospecify -Irtl -F $(PNR_REDUCED) rtl/adc_pkg.sv \
	  $(GATE_CELLS) $(PNR_OUT)/$*/synth/netlist.v dv/gate/tb_gate_reset.sv --top tb_gate_reset \
	  --cache $(PNR_OUT)/$*/gate/reset_cache > $(PNR_OUT)/$*/gate/reset.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/$*/gate/reset.log; exit 1; }
	@tail -1 $(PNR_OUT)/$*/gate/reset.log
	poppy sim --timescale 1ns/1ps -nospecify -Irtl -Idv/tb -F $(PNR_REDUCED) \
	  +define+ADC_TB_NETLIST $(if $(filter egress,$*),+define+ADC_EGRESS) rtl/adc_pkg.sv \
	  $(GATE_CELLS) $(PNR_OUT)/$*/gate/netlist.v dv/gate/adc_top_gate.sv -F dv/tb/files.f \
	  --top tb_top --cache $(PNR_OUT)/$*/gate/smoke_cache --seed $(GATE_SMOKE_SEED_$*) \
	  -initreg random:$(GATE_SMOKE_SEED_$*) +TEST=smoke +SEED=$(GATE_SMOKE_SEED_$*) +PACKETS=0 \
	  > $(PNR_OUT)/$*/gate/smoke.log 2>&1 || { tail -20 $(PNR_OUT)/$*/gate/smoke.log; exit 1; }
	@grep -x "TEST smoke PASS" $(PNR_OUT)/$*/gate/smoke.log
