# bounded check to depth 20 at full widths and unbounded proof at narrow widths, both at 15 places with at most 8 entries live
HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(HERE)/../../build/formal-heap

.PHONY: all bmc prove

all: bmc

bmc prove:
	@mkdir -p $(BUILD)
	cd $(HERE) && TMPDIR=/tmp sby -f -d $(BUILD)/$@ heap.sby $@ > $(BUILD)/$@.log 2>&1; \
	  grep -q "DONE (PASS" $(BUILD)/$@.log || (tail -n 20 $(BUILD)/$@.log; exit 1)
	@grep "summary: engine\|DONE" $(BUILD)/$@.log
