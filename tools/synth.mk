# Synthesis and timing of the macro build at the slow corner: make synth [SYNTH_TOP=module]
# The netlist and reports go to build/synth/<module>. A unit other than skf_top is built alone from the same SDC.

GATESYN ?= gatesyn
SYNTH_TOP ?= $(TOP)
SYNTH_DIR := $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_SDC := syn/skf_top.sdc
SYNTH_THREADS ?= $(JOBS)
# The top keeps its units as modules, so that its netlist can be proved unit by unit (make eq-units).
SYNTH_KEEP ?= $(if $(filter $(TOP),$(SYNTH_TOP)),$(UNITS))

ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF := $(FLOW_HOME)/platforms/asap7/lef
SYNTH_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeregfile_64x64.lib
SYNTH_LEFS := \
  $(ASAP7_LEF)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_LEF)/fakeregfile_64x64.lef

.PHONY: synth

# The run record makes a failed SDC command or a missing input end the run with an error.
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	SYNTH_KEEP="$(SYNTH_KEEP)" $(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_DIR) \
	  $(SYNTH_THREADS) $(MACRO_F) $(SYNTH_LIBS) -- $(SYNTH_LEFS) > $(SYNTH_DIR)/synth.log 2>&1; \
	  status=$$?; tail -n 15 $(SYNTH_DIR)/synth.log; exit $$status
	@for report in results timing units cells paths; do \
	  test -s $(SYNTH_DIR)/$$report.rpt || { echo "missing $$report.rpt"; exit 1; }; done
	cat $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/units.rpt $(SYNTH_DIR)/paths.rpt
