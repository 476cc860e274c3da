# counterexamples of the protocol and pipeline models, replayed at the top
TESTS += test-loss-pipeline-cases

.PHONY: test-loss-pipeline-cases

test-loss-pipeline-cases:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_protocol_cases,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_model_cases$$')
