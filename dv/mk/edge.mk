EDGE_CASES := final_refused_again grant_in_final_backoff give_up_saturation abort_past_window backoff_into_give_up
EDGE_TARGETS := $(addprefix test-edge-,$(subst _,-,$(EDGE_CASES)))

TESTS += $(EDGE_TARGETS)

.PHONY: $(EDGE_TARGETS)

$(EDGE_TARGETS): test-edge-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_edge,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
