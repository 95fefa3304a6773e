ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/model
MODELS := sx_queue sx_cpl_pipe sx_fn_drain
THREADS ?= 2
MODEL_TIMEOUT ?= 600

.PHONY: all clean rumur

all: $(MODELS:%=$(BUILD)/%.log)

rumur:
	@command -v rumur >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(BUILD)/%.c: %.m | rumur
	@mkdir -p $(BUILD)
	rumur --threads $(THREADS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread

# A model passes only on a clean exit that reports no error.
$(BUILD)/%.log: $(BUILD)/%.bin
	@echo "checking $*"
	@if timeout $(MODEL_TIMEOUT) $< > $@.run 2>&1 && grep -q "No error found" $@.run; then \
	  mv $@.run $@; grep -E "states, .* rules fired" $@; \
	else \
	  tail -n 60 $@.run; echo "$*: model check failed"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
