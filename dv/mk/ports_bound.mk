PORTS_BOUND_CASES := aborted_after_hold silent_peer_slow_host long_stall
PORTS_BOUND_TARGETS := $(addprefix test-ports-bound-,$(subst _,-,$(PORTS_BOUND_CASES)))

TESTS += $(PORTS_BOUND_TARGETS)

.PHONY: $(PORTS_BOUND_TARGETS)

$(PORTS_BOUND_TARGETS): test-ports-bound-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_ports_bound,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
