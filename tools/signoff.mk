# Sign-off checks outside CI: equivalence of a netlist to the RTL, and the top-level testbench on the netlist.
#   make eq [EQ_TOP=unit] [NETLIST=file] [EQ_RESET=]   without NETLIST, the unit is synthesized anew with its stages
#   make eq-layout [PNR_TOP=unit]                        the routed netlist against the one the flow took in
#   make eq-routed [PNR_TOP=unit]                        both steps, from the RTL to the routed netlist
#   make gate-sim [NETLIST=file] [GATE_CASES="name ..."] [GATE_CASE=name]

EQCHECK ?= eqcheck
NETLIST ?=
MACRO_SOURCES = $(shell cat $(RTL_F)) syn/fakeregfile_64x64.sv $(RTL_F) $(MACRO_F)

# EQUIVALENCE
EQ_TOP ?= $(TOP)
EQ_DIR := $(BUILD)/eq/$(EQ_TOP)
EQ_SYNTH_DIR := $(EQ_DIR)/synth
EQ_NETLIST := $(or $(NETLIST),$(EQ_SYNTH_DIR)/$(EQ_TOP).v)
EQ_RUN_DIR := $(EQ_DIR)/$(basename $(notdir $(EQ_NETLIST)))
EQ_THREADS ?= 4
EQ_WALL_S ?= 3600
EQ_MEMORY_GB ?= 12
EQ_RESET ?= rst_ni
EQ_LIBS := $(SYNTH_LIBS)
MACRO_LIB := $(filter %/fakeregfile_64x64.lib,$(SYNTH_LIBS))

# Fill, tap and decap cells of a routed netlist have no pins and no Liberty model.
EQ_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
  DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

.PHONY: eq eq-layout eq-routed gate-sim

# $(call eq_copy_libs,dir) unpacks the Liberty files into dir/in/lib.
define eq_copy_libs
for lib in $(EQ_LIBS); do \
	  case $$lib in *.gz) zcat $$lib > $(1)/in/lib/$$(basename $$lib .gz) ;; \
	  *) cp $$lib $(1)/in/lib/ ;; esac; done
endef

# Job fields of both checks, echoed in the run folder after the netlist is copied in.
define eq_job_common
physical=$$(for cell in $(EQ_PHYSICAL_CELLS); do \
	    grep -qE "^ *$$cell " in/netlist.v && echo "'$$cell'"; done | paste -sd, | sed 's/,/, /g'); \
	  if test -n "$$physical"; then echo "ignored_cells: [$$physical]"; fi; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "budget_rss_gb: $(EQ_MEMORY_GB)"
endef

# $(call eq_check,dir,netlist) runs the job of dir and fails without an EQUIVALENT verdict.
define eq_check
cd $$(realpath $(1)) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; \
	  status=$$?; tail -n 15 eqcheck.out; echo "eqcheck: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 || { echo "equivalence of $(2) not proved"; exit 1; }; \
	  grep -q '"verdict":"EQUIVALENT"' report.json || { echo "report.json holds no EQUIVALENT verdict"; exit 1; }
endef

# The stages guide the proof and leave the netlist as make synth writes it.
$(EQ_SYNTH_DIR)/$(EQ_TOP).v: $(MACRO_SOURCES) $(SYNTH_SDC) tools/synth.tcl
	SYNTH_STAGES=$(abspath $(EQ_SYNTH_DIR))/stages $(MAKE) --no-print-directory synth SYNTH_TOP=$(EQ_TOP) \
	  SYNTH_DIR=$(EQ_SYNTH_DIR) SYNTH_THREADS=$(EQ_THREADS)

# The checker runs in the real folder, with every input one folder below it. The register files are library
# cells without a function, so they are compared at their pins. Where the reference holds x or parallel_case,
# an x of the RTL may take any value in the netlist.
eq: $(EQ_NETLIST) $(EQ_SYNTH_DIR)/$(EQ_TOP).v
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -d $(EQ_SYNTH_DIR)/stages || { echo "missing $(EQ_SYNTH_DIR)/stages"; exit 1; }
	rm -rf $(EQ_RUN_DIR) && mkdir -p $(EQ_RUN_DIR)/in/lib
	cp $(EQ_NETLIST) $(EQ_RUN_DIR)/in/netlist.v
	cp -r $(EQ_SYNTH_DIR)/stages $(EQ_RUN_DIR)/in/stages
	$(call eq_copy_libs,$(EQ_RUN_DIR))
	$(GATESYN) ref --top $(EQ_TOP) --lib $(MACRO_LIB) --blackbox fakeregfile_64x64 --ignore-assertions \
	  -D SKF_RAM_MACRO -D SKF_NO_ASSERT -o $(EQ_RUN_DIR)/in/ref.v --findings $(EQ_RUN_DIR)/in/ref.findings \
	  -f $(MACRO_F) > $(EQ_RUN_DIR)/ref.log 2>&1 || { tail -n 20 $(EQ_RUN_DIR)/ref.log; exit 1; }
	@test -s $(EQ_RUN_DIR)/in/ref.v && test -f $(EQ_RUN_DIR)/in/ref.v.boxes || { echo "no reference written"; exit 1; }
	cd $(EQ_RUN_DIR) && { \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQ_TOP)'"; \
	  echo "verilog_design2_top: '$(EQ_TOP)'"; \
	  echo "liberty_files: [$$(ls in/lib/* | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g')]"; \
	  echo "mode: replace"; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  if test -n "$(EQ_RESET)"; then echo "reset: {$(EQ_RESET): 0}"; echo "reset_cycles: 2"; fi; \
	  echo "hints: ['in/stages']"; \
	  $(eq_job_common); \
	} > job.yaml
	@grep -E '^(x|undriven|full_case|parallel_case|warning) ' $(EQ_RUN_DIR)/in/ref.findings || true
	$(call eq_check,$(EQ_RUN_DIR),$(EQ_NETLIST))
	@echo "equivalent: $(EQ_NETLIST) and $(EQ_TOP)"

# ROUTED AGAINST SYNTHESIZED
# The flow buffers, resizes, builds the clock tree and fills, but keeps every register and its name, so the
# routed netlist is proved against the flow's copy of the synthesized one with registers paired by name. With
# make eq on that copy, the two verdicts make the routed netlist equal to the RTL.
EQ_LAYOUT_GOLDEN ?= $(PNR_RESULTS)/1_2_yosys.v
EQ_LAYOUT_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_LAYOUT_DIR := $(BUILD)/eq/$(PNR_TOP)/layout

eq-layout:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(EQ_LAYOUT_GOLDEN) || { echo "missing $(EQ_LAYOUT_GOLDEN)"; exit 1; }
	@test -s $(EQ_LAYOUT_NETLIST) || { echo "missing $(EQ_LAYOUT_NETLIST)"; exit 1; }
	rm -rf $(EQ_LAYOUT_DIR) && mkdir -p $(EQ_LAYOUT_DIR)/in/lib
	cp $(EQ_LAYOUT_GOLDEN) $(EQ_LAYOUT_DIR)/in/golden.v
	cp $(EQ_LAYOUT_NETLIST) $(EQ_LAYOUT_DIR)/in/netlist.v
	$(call eq_copy_libs,$(EQ_LAYOUT_DIR))
	cd $(EQ_LAYOUT_DIR) && { \
	  echo "input_paths: ['in/golden.v', 'in/netlist.v']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$$(ls in/lib/* | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g')]"; \
	  echo "registers: paired"; \
	  echo "clock: ['clk_i']"; \
	  $(eq_job_common); \
	} > job.yaml
	$(call eq_check,$(EQ_LAYOUT_DIR),$(EQ_LAYOUT_NETLIST))
	@echo "equivalent: $(EQ_LAYOUT_NETLIST) and $(EQ_LAYOUT_GOLDEN)"

# The first step proves the flow's own copy of the synthesized netlist, so both steps share one netlist.
# The top's netlist keeps its units as modules, so its first step is proved unit by unit.
EQ_ROUTED_FIRST = $(if $(filter $(TOP),$(PNR_TOP)),eq-units EQ_UNITS_NETLIST=$(EQ_LAYOUT_GOLDEN),\
  eq EQ_TOP=$(PNR_TOP) NETLIST=$(EQ_LAYOUT_GOLDEN))

eq-routed:
	$(MAKE) --no-print-directory $(EQ_ROUTED_FIRST)
	$(MAKE) --no-print-directory eq-layout

# UNIT BY UNIT
# make eq-units [EQ_UNITS_NETLIST=file] proves each unit of the top's netlist of make synth against that unit's RTL
# with the top's parameters, and the top's own logic with the units as boxes. Taken together, and with every unit
# reset by rst_ni alone, the verdicts make the netlist equal to the RTL. EQ_UNITS_ONLY=u_mst_arb,top checks only the
# instances named, and top for the top's own logic, which proves part of the netlist.
EQ_UNITS_NETLIST ?= $(BUILD)/synth/$(TOP)/$(TOP).v
EQ_UNITS_DIR := $(BUILD)/eq/units
EQ_UNIT_JOBS ?= 2
EQ_UNITS_ONLY ?=

.PHONY: eq-units
eq-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(EQ_UNITS_NETLIST) || { echo "missing $(EQ_UNITS_NETLIST)"; exit 1; }
	python3 tools/eq_units.py --netlist $(EQ_UNITS_NETLIST) --top $(TOP) --units "$(UNITS)" \
	  --file-list $(MACRO_F) --macro fakeregfile_64x64 --macro-lib $(MACRO_LIB) $(EQ_LIBS:%=--lib %) \
	  --define SKF_RAM_MACRO --define SKF_NO_ASSERT --reset $(EQ_RESET) --out $(EQ_UNITS_DIR) \
	  --jobs $(EQ_UNIT_JOBS) --threads $(EQ_THREADS) --wall $(EQ_WALL_S) --memory $(EQ_MEMORY_GB) \
	  --gatesyn $(GATESYN) --eqcheck $(EQCHECK) $(if $(EQ_UNITS_ONLY),--only $(EQ_UNITS_ONLY))

# GATE-LEVEL SIMULATION
# The netlist of make synth runs from X in the simulator, with the PDK's cell models without timing and the
# behavioural model of the register file. The testbench asserts that the control outputs are known out of
# reset. Each case of GATE_CASES runs in a folder of its own, and every one must pass. The default list holds a
# display case and a texture case, so both slave ports carry traffic in the netlist.
GATE_CASE ?=
GATE_CASES ?= $(or $(GATE_CASE),elim_four_sbs tex_formats)
GATE_SEED ?= 1
GATE_THREADS ?= 2
GATE_NETLIST := $(or $(NETLIST),$(BUILD)/synth/$(TOP)/$(TOP).v)
GATE_DIR := $(BUILD)/gate_sim/$(if $(NETLIST),$(basename $(notdir $(NETLIST))),$(TOP))
GATE_CELLS_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELLS_DIR)/*RVT*.v) $(GATE_CELLS_DIR)/empty.v

$(BUILD)/synth/$(TOP)/$(TOP).v: $(MACRO_SOURCES) $(SYNTH_SDC) tools/synth.tcl
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(TOP)

gate-sim: $(GATE_NETLIST) $(GATE_CASES:%=build/tb/cases/%/ops.txt)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@failed=""; for case in $(GATE_CASES); do \
	  run=$(GATE_DIR)/$$case; rm -rf $$run && mkdir -p $$run; \
	  start=$$(date +%s); $(POPPY) sim -nospecify --timescale 1ns/1ps --threads $(GATE_THREADS) \
	    -D SKF_TB_NETLIST rtl/skf_pkg.sv -f dv/tb/tb.f syn/fakeregfile_64x64.sv $(GATE_NETLIST) $(GATE_CELLS) \
	    --top tb_top --seed $(GATE_SEED) +case=$(CURDIR)/build/tb/cases/$$case +test=ops +seed=$(GATE_SEED) \
	    > $$run/sim.log 2>&1; \
	  status=$$?; tail -n 20 $$run/sim.log; \
	  echo "poppy: $$case exit $$status after $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 && grep -q "^PASS " $$run/sim.log && ! grep -q "^FAIL" $$run/sim.log || \
	    failed="$$failed $$case"; \
	done; \
	test -z "$$failed" || { echo "gate-level cases failed on $(GATE_NETLIST):$$failed"; exit 1; }; \
	echo "gate-level cases passed on $(GATE_NETLIST): $(GATE_CASES)"
