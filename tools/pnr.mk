# layout of each unit from its own synthesis, then the equivalence check of the routed netlist

PNR_CONFIG      = $(ROOT)/pnr/config.mk
PNR_SDC         = $(ROOT)/pnr/constraints.sdc
PNR_UNITS      := timer host classifier inbound grant outbound txsched
PNR_TARGETS    := $(addprefix pnr-,$(PNR_UNITS))
NUM_CORES      ?= 4
PNR_EQUIV_WALL ?= 3600

# the platform's barred cells but for its clock gates, which synthesis inserts from register enables as
# make synth does, so that the netlist laid out is the gated one that make power measures
PNR_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*

empty :=
space := $(empty) $(empty)

pnr_top     = $(word 2,$(subst :, ,$(filter $(1):%,$(SYNTH_UNITS))))
pnr_sources = $(call files,$(subst $(comma), ,$(word 3,$(subst :, ,$(filter $(1):%,$(SYNTH_UNITS)))))) \
  $(ROOT)/rtl/common/bln_ram_macro.v
pnr_read    = -I$(ROOT)/rtl/include -D BLN_ASAP7_MACROS -D BLN_ASAP7_CELLS
pnr_libs    = $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

$(PNR_TARGETS): pnr-%:
	@rm -rf $(BUILD)/pnr/$* && mkdir -p $(BUILD)/pnr/$*/synth $(BUILD)/pnr/$*/check

	@echo "pnr-$*: synthesis of $(call pnr_top,$*)"
	-cd $(BUILD)/pnr/$*/synth && DESIGN_NAME=$(call pnr_top,$*) $(SYNTH) --top $(call pnr_top,$*) $(pnr_libs) $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') \
	  --sdc $(PNR_SDC) --same-polarity --threads $(NUM_CORES) --clock-gate-bits 4:64 --hints hints \
	  --stat cells.txt -o $(call pnr_top,$*).v $(pnr_read) $(call pnr_sources,$*) > synth.log 2>&1; echo $$? > exit_code
	@test "$$(cat $(BUILD)/pnr/$*/synth/exit_code)" = 0 || (tail -20 $(BUILD)/pnr/$*/synth/synth.log; exit 1)

	@echo "pnr-$*: reference for the equivalence check"
	-cd $(BUILD)/pnr/$*/check && $(SYNTH) ref --top $(call pnr_top,$*) $(pnr_libs) \
	  --findings findings.txt -o reference.v $(pnr_read) $(call pnr_sources,$*) > reference.log 2>&1; echo $$? > reference_exit_code

	@echo "pnr-$*: layout on $(NUM_CORES) cores"
	@mkdir -p $(BUILD)/pnr/$*/flow/results/asap7/$*/base
	@cp $(BUILD)/pnr/$*/synth/$(call pnr_top,$*).v $(BUILD)/pnr/$*/flow/results/asap7/$*/base/1_2_yosys.v
	@cp $(PNR_SDC) $(BUILD)/pnr/$*/flow/results/asap7/$*/base/1_2_yosys.sdc
	-cd $(BUILD)/pnr/$*/flow && start=$$(date +%s) && env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(BUILD)/pnr/$*/flow FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYOUT_EXE) \
	  NUM_CORES=$(NUM_CORES) PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) PNR_NETLIST=$(BUILD)/pnr/$*/synth/$(call pnr_top,$*).v \
	  -o $(BUILD)/pnr/$*/flow/results/asap7/$*/base/1_2_yosys.v -o $(BUILD)/pnr/$*/flow/results/asap7/$*/base/1_2_yosys.sdc \
	  finish > $(BUILD)/pnr/$*/layout.log 2>&1; echo $$? > $(BUILD)/pnr/$*/layout_exit_code; \
	  echo $$(( $$(date +%s) - start )) > $(BUILD)/pnr/$*/layout_seconds

	@echo "pnr-$*: equivalence of the routed netlist"
	-@cp $(BUILD)/pnr/$*/flow/results/asap7/$*/base/6_final.v $(BUILD)/pnr/$*/check/routed.v
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['check/reference.v', 'check/reference.v.boxes']" \
	  "  - ['check/routed.v', 'check/reference.v.boxes']" \
	  "verilog_design1_top: '$(call pnr_top,$*)'" \
	  "verilog_design2_top: '$(call pnr_top,$*)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['synth/hints']" \
	  "clock_gates: as_enables" \
	  "reset: {rst: 1}" \
	  "reset_cycles: 1" \
	  "unset_registers: chosen_after_reset" \
	  "budget_wall_s: $(PNR_EQUIV_WALL)" \
	  "threads: $(NUM_CORES)" \
	  "report_json: equivalence.json" > $(BUILD)/pnr/$*/equivalence.yaml
	-cd $(BUILD)/pnr/$* && if test -s check/routed.v && test "$$(cat check/reference_exit_code)" = 0; then \
	  $(EQUIV) --config equivalence.yaml > equivalence.log 2>&1; echo $$? > equivalence_exit_code; \
	  else echo 5 > equivalence_exit_code; fi

	@$(PYTHON) $(ROOT)/pnr/report.py unit --unit $* --folder $(BUILD)/pnr/$* \
	  --flow $(BUILD)/pnr/$*/flow --netlist $(BUILD)/pnr/$*/synth/$(call pnr_top,$*).v

# The engine assembled from the routed units: the top level's own logic is synthesized with every unit left
# as a black box, and each unit brings its routed netlist and parasitics.
ASSEMBLED_UNITS := u_classifier classifier bln_rx_classifier u_inbound inbound bln_inbound_state \
  u_grant grant bln_grant_scheduler u_outbound outbound bln_outbound_table u_txsched txsched bln_tx_scheduler \
  u_timer timer bln_timer_wheel u_host host bln_host_if
ASSEMBLED_WC_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
ASSEMBLED_BC_LIBS = $(subst _SS_,_FF_,$(SYNTH_CELL_LIBS)) $(SYNTH_MACRO_LIBS)

pnr-assembled:
	@rm -rf $(BUILD)/pnr/assembled && mkdir -p $(BUILD)/pnr/assembled
	@echo "pnr-assembled: synthesis of the top level around the units"
	-cd $(BUILD)/pnr/assembled && $(SYNTH) --top bln_rdt $(pnr_libs) $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') \
	  $(foreach top,$(filter bln_%,$(ASSEMBLED_UNITS)),--blackbox $(top)) --sdc $(ROOT)/syn/bln_rdt.sdc --same-polarity \
	  -o glue.v $(pnr_read) $(call files,$(TOP_LISTS)) $(ROOT)/rtl/common/bln_ram_macro.v > synth.log 2>&1; echo $$? > synth_exit_code
	@# the timing reader takes no parameters on an instance of a black box; the top passes each unit the
	@# defaults it was laid out with
	@sed -i -E 's/^( *bln_[a-z_]+) #\(.*\) (u_[a-z]+) \($$/\1 \2 (/' $(BUILD)/pnr/assembled/glue.v
	@echo "pnr-assembled: timing with the routed units"
	-cd $(BUILD)/pnr/assembled && ASSEMBLED_UNITS="$(ASSEMBLED_UNITS)" ASSEMBLED_LAYOUT=$(BUILD)/pnr \
	  ASSEMBLED_GLUE=glue.v ASSEMBLED_SDC=$(ROOT)/syn/bln_rdt.sdc ASSEMBLED_REPORT=timing.rpt \
	  WC_LIB_FILES="$(ASSEMBLED_WC_LIBS)" BC_LIB_FILES="$(ASSEMBLED_BC_LIBS)" \
	  $(LAYOUT_EXE) -exit $(ROOT)/pnr/assembled.tcl > timing.log 2>&1; echo $$? > timing_exit_code
	@$(PYTHON) $(ROOT)/pnr/report.py assembled --folder $(BUILD)/pnr/assembled --units $(words $(filter u_%,$(ASSEMBLED_UNITS)))
