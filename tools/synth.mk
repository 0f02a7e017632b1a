# Synthesis and timing of the full-size design at the slow and fast corners

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF := $(ASAP7_DIR)/lef

SYNTH_OUT := $(OUT)/synth
SYNTH_SDC := syn/adc.sdc
SYNTH_TOP ?= adc_top
STA ?= sta

# RVT cells, with the macro's Liberty last. It has a single timing view, used at both corners.
SYNTH_LIBS_SLOW := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_128x64.lib
SYNTH_LIBS_FAST := $(subst _SS_,_FF_,$(SYNTH_LIBS_SLOW))
SYNTH_LEFS := \
  $(ASAP7_LEF)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_LEF)/fakeregfile_128x64.lef

SYNTH_FIGURES := setup_slack_slow_ps setup_slack_fast_ps hold_slack_fast_ps \
  cells flops macros area_um2 runtime_s

# One design through both corners: folder, top, file list, and "unit" to leave out files not
# yet written
define SYNTH_RUN
	@rm -rf $(1) && mkdir -p $(1)
	@start=$$(date +%s); \
	echo "synthesis of $(2) from $(3), log in $(1)"; \
	gatesyn tools/synth.tcl synth $(1) $(2) $(SYNTH_SDC) "$(SYNTH_LIBS_SLOW)" "$(SYNTH_LEFS)" \
	  $(3) $(4) > $(1)/synth.log 2>&1 || { tail -20 $(1)/synth.log; exit 1; }; \
	gatesyn tools/synth.tcl retime $(1) $(2) $(SYNTH_SDC) "$(SYNTH_LIBS_FAST)" "$(SYNTH_LEFS)" \
	  $(1)/netlist.v > $(1)/retime.log 2>&1 || { tail -20 $(1)/retime.log; exit 1; }; \
	SYNTH_WORDS='hold $(1) $(2) $(SYNTH_SDC) {$(SYNTH_LIBS_FAST)} {} $(1)/netlist.v' \
	  $(STA) -no_init -no_splash -exit tools/synth.tcl > $(1)/hold.log 2>&1 \
	  || { tail -20 $(1)/hold.log; exit 1; }; \
	end=$$(date +%s); \
	cat $(1)/slow.txt $(1)/fast.txt $(1)/hold.txt > $(1)/summary.txt; \
	echo "runtime_s $$((end - start))" >> $(1)/summary.txt
	@for figure in $(SYNTH_FIGURES); do \
	  awk -v key=$$figure '$$1 == key && $$2 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { found = 1 } \
	    END { exit !found }' $(1)/summary.txt \
	  || { echo "$(1): no figure $$figure" >&2; exit 1; }; \
	done
	@cat $(1)/summary.txt
endef

.PHONY: synth synth-unit $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))
	@for build in $(BUILDS); do \
	  sed -e "s/^/$$build /" $(SYNTH_OUT)/$$build/summary.txt; \
	done > $(SYNTH_OUT)/summary.txt
	@echo "summary in $(SYNTH_OUT)/summary.txt"

$(addprefix synth-,$(BUILDS)): synth-%:
	$(call SYNTH_RUN,$(SYNTH_OUT)/$*,$(SYNTH_TOP),rtl/adc_$*.f,)

# One unit alone from the ingress list, such as make synth-unit UNIT=adc_dsp
synth-unit:
	@test -n "$(UNIT)" || { echo "give UNIT=module" >&2; exit 1; }
	$(call SYNTH_RUN,$(SYNTH_OUT)/unit_$(UNIT),$(UNIT),rtl/adc_ingress.f,unit)
