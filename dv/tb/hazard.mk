# Hazard testbench in Verilator and Icarus Verilog. Run from the repository root:
#   make hazard-verilator TEST=slot_pressure
#   make hazard-icarus TEST=read_during_write
# TEST is one of read_during_write, partial_merge_busy, slot_pressure, mixed_id_bursts, frame_mid_traffic,
# random_traffic, mshr_waiter, fault_traffic, video_traffic, video_plane_move, tile_traffic, tile_video,
# tile_toggle, pool_traffic, pool_video, tex_traffic and tex_video (the pool tests with texture reads beside
# them). SEED seeds all randomness and SIM_ARGS adds plusargs (+ops=N for the random tests, +video10 to make the
# video surface of the video tests, tile_video and pool_video YUV420_10 instead of YUV420_8, +tile_r8 to give
# surface 1 of tile_traffic tile_elim as well, +small_pool to give the pool tests rings of 8 and 16 entries and fewer
# blocks than SBs, +tex to run texture reads beside any random test, +tex_writes to add texture write bursts to
# them, +fault_verbose to list the faults that fault_traffic, the tile tests and the pool tests see on the master
# port).
# HAZARD_JOBS sets the parallel jobs of the Verilator build, which under make -j takes its jobs from make instead.
# The build carries line coverage and the cover points, so that make coverage runs the same binary (see
# coverage.mk).
# A run passes when its log ends in "PASS <test>" and holds no FAIL line.

SIM_BUILD ?= build/tb
SIM_RTL_F ?= rtl/skf.f
SEED ?= 1
SIM_ARGS ?=
HAZARD_JOBS ?= $(JOBS)

HAZARD_TB_F := dv/tb/hazard.f
HAZARD_COVER := dv/cover/skf_cover.sv
HAZARD_VLT := dv/tb/hazard.vlt
HAZARD_SOURCES = $(shell cat $(SIM_RTL_F) $(HAZARD_TB_F)) $(SIM_RTL_F) $(HAZARD_TB_F) dv/tb/skf_tb_regs.svh \
  dv/tb/tb_hazard_tex.svh \
  $(HAZARD_COVER) $(HAZARD_VLT)
HAZARD_VERILATOR := $(abspath $(SIM_BUILD))/hazard_verilator/tb_hazard
HAZARD_SHARED ?= $(HAZARD_VERILATOR)
HAZARD_ICARUS := $(SIM_BUILD)/hazard_icarus/tb_hazard.vvp
HAZARD_PLUSARGS = +test=$(TEST) +seed=$(SEED) $(SIM_ARGS)

# Parallel runs of the list share one build, so the builds take a lock. The control file must come before the
# sources it names, and the cover file imports the testbench package, so it follows the testbench list.
# HAZARD_SHARED is the build of the tests when the coverage builds are made under another SIM_BUILD.
# Every generated file is compiled on its own, because grouping them by job count made units that took minutes.
# Under make ci the objects are dropped under the same lock, so that they are never deleted while another run
# of the list is building.
HAZARD_BUILD_JOBS = $(if $(JOBSERVER),,-j $(HAZARD_JOBS))

$(sort $(HAZARD_VERILATOR) $(HAZARD_SHARED)): $(HAZARD_SOURCES)
	@mkdir -p $(@D)
	flock $(@D).lock verilator --binary --timing --assert -Wno-fatal --top-module tb_hazard $(HAZARD_BUILD_JOBS) \
	  --output-groups 0 --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1 --coverage-line --coverage-user \
	  $(HAZARD_VLT) -f $(SIM_RTL_F) -f $(HAZARD_TB_F) $(HAZARD_COVER) --Mdir $(@D) -o tb_hazard
	$(if $(drop_objects),flock $(@D).lock $(call drop_objects,$(@D)))

$(HAZARD_ICARUS): $(HAZARD_SOURCES)
	@mkdir -p $(@D)
	flock $(@D).lock iverilog -g2012 -DSKF_NO_ASSERT -s tb_hazard -o $@ -f $(SIM_RTL_F) -f $(HAZARD_TB_F)

test-build: $(HAZARD_VERILATOR)

# hazard-run SIMULATOR, COMMAND
# Each seed of a test runs in a folder of its own, so seeds of one test can run side by side.
HAZARD_RUN_DIR = $(SIM_BUILD)/run/hazard_$(1)/$(TEST).$(SEED)

define hazard-run
	@rm -rf $(HAZARD_RUN_DIR) && mkdir -p $(HAZARD_RUN_DIR)
	cd $(HAZARD_RUN_DIR) && $(2) $(HAZARD_PLUSARGS) > sim.log 2>&1; \
	tail -n 20 sim.log; grep -q "^PASS $(TEST)$$" sim.log && ! grep -q "^FAIL" sim.log
endef

.PHONY: hazard-verilator hazard-icarus
hazard-verilator: $(HAZARD_VERILATOR)
	$(call hazard-run,verilator,$(abspath $<) +verilator+seed+$(SEED))

hazard-icarus: $(HAZARD_ICARUS)
	$(call hazard-run,icarus,vvp -n $(abspath $<))
