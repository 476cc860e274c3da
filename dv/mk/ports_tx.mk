PORTS_TX_CASES := peer_reset_incarnation sender_srpt_order sender_srpt_random completion_order give_up_ring_full \
  give_up_descriptors_held give_up_headers_held give_up_input_stalled
PORTS_TX_TARGETS := $(addprefix test-ports-tx-,$(subst _,-,$(PORTS_TX_CASES)))

TESTS += $(PORTS_TX_TARGETS)

.PHONY: $(PORTS_TX_TARGETS)

$(PORTS_TX_TARGETS): test-ports-tx-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_ports_tx,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
