PORTS_HOLD_CASES := retransmission_held header_held completion_stall short_stall silent_peer_stall
PORTS_HOLD_TARGETS := $(addprefix test-ports-hold-,$(subst _,-,$(PORTS_HOLD_CASES)))

TESTS += $(PORTS_HOLD_TARGETS)

.PHONY: $(PORTS_HOLD_TARGETS)

$(PORTS_HOLD_TARGETS): test-ports-hold-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_ports_hold,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
