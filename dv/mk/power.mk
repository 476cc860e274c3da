include $(ROOT)/tools/gate_sim.mk

POWER_NETLIST       := $(BUILD)/synth/top/bln_rdt.v
POWER_WORKLOADS     := full tenth
POWER_WARMUP_CYCLES ?= 1500
POWER_WINDOW_CYCLES ?= 3000
# requirements, use case 4: dynamic power at 10% offered load at most 25% of that at full load
POWER_RATIO_LIMIT   := 0.25
POWER_KEEP_VCD      ?= 0

POWER_TOP_SOURCE  := $(ROOT)/rtl/top/bln_rdt.v
POWER_PORTS       := $(BUILD)/power-ports
POWER_RTL_SOURCES  = $(call files,$(TOP_LISTS)) $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/bln_rdt_power.sv
POWER_MODELS       = $(wildcard $(ROOT)/dv/models/*.v)
POWER_LIBS         = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
power_test_full   := test_power_full_load
power_test_tenth  := test_power_tenth_load

.PHONY: $(addprefix power-,$(POWER_WORKLOADS))

power: $(addprefix power-,$(POWER_WORKLOADS))
	@for workload in $(POWER_WORKLOADS); do \
	  echo "power: $$workload wall seconds: behavioural test $$(cat $(BUILD)/power-$$workload/wall_seconds_rtl)," \
	    "netlist run $$(cat $(BUILD)/power-$$workload/netlist/wall_seconds), power analysis $$(cat $(BUILD)/power-$$workload/wall_seconds_sta)"; \
	done
	@$(PYTHON) $(ROOT)/syn/power_ratio.py --limit $(POWER_RATIO_LIMIT) \
	  --full $(BUILD)/power-full/power.rpt $(BUILD)/power-full/sta.log \
	  --partial $(BUILD)/power-tenth/power.rpt $(BUILD)/power-tenth/sta.log

# the netlist is rebuilt when the design is newer
$(POWER_NETLIST): $(call files,$(TOP_LISTS)) $(ROOT)/rtl/include/bln_defs.vh $(ROOT)/rtl/common/bln_ram_macro.v
	$(MAKE) synth-top
	@test "$$(cat $(BUILD)/synth/top/exit_code)" = 0 || (tail -20 $(BUILD)/synth/top/synth.log; exit 1)

# the testbenches take their port lists from the top, so that no port is left out of the replay
$(POWER_PORTS)/bln_power_ports.svh: $(POWER_TOP_SOURCE) $(ROOT)/dv/tb/power_ports.py
	$(PYTHON) $(ROOT)/dv/tb/power_ports.py --source $(POWER_TOP_SOURCE) --out $(POWER_PORTS)

# The workload runs on the behavioural design, which writes its inputs and outputs every cycle. The netlist then
# replays the inputs, must give the same outputs, and dumps the measured window for power analysis.
$(addprefix power-,$(POWER_WORKLOADS)): power-%: $(POWER_NETLIST) $(POWER_PORTS)/bln_power_ports.svh
	$(PYTHON) $(ROOT)/dv/tb/power_ports.py --source $(POWER_TOP_SOURCE) --netlist $(POWER_NETLIST)
	$(call run_cocotb,$(BUILD)/$@,bln_rdt_power,$(POWER_RTL_SOURCES),tests.test_power,$(ROOT)/dv,-I$(ROOT)/dv/tb -I$(POWER_PORTS) +power_trace=$(BUILD)/$@/trace,COCOTB_TEST_FILTER='[.]$(power_test_$*)$$' POWER_WARMUP_CYCLES=$(POWER_WARMUP_CYCLES) POWER_WINDOW_CYCLES=$(POWER_WINDOW_CYCLES))
	@grep -q '^PASS' $(BUILD)/$@/verdict || (echo "$@: the workload failed on the behavioural design"; exit 1)
	@awk '/TESTS=/ {print int($$(NF-2))}' $(BUILD)/$@/sim.log > $(BUILD)/$@/wall_seconds_rtl
	$(call run_gate_replay,$(BUILD)/$@/netlist,$(POWER_NETLIST),bln_rdt_replay,$(POWER_MODELS) $(ROOT)/dv/tb/bln_rdt_replay.sv,-I$(POWER_PORTS) +power_trace=$(BUILD)/$@/trace +power_vcd=$(BUILD)/$@/netlist/window.vcd)
	@tail -3 $(BUILD)/$@/netlist/replay.log
	@test "$$(cat $(BUILD)/$@/netlist/exit_code)" = 0 || (echo "$@: the netlist run failed, exit code $$(cat $(BUILD)/$@/netlist/exit_code)"; exit 1)
	@grep -q ', 0 cycles with outputs unlike' $(BUILD)/$@/netlist/replay.log || (echo "$@: no replay verdict"; exit 1)
	@start=$$(date +%s); cd $(BUILD)/$@ && POWER_LIBS="$(POWER_LIBS)" POWER_NETLIST=$(POWER_NETLIST) \
	  POWER_SDC=$(ROOT)/syn/bln_rdt.sdc POWER_VCD=$(BUILD)/$@/netlist/window.vcd POWER_SCOPE=bln_rdt_replay/dut \
	  POWER_REPORT=$(BUILD)/$@/power.rpt sta -no_init -exit $(ROOT)/syn/power.tcl > $(BUILD)/$@/sta.log 2>&1; \
	  status=$$?; echo $$(( $$(date +%s) - start )) > $(BUILD)/$@/wall_seconds_sta; \
	  test $$status = 0 || (tail -20 $(BUILD)/$@/sta.log; echo "$@: power analysis failed"; exit 1)
	@test "$(POWER_KEEP_VCD)" = 1 || rm -f $(BUILD)/$@/netlist/window.vcd
