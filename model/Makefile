# protocol and pipeline models, run outside CI; each must finish within five minutes without an error or deadlock
HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD   ?= $(HERE)/../build/model
THREADS ?= 8
CFLAGS  := -O2 -mcx16
MODELS  := protocol protocol3 pipeline

# the protocol model once more at three messages, with no reset and no liveness check
THREE := -e 's/^  NMSG : 2;/  NMSG : 3;/' -e 's/^  RESETS : 1;/  RESETS : 0;/' \
  -e 's/^  CHECK_LIVENESS : true;/  CHECK_LIVENESS : false;/'

.PHONY: all $(MODELS)

all: $(MODELS)

$(BUILD)/protocol.m $(BUILD)/pipeline.m: $(BUILD)/%.m: $(HERE)/%.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/protocol3.m: $(HERE)/protocol.m
	@mkdir -p $(BUILD)
	sed $(THREE) $< > $@

$(MODELS): %: $(BUILD)/%.m
	rumur --deadlock-detection stuttering --threads $(THREADS) --output $(BUILD)/$@.c $<
	cc $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@start=$$(date +%s); timeout 300 $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || (tail -n 40 $(BUILD)/$@.log; exit 1); \
	  echo "$@: $$(grep -E 'states, .* rules fired' $(BUILD)/$@.log | tr -s ' \t' ' '), $$(( $$(date +%s) - start )) s wall, $(THREADS) threads"
