INBOUND_LISTS    := rtl/common/common.f rtl/inbound/inbound.f
INBOUND_CHECKERS := $(ROOT)/dv/checkers/bln_common_checker.sv $(ROOT)/dv/checkers/bln_inbound_state_checker.sv

TESTS += test-inbound

test-inbound:
	$(call run_cocotb,$(BUILD)/$@,bln_inbound_state,$(call files,$(INBOUND_LISTS)) $(INBOUND_CHECKERS),test_inbound_state,$(ROOT)/dv/unit/inbound,$(call random_start,17,bln_inbound_state))

TESTS += test-drain-monitor

test-drain-monitor:
	$(call run_cocotb,$(BUILD)/$@,bln_drain_monitor,$(call files,$(INBOUND_LISTS)) $(INBOUND_CHECKERS),test_drain_monitor,$(ROOT)/dv/unit/inbound,$(call random_start,19,bln_drain_monitor))
