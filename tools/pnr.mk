# Place and route with the stock flow on laypnr: make pnr [PNR_TOP=module]
# The netlist of tools/synth.mk goes through the flow in build/pnr/<module>, set up by syn/config.mk, and
# syn/pnr_summary.py tabulates the flow's reports.

LAYPNR ?= $(shell command -v laypnr)
PNR_TOP ?= $(TOP)
PNR_DIR := $(abspath $(BUILD)/pnr/$(PNR_TOP))
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_CORES ?= $(shell nproc)

# The flow makes 1_2_yosys.v and 1_2_yosys.sdc from SYNTH_NETLIST_FILES and SDC_FILE in its first call. Later
# calls name both with -o, or the flow would copy them again and redo every stage.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  PNR_TOP=$(PNR_TOP) PNR_NETLIST=$(abspath $(BUILD)/synth/$(PNR_TOP)/$(PNR_TOP).v) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES)
PNR_KEEP_SYNTH = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-flow pnr-summary

pnr:
	$(MAKE) synth SYNTH_TOP=$(PNR_TOP)
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	$(MAKE) pnr-flow pnr-summary

pnr-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -x "$(LAYPNR)" || { echo "laypnr not found"; exit 1; }
	test -f $(PNR_RESULTS)/1_2_yosys.v || $(PNR_FLOW) synth
	$(PNR_FLOW) $(PNR_KEEP_SYNTH) finish

pnr-summary:
	python3 syn/pnr_summary.py $(PNR_DIR)
