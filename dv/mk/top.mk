TOP_PYTHONPATH := $(ROOT)/dv
TOP_SOURCES     = $(call files,rtl/bln_rdt.f) $(wildcard $(ROOT)/dv/checkers/*.sv)
TOP_RANDOM_SEED ?= 7

# one target, and so one verdict, for each top-level test
TOP_CASES := single_engine_to_peer single_peer_to_engine many_peers_both_ways large_then_small_one_peer \
  first_contact first_contact_reordered first_contact_long_message malformed_headers bad_command \
  backpressure_everywhere reset_alone reset_mid_traffic first_cycle_after_reset
TOP_TARGETS := $(addprefix test-top-,$(subst _,-,$(TOP_CASES)))

TESTS += $(TOP_TARGETS) test-top-random-start test-ref-model test-ref-model-sender-restart test-ref-model-incast-loss \
  test-ref-model-reordered

.PHONY: $(TOP_TARGETS) test-top-random-start test-ref-model test-ref-model-sender-restart test-ref-model-incast-loss \
  test-ref-model-reordered

$(TOP_TARGETS): test-top-%:
	$(call run_cocotb,$(BUILD)/$@,bln_rdt,$(TOP_SOURCES),tests.test_top,$(TOP_PYTHONPATH),,COCOTB_TEST_FILTER='[.]test_$(subst -,_,$*)$$')

# one traffic test from a random power-up state of every register and memory
test-top-random-start: export COCOTB_TEST_FILTER := test_random_start
test-top-random-start:
	$(call run_cocotb,$(BUILD)/test-top-random-start,bln_rdt,$(TOP_SOURCES),tests.test_top,$(TOP_PYTHONPATH),$(call random_start,$(TOP_RANDOM_SEED),bln_rdt))

# the reference model against itself: sender, fabric and receiver, no simulator. The sender restart case, the
# incast with loss against the retransmission bound and the reordered incast with outcast have their own targets
# and verdicts.
RESTART_CASE := test_sender_restart_answer_names_old_message
INCAST_LOSS_CASE := test_incast_with_loss_meets_retransmission_bound
REORDERED_CASE := test_incast_and_outcast_reordered

define run_model_tests
	@rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1)
	-cd $(ROOT)/dv && $(PYTHON) -m pytest -q -p no:cacheprovider tests/test_model.py -k '$(2)' \
	  --junitxml=$(BUILD)/$(1)/results.xml > $(BUILD)/$(1)/sim.log 2>&1; echo $$? > $(BUILD)/$(1)/exit_code
	@$(PYTHON) $(ROOT)/tools/sim_verdict.py $(BUILD)/$(1)
endef

test-ref-model:
	$(call run_model_tests,$@,not $(RESTART_CASE) and not $(INCAST_LOSS_CASE) and not $(REORDERED_CASE))

test-ref-model-reordered:
	$(call run_model_tests,$@,$(REORDERED_CASE))

test-ref-model-sender-restart:
	$(call run_model_tests,$@,$(RESTART_CASE))

test-ref-model-incast-loss:
	$(call run_model_tests,$@,$(INCAST_LOSS_CASE))
