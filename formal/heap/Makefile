# bounded check of the first 19 cycles at full widths, and unbounded proofs at narrow widths with at most 8 entries live (prove) and with every place in use (full), all at 15 places
HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(HERE)/../../build/formal-heap

.PHONY: all bmc prove full

all: bmc

bmc prove full:
	@mkdir -p $(BUILD)
	cd $(HERE) && TMPDIR=/tmp sby -f -d $(BUILD)/$@ heap.sby $@ > $(BUILD)/$@.log 2>&1; \
	  grep -q "DONE (PASS" $(BUILD)/$@.log || (tail -n 20 $(BUILD)/$@.log; exit 1)
	@grep "summary: engine\|DONE" $(BUILD)/$@.log
