PORTS_RX_CASES := busy_sent lookup_16x8 lookup_16x64 lookup_32x32 lookup_64x16 input_rate_a input_rate_b grant_pacing \
  grant_pacing_registers probe_overtakes_first
PORTS_RX_TARGETS := $(addprefix test-ports-rx-,$(subst _,-,$(PORTS_RX_CASES)))

TESTS += $(PORTS_RX_TARGETS)

.PHONY: $(PORTS_RX_TARGETS)

$(PORTS_RX_TARGETS): test-ports-rx-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_ports_rx,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
