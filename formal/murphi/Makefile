# Murphi models of the tracker protocol and pipeline

BUILD ?= ../../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -std=gnu11 -O2 -mcx16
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
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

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
