# Murphi models of the map protocol and the bft_mapc pipeline, checked with rumur

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_NAMES := map_protocol mapc_pipeline
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
RUMUR_FLAGS := --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck
MODEL_CC ?= cc
MODEL_CFLAGS := -std=c11 -O2 -mcx16

.PHONY: model

model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .log,$(MODEL_NAMES)))

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run fails on any error, on a deadlock and on hitting the time limit
$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) ./$< > $@.tmp 2>&1; status=$$?; \
	end=$$(date +%s); \
	echo "wall time: $$((end - start)) s" >> $@.tmp; \
	grep -E "states, .* rules fired|No error found|error\(s\) found" $@.tmp; \
	tail -n 1 $@.tmp; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $@.tmp; then \
	  echo "$*: FAILED (exit status $$status, log in $@.tmp)"; exit 1; \
	fi; \
	mv $@.tmp $@
