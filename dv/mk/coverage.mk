COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_TARGET := 90
COVERAGE_WAIVERS := dv/coverage_waivers.txt

# line and branch points, user cover points and the bound checkers' assertions
COVERAGE_OPTIONS := --coverage-line --coverage-user --assert --timing -Wno-fatal --x-assign unique --x-initial unique
# the C++ of the larger builds takes minutes at the default -Os, and the runs are bound by Python
COVERAGE_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0
COVERAGE_SIM = $(MAKE) --no-print-directory -f $(shell cocotb-config --makefiles)/Makefile.sim SIM=verilator \
  TOPLEVEL_LANG=verilog

# test plan cover points and the cover properties of the checkers that count them; a point with
# none fails the report unless the known-issues list of unhit bins names it (as cover-<point>)
COVERAGE_PLAN := \
  packet-types=c_rx_data,c_rx_probe,c_rx_grant,c_rx_resend,c_rx_ack_ok,c_rx_ack_aborted_sender,$\
c_rx_ack_aborted_receiver,c_rx_ack_unknown_sender,c_rx_ack_unknown_receiver,c_rx_busy_no_room,c_rx_busy_window,$\
c_rx_busy_waiting,c_rx_busy_not_sent,c_tx_data,c_tx_probe,c_tx_grant,c_tx_resend,c_tx_ack_ok,c_tx_ack_aborted_sender,$\
c_tx_ack_aborted_receiver,c_tx_ack_unknown_sender,c_tx_ack_unknown_receiver,c_tx_busy_no_room,c_tx_busy_window,$\
c_tx_busy_waiting,c_tx_busy_not_sent \
  malformed-reasons=c_malformed_version,c_malformed_type,c_malformed_endpoint,c_malformed_msg_len,$\
c_malformed_offset,c_malformed_payload_len,c_malformed_grant,c_malformed_range,c_malformed_flags,c_malformed_code \
  window-cases=c_window_in,c_window_seen,c_window_behind,c_window_past_no_timeout,c_window_past_timeout,$\
c_window_skip_lands,c_window_wrap,c_window_move_all_words \
  lookup-hits=c_lookup_bank0,c_lookup_bank1,c_lookup_cam \
  lookup-all-full=c_lookup_all_full \
  completion-status=c_cpl_rx_ok,c_cpl_rx_timeout,c_cpl_rx_peer_aborted,c_cpl_tx_ok,c_cpl_tx_timeout,$\
c_cpl_tx_peer_aborted,c_cpl_tx_peer_reset,c_cpl_tx_no_room,c_cpl_tx_bad_command \
  active-set=c_active_full_heap_held,c_active_demotion,c_active_stale_promotion \
  resend-and-timers=c_resend_queue_full,c_resend_not_sent,c_resend_not_sent_regrant,c_timer_backoff,$\
c_timer_probe_limit,c_timer_probe_held_back,c_timer_rounds_exhausted,c_timer_tombstone_expiry \
  rings=c_ring_cmd_wrap,c_ring_cmd_empty,c_ring_cmd_full,c_ring_cmd_read_error,c_ring_cpl_wrap,c_ring_cpl_empty,$\
c_ring_cpl_full,c_ring_cpl_write_error \
  past-bit=c_past_set,c_past_clear_base_move,c_past_clear_newer_inc,c_past_set_by_skip \
  sender-ack-aborted=c_abort_newer_inc,c_abort_same_inc,c_abort_older_inc,c_abort_in_window,c_abort_past_window,$\
c_abort_older_hit,c_abort_then_data,c_abort_then_probe \
  refusals=c_refusal_stale_attempt,c_refusal_in_backoff,c_refusal_window_past_limit \
  ack-unknown-echo=c_unknown_echo_live,c_unknown_echo_none \
  end-pairing=c_end_pairing \
  deferred-resend-passes=c_pass_deferred,c_pass_issued_arrival,c_pass_issued_idle \
  timer-wheel-cases=c_wheel_passed_arm_tick_start,c_wheel_passed_arm_after_wheel,c_wheel_late_alone,$\
c_wheel_late_before_bucket,c_wheel_skip_buckets,c_wheel_take_ahead,c_wheel_due_ticks,c_wheel_many_due,$\
c_wheel_owner_holds,c_wheel_arm_far_ahead,c_wheel_arm_just_behind,c_wheel_watch_late,c_wheel_near_now_loaded \
  completion-room=c_cpl_single_dropped,c_last_packet_dropped,c_peer_abort_dropped,c_abort_postponed,c_ended_entered,$\
c_ended_freed \
  held-deferral=c_held_deferral,c_held_give_up_after_deferral

# builds
COVERAGE_TOP_heap-4       := bln_srpt_heap
COVERAGE_TOP_heap-11      := bln_srpt_heap
COVERAGE_TOP_classifier   := bln_rx_classifier
COVERAGE_TOP_timer        := bln_timer_wheel
COVERAGE_TOP_sender       := bln_sender_harness
COVERAGE_TOP_sender-held  := bln_sender_harness
COVERAGE_TOP_inbound      := bln_inbound_state
COVERAGE_TOP_grant        := bln_grant_scheduler
COVERAGE_TOP_top          := bln_rdt
COVERAGE_TOP_pair         := bln_rdt_pair

COVERAGE_SOURCES_heap-4      = $(HEAP_SOURCES) $(HEAP_CHECKERS)
COVERAGE_SOURCES_heap-11     = $(HEAP_SOURCES) $(HEAP_CHECKERS)
COVERAGE_SOURCES_classifier  = $(call files,$(CLASSIFIER_LISTS)) $(CLASSIFIER_CHECKERS)
COVERAGE_SOURCES_timer       = $(TIMER_SOURCES) $(TIMER_CHECKERS)
COVERAGE_SOURCES_sender      = $(call files,$(SENDER_LISTS)) $(ROOT)/dv/unit/sender/bln_sender_harness.v $(SENDER_CHECKERS)
COVERAGE_SOURCES_sender-held = $(COVERAGE_SOURCES_sender)
COVERAGE_SOURCES_inbound     = $(call files,$(INBOUND_LISTS)) $(INBOUND_CHECKERS)
COVERAGE_SOURCES_grant       = $(GRANT_SOURCES) $(GRANT_CHECKERS)
COVERAGE_SOURCES_top         = $(TOP_SOURCES)
COVERAGE_SOURCES_pair        = $(SYSTEM_SOURCES)

COVERAGE_OPTIONS_heap-4  := -GLEVELS=4
COVERAGE_OPTIONS_heap-11 := -GLEVELS=11
# the held tests take the control input through a queue as deep as the classifier's
COVERAGE_OPTIONS_sender-held := -GPCTL_QUEUE=1

# unit runs: test module, python folder, environment
COVERAGE_MODULE_heap-4     := test_heap
COVERAGE_MODULE_heap-11    := test_heap
COVERAGE_MODULE_classifier := test_classifier
COVERAGE_MODULE_timer      := test_timer_wheel
COVERAGE_MODULE_sender     := test_sender
COVERAGE_MODULE_sender-held := test_sender_held
COVERAGE_MODULE_inbound    := test_inbound_state
COVERAGE_MODULE_grant      := test_grant_scheduler

COVERAGE_FOLDER_heap-4  := heap
COVERAGE_FOLDER_heap-11 := heap
COVERAGE_FOLDER_sender-held := sender
COVERAGE_ENV_heap-4     := HEAP_LEVELS=4
COVERAGE_ENV_heap-11    := HEAP_LEVELS=11

COVERAGE_UNITS := heap-4 heap-11 classifier timer sender sender-held inbound grant

# every run starts from zero, as Verilator does by default, and only the random-start test keeps its
# random state: with +verilator+rand+reset+2 the ports start random too, and the clock edge at time 0
# comes before reset is driven, so the unit checkers fire on state that was never reset
# the idle-window test is left out because Verilator writes no $dumpon or $dumpoff into its waveform, and
# the test reads its window between them ("the dump was never switched on")
# longest runs first
COVERAGE_LEFT_OUT := coverage-run-idle-window

# COVERAGE_SET=ci leaves out the two-engine build and the five longest top-level runs to save about
# half of the time; on the runs kept the figures stay within half a point of the full set
COVERAGE_SET ?= full
ifeq ($(COVERAGE_SET),ci)
COVERAGE_LEFT_OUT += coverage-run-pair-% coverage-run-throughput-% coverage-run-loss-incast coverage-run-loss-incast-light \
  coverage-run-incast-srpt coverage-run-incast-unaligned-lengths coverage-run-incast-equal-remaining
endif
COVERAGE_RUNS = $(filter-out $(COVERAGE_LEFT_OUT),$(LOSS_TARGETS:test-%=coverage-run-%) \
  $(INCAST_TARGETS:test-%=coverage-run-%) $(SYSTEM_TARGETS:test-%=coverage-run-%) \
  $(addprefix coverage-run-top-,$(subst _,-,$(TOP_CASES)) random-start) $(RINGS_TARGETS:test-%=coverage-run-%) \
  $(PORTS_HOLD_TARGETS:test-%=coverage-run-%) $(PORTS_BOUND_TARGETS:test-%=coverage-run-%) \
  $(PORTS_BACKLOG_TARGETS:test-%=coverage-run-%) $(addprefix coverage-run-unit-,$(COVERAGE_UNITS)))

# coverage_build: build name, toplevel, sources, options
# the objects and precompiled headers are deleted once the model is linked, because they take about
# 200 MB a build and CI machines can be short of disk
define coverage_build
	@mkdir -p $(COVERAGE_DIR)/build/$(1)
	@echo "coverage: building $(1)"
	@cd $(COVERAGE_DIR)/build/$(1) && $(COVERAGE_SIM) SIM_BUILD=$(COVERAGE_DIR)/build/$(1) COCOTB_TOPLEVEL=$(2) \
	  VERILOG_SOURCES="$(3)" VERILOG_INCLUDE_DIRS=$(ROOT)/rtl/include EXTRA_ARGS="$(COVERAGE_OPTIONS) $(4)" \
	  CUSTOM_COMPILE_DEPS="$(wildcard $(ROOT)/rtl/include/*.vh) $(ROOT)/dv/mk/coverage.mk" \
	  BUILD_ARGS="$(COVERAGE_CXX_OPT)" $(COVERAGE_DIR)/build/$(1)/Vtop > $(COVERAGE_DIR)/build/$(1)/build.log 2>&1 \
	  || (tail -30 $(COVERAGE_DIR)/build/$(1)/build.log; echo "coverage: build $(1) failed"; exit 1)
	@find $(COVERAGE_DIR)/build/$(1) -maxdepth 1 \( -name '*.o' -o -name '*.gch' -o -name '*.a' -o -name '*.d' \) -delete
endef

# coverage_run: run name, build name, test module, python path, plusargs, variables
# the sources are left out so that a run never starts a build of its own beside another run
define coverage_run
	@rm -rf $(COVERAGE_DIR)/runs/$(1) && mkdir -p $(COVERAGE_DIR)/runs/$(1)
	-@cd $(COVERAGE_DIR)/runs/$(1) && PYTHONPATH=$(4) timeout $(SIM_TIMEOUT) $(COVERAGE_SIM) \
	  SIM_BUILD=$(COVERAGE_DIR)/build/$(2) VERILOG_SOURCES= COCOTB_TOPLEVEL=$(COVERAGE_TOP_$(2)) \
	  COCOTB_TEST_MODULES=$(3) COCOTB_RESULTS_FILE=$(COVERAGE_DIR)/runs/$(1)/results.xml COCOTB_PLUSARGS="$(5)" \
	  $(6) > sim.log 2>&1; echo $$? > exit_code
	@$(PYTHON) $(ROOT)/tools/sim_verdict.py $(COVERAGE_DIR)/runs/$(1)
endef

# one test of a module, by name
coverage_filter = COCOTB_TEST_FILTER='[.]test_$(subst -,_,$(1))$$$$'

coverage-build-%:
	$(call coverage_build,$*,$(COVERAGE_TOP_$*),$(COVERAGE_SOURCES_$*),$(COVERAGE_OPTIONS_$*))

coverage-run-unit-%: coverage-build-%
	$(call coverage_run,unit-$*,$*,$(COVERAGE_MODULE_$*),$(ROOT)/dv/unit/$(or $(COVERAGE_FOLDER_$*),$*),,$(COVERAGE_ENV_$*))

coverage-run-top-random-start: COVERAGE_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+$(TOP_RANDOM_SEED)
coverage-run-top-%: coverage-build-top
	$(call coverage_run,top-$*,top,tests.test_top,$(ROOT)/dv,$(COVERAGE_PLUSARGS),$(call coverage_filter,$*))

coverage-run-incast-%: coverage-build-top
	$(call coverage_run,incast-$*,top,tests.test_incast,$(ROOT)/dv,,$(call coverage_filter,$*))

coverage-run-loss-%: coverage-build-top
	$(call coverage_run,loss-$*,top,tests.test_loss,$(ROOT)/dv,,$(call coverage_filter,$*))

coverage-run-pair-%: coverage-build-pair
	$(call coverage_run,pair-$*,pair,tests.test_pair,$(ROOT)/dv,,$(call coverage_filter,pair-$*))

coverage-run-throughput-%: coverage-build-pair
	$(call coverage_run,throughput-$*,pair,tests.test_throughput,$(ROOT)/dv,,$(call coverage_filter,throughput-$*))

coverage-run-rings-%: coverage-build-top
	$(call coverage_run,rings-$*,top,tests.test_rings,$(ROOT)/dv,,$(call coverage_filter,$*))

coverage-run-ports-hold-%: coverage-build-top
	$(call coverage_run,ports-hold-$*,top,tests.test_ports_hold,$(ROOT)/dv,,$(call coverage_filter,$*))

coverage-run-ports-bound-%: coverage-build-top
	$(call coverage_run,ports-bound-$*,top,tests.test_ports_bound,$(ROOT)/dv,,$(call coverage_filter,$*))

coverage-run-ports-backlog-%: coverage-build-top
	$(call coverage_run,ports-backlog-$*,top,tests.test_ports_backlog,$(ROOT)/dv,,$(call coverage_filter,$*))

# the run list is complete only once every fragment has been read
.SECONDEXPANSION:
coverage: $$(COVERAGE_RUNS)
	@$(PYTHON) $(ROOT)/scripts/coverage_report.py --root $(ROOT) --out $(COVERAGE_DIR)/report \
	  --waivers $(ROOT)/$(COVERAGE_WAIVERS) --known $(ROOT)/doc/known_issues.rst --target $(COVERAGE_TARGET) \
	  $(addprefix --plan ,$(COVERAGE_PLAN)) \
	  $(addprefix $(COVERAGE_DIR)/runs/,$(COVERAGE_RUNS:coverage-run-%=%))
