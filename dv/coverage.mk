# COVERAGE
# This file appends to VERILATOR_FLAGS and reads the hazard build's variables, so it must be included
# after sim.mk and hazard.mk.

COV_DIR ?= $(BUILD)/cov
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_ABS := $(abspath $(COV_DIR))
COV_RUN = python3 dv/run_tests.py --known $(KNOWN_ISSUES) --logs $(COV_DIR)/logs

.PHONY: coverage coverage-list coverage-runs

# COVER POINTS
# The bind modules enter the coverage builds only. The top-level rule's prerequisites were read
# before this file, so the cover file is added to them here, and it follows the testbench list on
# the command line because it imports the package.
COV_COVER := dv/cover/skf_cover.sv

ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-user
SIM_TB_F += $(COV_COVER)
$(SIM_BUILD)/verilator/tb_top $(SIM_BUILD)/verilator_xinit/tb_top: $(COV_COVER)
endif

# The list is read when the target runs, so tests added to it are measured too. Each test runs in its
# own folder under run/, which holds exactly one coverage.dat when the test ends. The unit tests build
# their own models, so they run while the shared top-level builds are made. The hazard build and the cases
# are prerequisites, so that under make -j ci the tests and coverage wait for the same builds instead of
# making them twice. Under make -j the builds take their jobs from make's jobserver.
COV_BUILD_JOBS = $(if $(JOBSERVER),,-j $(JOBS))
COV_SHARED = $(COV_DIR)/shared.txt
COV_RESULTS = $(COV_DIR)/logs/units.results $(COV_DIR)/logs/top.results

coverage-list:
	mkdir -p $(COV_DIR)
	python3 dv/coverage.py list --tests $(TEST_LIST) --units $(COV_DIR)/units.txt --top $(COV_DIR)/top.txt \
	  --builds $(COV_DIR)/builds.txt --shared $(COV_SHARED) --makefile $(COV_MAKEFILE) \
	  --run-dir $(COV_ABS)/run --obj-dir $(COV_ABS)/obj --tb-dir $(COV_ABS)/tb --cases $(abspath build/tb/cases)

# The runs write their results for the test stage and their exit codes for the report. The target itself
# exits 0 even when a build or test fails, so that make -k still runs the test stage's report, and a test
# with no result there fails it.
coverage-runs: coverage-list $(HAZARD_VERILATOR) $(TB_CASE_FILES)
	rm -rf $(COV_DIR)/run $(COV_DIR)/logs $(COV_DIR)/annotate
	mkdir -p $(COV_DIR)/logs
	$(COV_RUN) --list $(COV_DIR)/units.txt --jobs $(JOBS) --results $(COV_DIR)/logs/units.results \
	  > $(COV_DIR)/units.log 2>&1 & units=$$!; \
	$(MAKE) -f $(COV_MAKEFILE) $(COV_BUILD_JOBS) COVERAGE=1 SIM_BUILD=$(COV_ABS)/tb HAZARD_SHARED=$(HAZARD_VERILATOR) \
	  $$(cat $(COV_DIR)/builds.txt) \
	  && $(COV_RUN) --list $(COV_DIR)/top.txt --jobs $(JOBS) --results $(COV_DIR)/logs/top.results; \
	top=$$?; \
	wait $$units; units=$$?; \
	cat $(COV_DIR)/units.log; \
	echo "$$top $$units" > $(COV_DIR)/logs/exit_codes

coverage: coverage-runs
	python3 dv/coverage.py report --tests $(COV_DIR)/units.txt --tests $(COV_DIR)/top.txt \
	  --run-dir $(COV_DIR)/run --builds $(COV_DIR)/builds.txt --obj-dir $(COV_DIR)/obj --merged $(COV_DIR)/merged.dat \
	  --annotate $(COV_DIR)/annotate --uncovered $(COV_DIR)/uncovered.txt --known $(KNOWN_ISSUES)
	read top units < $(COV_DIR)/logs/exit_codes && [ "$$top" = 0 ] && [ "$$units" = 0 ]

# UNIT TESTBENCHES
# Same sources, vectors and plusargs as unit-NAME-verilator, in a build folder of its own.
COV_UNIT_MDIR ?=

unit-%-coverage: $$(UNIT_VEC_$$*)
	mkdir -p $(UNIT_DIR) $(COV_UNIT_MDIR)
	$(UNIT_VERILATOR) --coverage-line --coverage-user $(UNIT_PARAMS_$*) -f $(RTL_F) $(COV_COVER) \
	  dv/unit/tb_$(call unit_tb,$*).sv --top-module tb_$(call unit_tb,$*) \
	  -Mdir $(or $(COV_UNIT_MDIR),$(UNIT_DIR)/vl_$*_cov) -o tb
	$(call drop_objects,$(or $(COV_UNIT_MDIR),$(UNIT_DIR)/vl_$*_cov))
	cd $(UNIT_DIR) && $(abspath $(or $(COV_UNIT_MDIR),$(UNIT_DIR)/vl_$*_cov))/tb $(UNIT_ARGS_$*) +seed=1 \
	  +verilator+coverage+file+coverage.dat

# HAZARD TESTBENCH
# The tests' build already has coverage, so the coverage runs link to it rather than build the testbench again.
# Its folder holds Verilator's record of the sources, which the report checks.
$(COV_ABS)/tb/hazard_coverage/tb_hazard: $(HAZARD_SHARED)
	@mkdir -p $(dir $(@D))
	rm -rf $(@D)
	ln -s $(<D) $(@D)
