# equivalence of mutant rows with the original unit

# M13 is not listed. Its register differs from the original wherever it is not read, and eqcheck ends
# without an answer (exit 2) on the unit, with and without the reset named, and on bln_outbound_live alone
# with the reset named.
EQUIV_MUTANTS ?= M31 M37
EQUIV_TARGETS := $(addprefix equiv-,$(EQUIV_MUTANTS))
EQUIV_WALL    ?= 1800
EQUIV_THREADS ?= 3

equiv_unit    = $(shell awk -F'\t' '$$1 == "$(1)" {print $$2}' $(ROOT)/dv/mutants.tsv)
equiv_top     = $(word 2,$(subst :, ,$(filter $(1):%,$(SYNTH_UNITS))))
equiv_lists   = $(subst $(comma), ,$(word 3,$(subst :, ,$(filter $(1):%,$(SYNTH_UNITS)))))
equiv_sources = $(addprefix $(2)/,$(shell cat $(addprefix $(ROOT)/,$(call equiv_lists,$(1))))) $(2)/rtl/common/bln_ram_macro.v
equiv_read    = -I$(1)/rtl/include -D BLN_ASAP7_MACROS -D BLN_ASAP7_CELLS

# reference of the source: folder, name, top, root of the sources, sources
define equiv_ref
	-@cd $(1) && $(SYNTH) ref --top $(3) $(pnr_libs) --findings $(2).findings -o $(2).v $(call equiv_read,$(4)) \
	  $(5) > $(2).log 2>&1; echo $$? > $(2)_ref_exit_code
endef

# job file: file, reference, netlist, top, hint folders, wall seconds, report, further keys
define equiv_job
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['$(2)', '$(2).boxes']" \
	  "  - ['$(3)', '$(2).boxes']" \
	  "verilog_design1_top: '$(4)'" \
	  "verilog_design2_top: '$(4)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: [$(subst $(space),$(comma) ,$(foreach folder,$(5),'$(folder)'))]" \
	  "budget_wall_s: $(6)" \
	  "threads: $(EQUIV_THREADS)" \
	  "report_json: $(7)" $(8) > $(1)
endef

# The checker takes only a netlist as its candidate, so the mutated copy is synthesized and its netlist is
# proved against the reference of the original unit and against the copy's own reference. Only both proofs
# together tie the copy to the original, and equiv-% fails unless both exit 0.
equiv-run-%:
	@rm -rf $(BUILD)/equiv/$* && mkdir -p $(BUILD)/equiv/$*/check
	@echo "$*: copy of $(call equiv_unit,$*) with the row applied"
	@$(PYTHON) $(ROOT)/scripts/mutants.py apply --id $* --out $(BUILD)/equiv/$*/copy > $(BUILD)/equiv/$*/apply.log 2>&1; \
	  echo $$? > $(BUILD)/equiv/$*/apply_exit_code
	@echo $$(date +%s) > $(BUILD)/equiv/$*/start

	@echo "$*: references of $(call equiv_top,$(call equiv_unit,$*)) and synthesis of the copy"
	$(call equiv_ref,$(BUILD)/equiv/$*/check,original,$(call equiv_top,$(call equiv_unit,$*)),$(ROOT),$(call equiv_sources,$(call equiv_unit,$*),$(ROOT)))
	$(call equiv_ref,$(BUILD)/equiv/$*/check,copy,$(call equiv_top,$(call equiv_unit,$*)),$(BUILD)/equiv/$*/copy,$(call equiv_sources,$(call equiv_unit,$*),$(BUILD)/equiv/$*/copy))
	-@cd $(BUILD)/equiv/$*/check && DESIGN_NAME=$(call equiv_top,$(call equiv_unit,$*)) $(SYNTH) --top $(call equiv_top,$(call equiv_unit,$*)) $(pnr_libs) \
	  $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') --sdc $(PNR_SDC) --same-polarity \
	  --threads $(EQUIV_THREADS) --stages stages -o netlist.v $(call equiv_read,$(BUILD)/equiv/$*/copy) \
	  $(call equiv_sources,$(call equiv_unit,$*),$(BUILD)/equiv/$*/copy) > synth.log 2>&1; echo $$? > synth_exit_code

	$(call equiv_job,$(BUILD)/equiv/$*/original.yaml,check/original.v,check/netlist.v,$(call equiv_top,$(call equiv_unit,$*)),check/stages,$(EQUIV_WALL),original.json)
	$(call equiv_job,$(BUILD)/equiv/$*/copy.yaml,check/copy.v,check/netlist.v,$(call equiv_top,$(call equiv_unit,$*)),check/stages,$(EQUIV_WALL),copy.json)
	@for golden in original copy; do \
	  echo "$*: netlist of the copy against the $$golden"; \
	  cd $(BUILD)/equiv/$* && if test "$$(cat apply_exit_code)" = 0 && test "$$(cat check/synth_exit_code)" = 0 && \
	    test "$$(cat check/$${golden}_ref_exit_code)" = 0; then \
	    $(EQUIV) --config $$golden.yaml > $$golden.log 2>&1; echo $$? > $${golden}_exit_code; \
	  else echo 5 > $${golden}_exit_code; fi; \
	done
	@echo $$(( $$(date +%s) - $$(cat $(BUILD)/equiv/$*/start) )) > $(BUILD)/equiv/$*/seconds

# one line a row: id, unit, top, exit codes against the original and the copy, wall seconds, verdict
equiv_line = printf '%s\t%s\t%s\t%s\t%s\t%s s\t%s\n' $(1) $(call equiv_unit,$(1)) $(call equiv_top,$(call equiv_unit,$(1))) \
  "original=$$(cat $(BUILD)/equiv/$(1)/original_exit_code 2>/dev/null || echo missing)" \
  "copy=$$(cat $(BUILD)/equiv/$(1)/copy_exit_code 2>/dev/null || echo missing)" \
  "$$(cat $(BUILD)/equiv/$(1)/seconds 2>/dev/null || echo ?)" \
  "$$(test "$$(cat $(BUILD)/equiv/$(1)/original_exit_code 2>/dev/null)" = 0 && \
     test "$$(cat $(BUILD)/equiv/$(1)/copy_exit_code 2>/dev/null)" = 0 && echo proved || echo NOT PROVED)"

$(EQUIV_TARGETS): equiv-%: equiv-run-%
	@$(call equiv_line,$*) | tee $(BUILD)/equiv/$*/verdict
	@grep -q 'proved$$' $(BUILD)/equiv/$*/verdict && ! grep -q 'NOT PROVED' $(BUILD)/equiv/$*/verdict

# every listed row, in parallel under -j, and one table at the end
equiv-mutants: $(addprefix equiv-run-,$(EQUIV_MUTANTS))
	@mkdir -p $(BUILD)/equiv
	@rm -f $(BUILD)/equiv/summary.tsv
	@$(foreach id,$(EQUIV_MUTANTS),$(call equiv_line,$(id)) >> $(BUILD)/equiv/summary.tsv;)
	@cat $(BUILD)/equiv/summary.tsv
	@! grep -q 'NOT PROVED' $(BUILD)/equiv/summary.tsv && test "$$(grep -c 'proved$$' $(BUILD)/equiv/summary.tsv)" = $(words $(EQUIV_MUTANTS))

# equivalence of each netlist of make synth with its source

EQUIV_SYNTH_UNITS   := $(foreach unit,$(SYNTH_UNITS),$(word 1,$(subst :, ,$(unit))))
EQUIV_SYNTH_TARGETS := $(addprefix equiv-synth-,$(EQUIV_SYNTH_UNITS))
EQUIV_TOP_WALL      ?= 1200

.PHONY: equiv-synth $(EQUIV_SYNTH_TARGETS) $(addprefix equiv-synth-run-,$(EQUIV_SYNTH_UNITS))

# The gated netlist can be proved only with the hints of its own run. Of the keys that the hints ask for,
# clock_gates is given and polarity is left out: the checker takes polarity: either only with registers
# paired one to one, and free registers under mode replace already let a register hold the complement.
# The reset is named because synthesis takes rst to be on at the start.
EQUIV_SYNTH_KEYS   := "clock_gates: as_enables" "reset: {rst: 1}" "reset_cycles: 1"
EQUIV_SYNTH_ASKED  := clock_gates: as_enables|polarity: either

equiv_synth_dir    = $(BUILD)/equiv-synth/$(1)
equiv_synth_wall   = $(if $(filter top,$(1)),$(EQUIV_TOP_WALL),$(EQUIV_WALL))

$(addprefix equiv-synth-run-,$(EQUIV_SYNTH_UNITS)): equiv-synth-run-%:
	@rm -rf $(call equiv_synth_dir,$*) && mkdir -p $(call equiv_synth_dir,$*)/check
	@cd $(BUILD)/synth/$* 2>/dev/null && test "$$(cat exit_code)" = 0 && test -s $(call equiv_top,$*).v && \
	  test -f hints/hints.lec && ! test hints/hints.lec -ot $(call equiv_top,$*).v || \
	  { echo "equiv-synth-$*: no netlist with the hints of its run in $(BUILD)/synth/$*, run make synth-$* first"; \
	    echo 5 > $(call equiv_synth_dir,$*)/exit_code; }
	@sed -n 's/^# the job needs //p' $(BUILD)/synth/$*/hints/hints.lec 2>/dev/null | grep -v -x -E '$(EQUIV_SYNTH_ASKED)' | \
	  sed 's/^/equiv-synth-$*: the hints ask for a key that the job lacks: /' | tee $(call equiv_synth_dir,$*)/unknown_keys

	@echo "equiv-synth-$*: reference of $(call equiv_top,$*)"
	$(call equiv_ref,$(call equiv_synth_dir,$*)/check,reference,$(call equiv_top,$*),$(ROOT),$$(cat $(BUILD)/synth/$*/sources.f))
	-@cd $(call equiv_synth_dir,$*)/check && ln -f $(BUILD)/synth/$*/$(call equiv_top,$*).v netlist.v && cp -rl $(BUILD)/synth/$*/hints hints
	$(call equiv_job,$(call equiv_synth_dir,$*)/equivalence.yaml,check/reference.v,check/netlist.v,$(call equiv_top,$*),check/hints,$(call equiv_synth_wall,$*),equivalence.json,$(EQUIV_SYNTH_KEYS))

	@echo "equiv-synth-$*: netlist against the reference, at most $(call equiv_synth_wall,$*) s"
	-@cd $(call equiv_synth_dir,$*) && start=$$(date +%s) && \
	  if ! test -f exit_code && ! test -s unknown_keys && test "$$(cat check/reference_ref_exit_code)" = 0 && test -s check/netlist.v; then \
	    timeout $$(( $(call equiv_synth_wall,$*) + 300 )) $(EQUIV) --config equivalence.yaml > equivalence.log 2>&1; echo $$? > exit_code; \
	  else test -f exit_code || echo 5 > exit_code; fi; \
	  echo $$(( $$(date +%s) - start )) > seconds

# one line a unit: unit, top, exit code, wall seconds, verdict, and the checker's last line where it failed
equiv_synth_line = printf '%s\t%s\t%s\t%s s\t%s\n' $(1) $(call equiv_top,$(1)) \
  "exit=$$(cat $(call equiv_synth_dir,$(1))/exit_code 2>/dev/null || echo missing)" \
  "$$(cat $(call equiv_synth_dir,$(1))/seconds 2>/dev/null || echo ?)" \
  "$$(test "$$(cat $(call equiv_synth_dir,$(1))/exit_code 2>/dev/null)" = 0 && echo proved || \
     echo "NOT PROVED: $$({ grep -h 'Verdict:' $(call equiv_synth_dir,$(1))/equivalence.log | sed 's/.*Verdict: //'; \
       tail -1 $(call equiv_synth_dir,$(1))/equivalence.log; } 2>/dev/null | head -1 | cut -c1-200)")"

$(EQUIV_SYNTH_TARGETS): equiv-synth-%: equiv-synth-run-%
	@$(call equiv_synth_line,$*) | tee $(call equiv_synth_dir,$*)/verdict
	@test "$$(cat $(call equiv_synth_dir,$*)/exit_code)" = 0

equiv-synth: $(addprefix equiv-synth-run-,$(EQUIV_SYNTH_UNITS))
	@mkdir -p $(BUILD)/equiv-synth
	@rm -f $(BUILD)/equiv-synth/summary.tsv
	@$(foreach unit,$(EQUIV_SYNTH_UNITS),$(call equiv_synth_line,$(unit)) >> $(BUILD)/equiv-synth/summary.tsv;)
	@cat $(BUILD)/equiv-synth/summary.tsv
	@test "$$(awk -F'\t' '$$5 == "proved"' $(BUILD)/equiv-synth/summary.tsv | wc -l)" = $(words $(EQUIV_SYNTH_UNITS))
