SENDER_LISTS    := rtl/common/common.f rtl/heap/heap.f rtl/timer/timer.f rtl/outbound/outbound.f rtl/txsched/txsched.f
SENDER_CHECKERS := $(addprefix $(ROOT)/dv/checkers/,bln_common_checker.sv bln_outbound_table_checker.sv bln_tx_scheduler_checker.sv bln_timer_wheel_checker.sv)
SENDER_SOURCES  := $(call files,$(SENDER_LISTS)) $(ROOT)/dv/unit/sender/bln_sender_harness.v $(SENDER_CHECKERS)

TESTS += test-sender test-sender-give-up test-sender-final test-sender-order test-sender-held test-sender-limit

.PHONY: test-sender-main test-sender-heap-7 test-sender-give-up test-sender-final test-sender-order test-sender-held \
  test-sender-limit

# one verdict for the full testbench and the heap room case, which needs a heap smaller than the
# outbound table
test-sender: test-sender-main test-sender-heap-7
	@mkdir -p $(BUILD)/test-sender
	@if grep -qx PASS $(BUILD)/test-sender-main/verdict && grep -qx PASS $(BUILD)/test-sender-heap-7/verdict; \
	  then echo PASS; else echo FAIL; echo "main: $$(head -1 $(BUILD)/test-sender-main/verdict)"; \
	  echo "HEAP_LEVELS=7: $$(head -1 $(BUILD)/test-sender-heap-7/verdict)"; fi > $(BUILD)/test-sender/verdict
	@echo "test-sender: $$(head -1 $(BUILD)/test-sender/verdict)"

test-sender-main:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender,$(ROOT)/dv/unit/sender)

test-sender-heap-7:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_heap,$(ROOT)/dv/unit/sender,-GHEAP_LEVELS=7)

test-sender-give-up:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_give_up,$(ROOT)/dv/unit/sender)

test-sender-final:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_final,$(ROOT)/dv/unit/sender)

test-sender-order:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_order,$(ROOT)/dv/unit/sender)

# the control input through a queue as deep as the classifier's, so that answers wait inside
test-sender-held:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_held,$(ROOT)/dv/unit/sender,-GPCTL_QUEUE=1)

# expiries are held inside the harness, and control waits in the queue as in test-sender-held
test-sender-limit:
	$(call run_cocotb,$(BUILD)/$@,bln_sender_harness,$(SENDER_SOURCES),test_sender_limit,$(ROOT)/dv/unit/sender,-GPCTL_QUEUE=1)
