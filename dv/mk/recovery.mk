RECOVERY_CASES := probe_priority level0_backlog stalled_input probe_overtakes probe_held_upstream late_send slow_sender_dropped \
  duplicate_at_busy_limit timer_registers forced_cost refusal_after_allocation forced_under_loss
RECOVERY_TARGETS := $(addprefix test-recovery-,$(subst _,-,$(RECOVERY_CASES)))

TESTS += $(RECOVERY_TARGETS)

.PHONY: $(RECOVERY_TARGETS)

$(RECOVERY_TARGETS): test-recovery-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_recovery,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
