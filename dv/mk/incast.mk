INCAST_CASES := srpt equal_remaining one_byte unaligned_lengths grant_across_retransmit table_full_burst
LOSS_CASES := incast incast_light line_rate_small hole_timeout single_packet_probe starved_grant peer_abort resend_timeout \
  table_full_busy sender_restart data_after_peer_abort abort_before_new_incarnation end_pairing refusal_overtaken \
  window_refusals held_back_probe hole_past_bit
INCAST_TARGETS := $(addprefix test-incast-,$(subst _,-,$(INCAST_CASES)))
LOSS_TARGETS := $(addprefix test-loss-,$(subst _,-,$(LOSS_CASES)))

TESTS += $(INCAST_TARGETS) $(LOSS_TARGETS)

.PHONY: $(INCAST_TARGETS) $(LOSS_TARGETS) test-incast-srpt-long

$(INCAST_TARGETS): test-incast-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_incast,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')

$(LOSS_TARGETS): test-loss-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_loss,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')

# the incast at a larger size, outside the test list
test-incast-srpt-long:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_incast,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_srpt_long$$')
