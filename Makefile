ROOT   := $(abspath .)
BUILD  := $(ROOT)/build
PYTHON ?= python3
export TMPDIR ?= /tmp

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk

files = $(addprefix $(ROOT)/,$(shell cat $(addprefix $(ROOT)/,$(1))))

TOP_LISTS := rtl/bln_rdt.f
TESTS :=
# units whose own tests pass take part in the mutant run
MUTANT_UNITS := classifier inbound outbound txsched host heap grant timer

include $(sort $(wildcard dv/mk/*.mk))

.DEFAULT_GOAL := all

.PHONY: all ci lint test elab model formal mutants equiv-mutants synth pnr pnr-assembled pnr-gate coverage power clean $(TESTS) $(SYNTH_TARGETS) $(PNR_TARGETS) $(EQUIV_TARGETS)

all: lint test elab

JOBS ?= $(shell nproc)

# the phases run one after another, cheapest first, each spread over every core
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j$(JOBS) formal
	$(MAKE) -j$(JOBS) test
	$(MAKE) mutants
	$(MAKE) -j$(JOBS) coverage COVERAGE_SET=ci

test: $(TESTS)
	@$(PYTHON) scripts/test_summary.py $(BUILD) doc/known_issues.rst $(TESTS)

# slang waivers and their reasons:
#   unused-net, unused-but-set-net, unused-but-set-variable: nets read only by the bound checkers,
#     a register only the testbench reads, and the sinks of unused bits that carry the Verilator
#     waivers with their own reasons
#   empty-output-connection: unit outputs the top leaves open on purpose
#   sign-compare, arith-op-mismatch, constant-conversion, sign-conversion: integer parameters meeting
#     unsigned vectors, all constants in range, and the random start fill of the RAM model
#   unused-port: the expiry time of the inbound state, which checks due times against now instead
SLANG_WAIVERS := -Wno-unused-net -Wno-unused-but-set-net -Wno-unused-but-set-variable -Wno-empty-output-connection -Wno-sign-compare \
  -Wno-arith-op-mismatch -Wno-constant-conversion -Wno-sign-conversion -Wno-unused-port

lint:
	verilator --lint-only -Wall -Irtl/include --top-module bln_rdt $(call files,$(TOP_LISTS))
	slang --top bln_rdt -Irtl/include --error-limit=50 -Weverything $(SLANG_WAIVERS) -Werror $(call files,$(TOP_LISTS))

elab:
	$(call run_elab,$(BUILD)/elab,bln_rdt,$(call files,$(TOP_LISTS)))

model:
	$(MAKE) -C model

formal:
	$(MAKE) -C formal BUILD=$(BUILD)/formal

# every unit is laid out, one at a time, even where an earlier one fails
pnr:
	@failed=""; for target in $(PNR_TARGETS) pnr-assembled pnr-gate; do $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; done; \
	  $(PYTHON) pnr/report.py summary $(foreach unit,$(PNR_UNITS) assembled,$(BUILD)/pnr/$(unit)/row.json); \
	  test -z "$$failed" || (echo "pnr: failed:$$failed"; exit 1)

# the power workload at full load is the top-level test of the synthesized netlist
pnr-gate: power-full
	@$(PYTHON) pnr/report.py reset-known --trace $(BUILD)/power-full/trace --replay-log $(BUILD)/power-full/netlist/replay.log \
	  --ports $(POWER_PORTS)/bln_power_ports.svh --testbench $(POWER_PORTS)/bln_rdt_signals.svh --defines rtl/include/bln_defs.vh

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --units "$(MUTANT_UNITS)" --jobs $(JOBS) --work $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
