PORTS_BACKLOG_CASES := tx_completions rx_last_packet single_packet_dropped descriptors_held_control header_held_bound
PORTS_BACKLOG_TARGETS := $(addprefix test-ports-backlog-,$(subst _,-,$(PORTS_BACKLOG_CASES)))

TESTS += $(PORTS_BACKLOG_TARGETS)

.PHONY: $(PORTS_BACKLOG_TARGETS)

$(PORTS_BACKLOG_TARGETS): test-ports-backlog-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_ports_backlog,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
