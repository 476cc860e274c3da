comma := ,
# synthesis of each unit and of the whole design at the slow corner
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_HOME     ?= /opt/orfs/flow
# threads of one synthesis run; the netlist is the same at any count
SYNTH_THREADS ?= 1
SYNTH_CELL_LIBS = $(foreach kind,SEQ_RVT_SS_nldm_220123 INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120,$(firstword $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(kind).lib $(ASAP7_LIB_DIR)/asap7sc7p5t_$(kind).lib.gz)))
SYNTH_MACRO_LIBS = $(foreach macro,2048x39 64x256 256x256 128x64 256x32,$(ASAP7_LIB_DIR)/fakeram7_$(macro).lib)

# synth_one: top, file lists of root-relative paths, output folder
define synth_one
	@mkdir -p $(3)
	@cat $(addprefix $(ROOT)/,$(2)) | sed 's#^#$(ROOT)/#' > $(3)/sources.f && echo $(ROOT)/rtl/common/bln_ram_macro.v >> $(3)/sources.f
	-cd $(3) && SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) $(ROOT)/tools/synth.tcl $(1) $(3)/sources.f $(ROOT)/syn/bln_rdt.sdc $(3) $(ROOT)/rtl/include \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $(3)/synth.log 2>&1; echo $$? > $(3)/exit_code
endef

SYNTH_UNITS := classifier:bln_rx_classifier:rtl/common/common.f,rtl/classifier/classifier.f \
  inbound:bln_inbound_state:rtl/common/common.f,rtl/inbound/inbound.f \
  outbound:bln_outbound_table:rtl/common/common.f,rtl/outbound/outbound.f \
  txsched:bln_tx_scheduler:rtl/common/common.f,rtl/heap/heap.f,rtl/txsched/txsched.f \
  host:bln_host_if:rtl/common/common.f,rtl/host/host.f \
  timer:bln_timer_wheel:rtl/common/common.f,rtl/timer/timer.f \
  heap:bln_srpt_heap:rtl/common/common.f,rtl/heap/heap.f \
  grant:bln_grant_scheduler:rtl/common/common.f,rtl/heap/heap.f,rtl/grant/grant.f \
  top:bln_rdt:rtl/bln_rdt.f

SYNTH_TARGETS := $(foreach unit,$(SYNTH_UNITS),synth-$(word 1,$(subst :, ,$(unit))))

$(SYNTH_TARGETS): synth-%:
	$(call synth_one,$(word 2,$(subst :, ,$(filter $*:%,$(SYNTH_UNITS)))),$(subst $(comma), ,$(word 3,$(subst :, ,$(filter $*:%,$(SYNTH_UNITS))))),$(BUILD)/synth/$*)

synth: $(SYNTH_TARGETS)
	@$(PYTHON) $(ROOT)/tools/synth_summary.py $(BUILD)/synth $(patsubst synth-%,%,$(SYNTH_TARGETS))
