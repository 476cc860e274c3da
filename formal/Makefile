# formal checks of the units that have them; a bounded check states its depth in its .sby file
HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(HERE)/../build/formal
# an undecided proof is a failure, so each one runs under this limit in seconds
PROOF_TIMEOUT ?= 1200

PROOFS := free-list outbound-free-list grant-active timer-wheel timer-wheel-cover heap-prove
# longer runs, outside CI
LONG_PROOFS := grant-active-full heap-prove-full

.PHONY: all heap $(PROOFS) $(LONG_PROOFS)

all: heap $(PROOFS)

heap:
	$(MAKE) -C $(HERE)/heap bmc

# proof: target, folder, task
define proof
$(1):
	@rm -rf $(BUILD)/$(2)-$(3) && mkdir -p $(BUILD)
	@cd $(HERE)/$(2) && TMPDIR=/tmp timeout $(PROOF_TIMEOUT) sby -f -d $(BUILD)/$(2)-$(3) $(2).sby $(3) \
	  > $(BUILD)/$(2)-$(3).log 2>&1; grep -q "DONE (PASS" $(BUILD)/$(2)-$(3).log \
	  || (tail -n 20 $(BUILD)/$(2)-$(3).log; echo "formal: $(1) did not pass"; exit 1)
	@grep "summary: engine\|DONE" $(BUILD)/$(2)-$(3).log
endef

$(eval $(call proof,free-list,free_list,prove))
$(eval $(call proof,outbound-free-list,outbound_free_list,prove))
$(eval $(call proof,grant-active,grant_active,prove))
$(eval $(call proof,grant-active-full,grant_active,full))
$(eval $(call proof,timer-wheel,timer_wheel,prove))
$(eval $(call proof,timer-wheel-cover,timer_wheel,cover))
$(eval $(call proof,heap-prove,heap,prove))
$(eval $(call proof,heap-prove-full,heap,full))
