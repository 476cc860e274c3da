GAPS_CASES := short_tick_late_send late_send_backpressure early_probes_under_loss
GAPS_TARGETS := $(addprefix test-gaps-,$(subst _,-,$(GAPS_CASES)))

TESTS += $(GAPS_TARGETS) test-timer-gaps

.PHONY: $(GAPS_TARGETS) test-timer-gaps

$(GAPS_TARGETS): test-gaps-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_gaps,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')

test-timer-gaps:
	$(call run_cocotb,$(BUILD)/test-timer-gaps,bln_timer_wheel,$(TIMER_SOURCES) $(TIMER_CHECKERS),test_timer_gaps,$(ROOT)/dv/unit/timer,$(call random_start,7,bln_timer_wheel))

GAPS2_CASES := refused_then_tombstoned
GAPS2_TARGETS := $(addprefix test-gaps-,$(subst _,-,$(GAPS2_CASES)))

TESTS += $(GAPS2_TARGETS) test-sender-gaps

.PHONY: $(GAPS2_TARGETS) test-sender-gaps

$(GAPS2_TARGETS): test-gaps-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_gaps2,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')

test-sender-gaps:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_gaps,$(ROOT)/dv/unit/sender)
