# protocol and pipeline models, run outside CI; each must finish within five minutes without an error or deadlock
HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD   ?= $(HERE)/../build
OUT     := $(BUILD)/model
THREADS ?= 8
CFLAGS  := -O2 -mcx16
MODELS  := protocol protocol_reset protocol_overlap protocol3 pipeline

# the protocol model with one reset in place of the duplication, the receiver's incarnation known from the start
# and no liveness check
RESET := -e 's/^  DUPS : 1;/  DUPS : 0;/' -e 's/^  RESETS : 0;/  RESETS : 1;/' \
  -e 's/^  CHECK_LIVENESS : true;/  CHECK_LIVENESS : false;/' -e 's/^  FIRST_CONTACT : true;/  FIRST_CONTACT : false;/'

# the protocol model with both messages holding an MSN at once, first contact, no duplication and no
# liveness check
OVERLAP := -e 's/^  MAX_LIVE : 1;/  MAX_LIVE : 2;/' -e 's/^  DUPS : 1;/  DUPS : 0;/' \
  -e 's/^  CHECK_LIVENESS : true;/  CHECK_LIVENESS : false;/'

# the protocol model once more at three single-packet messages, with the receiver's incarnation known from the
# start, no duplication and no liveness check; packet 0 is never clipped, so the clip covers go
THREE := -e 's/^  NMSG : 2;/  NMSG : 3;/' -e 's/^  MAX_LIVE : 1;/  MAX_LIVE : 2;/' -e 's/^  BIG_LENGTH : 2;/  BIG_LENGTH : 1;/' -e 's/^  DUPS : 1;/  DUPS : 0;/' \
  -e 's/^  CHECK_LIVENESS : true;/  CHECK_LIVENESS : false;/' -e 's/^  FIRST_CONTACT : true;/  FIRST_CONTACT : false;/' \
  -e '/^cover /d'

.PHONY: all $(MODELS)

all: $(MODELS)

$(OUT)/protocol.m $(OUT)/pipeline.m: $(OUT)/%.m: $(HERE)/%.m
	@mkdir -p $(OUT)
	cp $< $@

$(OUT)/protocol3.m: $(HERE)/protocol.m
	@mkdir -p $(OUT)
	sed $(THREE) $< > $@

$(OUT)/protocol_reset.m: $(HERE)/protocol.m
	@mkdir -p $(OUT)
	sed $(RESET) $< > $@

$(OUT)/protocol_overlap.m: $(HERE)/protocol.m
	@mkdir -p $(OUT)
	sed $(OVERLAP) $< > $@

$(MODELS): %: $(OUT)/%.m
	rumur --deadlock-detection stuttering --threads $(THREADS) --output $(OUT)/$@.c $<
	cc $(CFLAGS) -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@start=$$(date +%s); timeout 300 $(OUT)/$@ > $(OUT)/$@.log 2>&1 || { grep -vE 'states explored|liveness constraints' $(OUT)/$@.log | tail -n 40; \
	  echo "$@: error, or no result within 300 s"; exit 1; }; \
	  echo "$@: $$(grep -E 'states, .* rules fired' $(OUT)/$@.log | tr -s ' \t' ' '), $$(( $$(date +%s) - start )) s wall, $(THREADS) threads"
