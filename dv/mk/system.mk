SYSTEM_SOURCES = $(call files,rtl/bln_rdt.f) $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/bln_rdt_pair.sv

# two engines joined through the fabric model, one target and verdict for each test
PAIR_TARGETS := test-pair-both-ways test-pair-lossy test-pair-reset-a test-pair-reset-b test-pair-slow-host-loopback test-pair-descriptors-held
SYSTEM_TARGETS := $(PAIR_TARGETS) test-throughput-256 test-idle-window

TESTS += $(SYSTEM_TARGETS)

.PHONY: $(SYSTEM_TARGETS)

$(PAIR_TARGETS): test-pair-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt_pair,$(SYSTEM_SOURCES),tests.test_pair,$(ROOT)/dv,,COCOTB_TEST_FILTER='[.]test_pair_$(subst -,_,$*)$$')

test-throughput-256:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt_pair,$(SYSTEM_SOURCES),tests.test_throughput,$(ROOT)/dv,,COCOTB_TEST_FILTER='[.]test_throughput_256$$')

# the waveform of the idle window goes to idle.vcd in the run folder
test-idle-window:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt_pair,$(SYSTEM_SOURCES),tests.test_idle,$(ROOT)/dv,+idle_vcd=idle.vcd,COCOTB_TEST_FILTER='[.]test_idle_window$$')
