# Murphi models of the tracker protocol and pipeline

BUILD ?= ../../build/model
RUMUR ?= rumur
RUMURFLAGS ?= --pack-state off
# The verifier reads every state field through generic bit-field helpers,
# which clang inlines and folds far better than gcc (a half to a quarter of
# the CPU time per state), so clang is taken where it is installed.
MODEL_CC ?= $(firstword $(foreach c,clang clang-14,$(shell command -v $(c) 2>/dev/null)) $(CC))
CFLAGS ?= -std=gnu11 -O3 -mcx16
LDLIBS ?= -lpthread
MODEL_TIMEOUT ?= 1200

MODELS := adc_msg adc_trk_pipe

.PHONY: all clean
.SECONDARY:
.DELETE_ON_ERROR:
all: $(MODELS:%=$(BUILD)/%.pass)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection stuck $(RUMURFLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(MODEL_CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# A run passes only if the verifier exits cleanly within the time limit and
# its summary says no error was found.
$(BUILD)/%.pass: $(BUILD)/%
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	states=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	echo "$*: exit $$status, $$states, $$((end - start)) s wall"; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log || [ -z "$$states" ]; then \
	  grep -A3 'error trace for the error' $(BUILD)/$*.log | head -4; \
	  echo "$*: FAILED (see $(BUILD)/$*.log)"; exit 1; \
	fi; \
	echo "$*: $$states, $$((end - start)) s" > $@

clean:
	rm -f $(MODELS:%=$(BUILD)/%.c) $(MODELS:%=$(BUILD)/%) \
	  $(MODELS:%=$(BUILD)/%.log) $(MODELS:%=$(BUILD)/%.pass)
