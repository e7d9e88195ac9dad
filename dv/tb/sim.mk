# Top-level testbench in Verilator and Icarus Verilog. Run from the repository root:
#   make sim-verilator CASE=frame_rgba8_testsrc2      plays the case's ops.txt (TEST=ops)
#   make sim-icarus TEST=bfm_selftest                 bus models looped into the memory model
# TEST is one of ops, split_strobe, burst4k, random_reads, reset_mid_traffic, apb_regs, reset_ports, reset_sweep,
# reset_status, scan_throughput, write_throughput, tex_smoke and bfm_selftest. CASE names a case of the reference
# model, generated into build/tb/cases. SEED seeds all randomness, SIM_ARGS adds plusargs (+dram_bp=N, +client_bp=N,
# +dram_latency=N, +dram_jitter=N, +dry_run, +targets_advisory, +image_errors=N to list N memory mismatches,
# +watch_beat=ADDR to list every memory write of one beat)
# and COVERAGE=1 builds Verilator with line and branch coverage. SIM_PARAMS sets parameters of tb_top in a Verilator
# build, which then takes a SIM_BUILD of its own (SIM_PARAMS=-GPoolQueue=32 SIM_BUILD=build/tb_q32). A run passes
# when its log ends in "PASS <name>"; MEASURE and TARGET lines report the targets, and +targets_advisory reports a
# missed target without failing the run. The measure_write and measure_scan operations of a case pick the write or
# read that write_throughput or scan_throughput measures.
#   make sim-verilator-xinit CASE=frame_rgba8_testsrc2 SEED=5   flops start from random values (own build)

SIM_BUILD ?= build/tb
SIM_RTL_F ?= rtl/skf.f
SIM_TB_F := dv/tb/tb.f
SIM_SOURCES = $(shell cat $(SIM_RTL_F) $(SIM_TB_F)) $(SIM_RTL_F) $(SIM_TB_F) dv/tb/skf_tb_regs.svh dv/tb/skf_tb_tex_ops.svh \
  dv/tb/skf_tb_reset_sweep.svh
CASE ?= frame_rgba8_testsrc2
TEST ?= ops
SEED ?= 1
SIM_ARGS ?=
SIM_JOBS ?= 4
COVERAGE ?= 0

SIM_NO_CASE := apb_regs bfm_selftest reset_ports reset_sweep reset_status
SIM_CASE_DIR = $(SIM_BUILD)/cases/$(CASE)
# Runs of one case with another seed or other plusargs get folders of their own, so the list can run them side by side.
SIM_VARIANT = $(if $(or $(filter-out 1,$(SEED)),$(SIM_ARGS)),.$(SEED)$(if $(SIM_ARGS),.$(shell printf '%s' '$(SIM_ARGS)' | md5sum | cut -c1-8)))
SIM_NAME = $(if $(filter $(TEST),$(SIM_NO_CASE)),$(TEST),$(TEST).$(CASE))$(SIM_VARIANT)
SIM_PLUSARGS = +test=$(TEST) +seed=$(SEED) $(if $(filter $(TEST),$(SIM_NO_CASE)),,+case=$(abspath $(SIM_CASE_DIR))) \
	$(SIM_TARGET_$(CASE)) $(SIM_ARGS)

# memory traffic target of the lavfi frames
SIM_TARGET_frame_rgba8_testsrc2 := +target_dram_pct=60
SIM_TARGET_frame_rgba8_smptebars := +target_dram_pct=60
SIM_TARGET_pool_rgba8_testsrc2 := +target_dram_pct=60
SIM_TARGET_pool_rgba8_smptebars := +target_dram_pct=60

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal --top-module tb_top $(if $(JOBSERVER),,-j $(SIM_JOBS)) \
  --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1 $(SIM_PARAMS)
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-line
endif

$(SIM_BUILD)/verilator/tb_top: $(SIM_SOURCES)
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -f $(SIM_RTL_F) -f $(SIM_TB_F) --Mdir $(SIM_BUILD)/verilator -o tb_top
	$(call drop_objects,$(@D))

# Every flop without a reset starts from a random value, drawn from SEED at run time.
$(SIM_BUILD)/verilator_xinit/tb_top: $(SIM_SOURCES)
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --x-assign unique --x-initial unique -f $(SIM_RTL_F) -f $(SIM_TB_F) \
	  --Mdir $(SIM_BUILD)/verilator_xinit -o tb_top
	$(call drop_objects,$(@D))

$(SIM_BUILD)/icarus/tb_top.vvp: $(SIM_SOURCES)
	@mkdir -p $(@D)
	iverilog -g2012 -DSKF_NO_ASSERT -s tb_top -o $@ -f $(SIM_RTL_F) -f $(SIM_TB_F)

$(SIM_BUILD)/cases/%/ops.txt: dv/ref/gen_case.py dv/ref/video_edge_cases.py dv/ref/partial_cases.py dv/ref/pool_cases.py \
  dv/ref/tex_cases.py dv/ref/tex_stress_cases.py dv/ref/error_cases.py dv/ref/scan_cases.py dv/ref/skf_model.py \
  dv/ref/port_rule_cases.py dv/ref/gen_vectors.py dv/ref/scan_probe_cases.py dv/ref/recovery_cases.py
	rm -rf $(@D)
	python3 dv/ref/gen_case.py $* $(@D)

# sim-checks
# The checkers that pool_check operations listed in pool_checks.txt run after the simulation, on their dumps, and
# their output goes into sim.log. One that exits nonzero adds a FAIL line. The run shows the last 20 lines of
# sim.log, preceded by every MEASURE and TARGET line above them. Every simulator's run ends with it.
define sim-checks
if [ -f pool_checks.txt ]; then \
	  while read -r script check dump; do \
	    python3 "$$script" "$$check" "$$dump" >> sim.log 2>&1 || echo "FAIL pool check of $$dump" >> sim.log; \
	  done < pool_checks.txt; \
	fi; \
	lines=$$(wc -l < sim.log); \
	if [ $$lines -gt 20 ]; then head -n $$((lines - 20)) sim.log | grep -E '^(MEASURE|TARGET) '; fi; \
	tail -n 20 sim.log
endef

# sim-run SIMULATOR, COMMAND
define sim-run
	@rm -rf $(SIM_BUILD)/run/$(1)/$(SIM_NAME) && mkdir -p $(SIM_BUILD)/run/$(1)/$(SIM_NAME)
	cd $(SIM_BUILD)/run/$(1)/$(SIM_NAME) && $(2) $(SIM_PLUSARGS) > sim.log 2>&1; \
	$(sim-checks); grep -q "^PASS " sim.log && ! grep -q "^FAIL" sim.log
endef

.PHONY: sim-verilator sim-verilator-xinit sim-icarus
sim-verilator: $(SIM_BUILD)/verilator/tb_top $(if $(filter $(TEST),$(SIM_NO_CASE)),,$(SIM_CASE_DIR)/ops.txt)
	$(call sim-run,verilator,$(abspath $<) +verilator+seed+$(SEED) \
	  $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+coverage.dat))

sim-verilator-xinit: $(SIM_BUILD)/verilator_xinit/tb_top $(if $(filter $(TEST),$(SIM_NO_CASE)),,$(SIM_CASE_DIR)/ops.txt)
	$(call sim-run,verilator_xinit,$(abspath $<) +verilator+seed+$(SEED) +verilator+rand+reset+2)

sim-icarus: $(SIM_BUILD)/icarus/tb_top.vvp $(if $(filter $(TEST),$(SIM_NO_CASE)),,$(SIM_CASE_DIR)/ops.txt)
	$(call sim-run,icarus,vvp -n $(abspath $<))
