RINGS_PYTHONPATH := $(ROOT)/dv
RINGS_SOURCES     = $(call files,rtl/bln_rdt.f) $(wildcard $(ROOT)/dv/checkers/*.sv)

# one target, and so one verdict, for each ring, interrupt and register test
RINGS_CASES := cmd_ring_wrap cmd_ring_empty cmd_ring_full doorbell_during_fetch cpl_ring_wrap cpl_ring_full \
  cmd_read_error cpl_write_error irq_threshold irq_same_cycle registers counters counter_carry axi_master_rules
RINGS_TARGETS := $(addprefix test-rings-,$(subst _,-,$(RINGS_CASES)))

TESTS += $(RINGS_TARGETS)

.PHONY: $(RINGS_TARGETS)

$(RINGS_TARGETS): test-rings-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(RINGS_SOURCES),tests.test_rings,$(RINGS_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')
