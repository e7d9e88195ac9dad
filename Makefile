# Skimmia-FBC: make ci runs lint, test, elab, formal, mutants and coverage; make model and make synth run outside CI.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# Under make -jN every build takes its jobs from make's jobserver, so that the CI stages can run side by side.
JOBSERVER := $(filter-out -j,$(filter -j% --jobserver%,$(MAKEFLAGS)))
RTL_F := rtl/skf.f
MACRO_F := rtl/skf_macro.f
TOP := skf_top
# The units that the top instantiates, kept as modules of their own by synthesis
UNITS := skf_regs skf_wr_front skf_enc_xform skf_enc_pack skf_sig skf_sig_cache skf_wr_engine skf_pool \
  skf_rd_front skf_hdr_cache skf_dec skf_rd_buf skf_tex_buf skf_tex_wr_sink skf_mst_arb

.PHONY: all ci lint test test-build elab model clean

all: ci

# The stages are independent, so make -jN ci runs them side by side within N jobs (see .ci/run).
ci: lint test elab formal mutants coverage

# Under make ci every Verilator build keeps only its binary and its record of the sources, which the
# coverage report reads. Its precompiled headers, generated C++ and objects are dropped once it is linked,
# because they are at least 97 % of its size (150 MB for a unit testbench, 300 MB for the top-level one). A later
# run of such a build starts from scratch.
DROP_OBJECTS ?= 0
ci: export DROP_OBJECTS = 1
drop_objects = $(if $(filter 1,$(DROP_OBJECTS)),find $(1) -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' \
  -o -name '*.cpp' -o -name '*.h' -o -name '*.gch' -o -name '*.d' \) -delete)

# LINT
# Both shipped builds: behavioural RAMs for simulation, PDK register-file macros for synthesis.
lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall rtl/lint.vlt -DSKF_RAM_MACRO -f $(MACRO_F) --top-module $(TOP)
	slang -q -f $(RTL_F) --top $(TOP)
	slang -q -DSKF_RAM_MACRO -f $(MACRO_F) --top $(TOP)

# TESTS
# The top-level testbench and the cases are built once, then the list runs in parallel.
TB_CASES := frame_rgba8_testsrc2 frame_rgba8_smptebars elim_second_frame elim_four_sbs noise_rgba8 raw_boundary \
  solid_sbs fp16_specials frame_r8 frame_rg8 frame_rgb565 frame_rgb10a2 frame_rgba16f \
  frame_format_change corrupt_header invalidate_clear \
  passthrough passthrough_w_late idle_partial epoch_after_reset write_error reset_before_header format_change_reset
TB_CASES += hdr_read_error_reset hdr_read_error_write_error hdr_read_retry pt_read_rates pt_mixed_reads
TB_CASES += frame_counters qos_floor qos_floor_window
TB_CASES += frame_nv12_testsrc2 frame_p010_testsrc2 yuv_solid_raw yuv_partial yuv_corrupt_header yuv_stale_r8 \
  yuv_empty_planes yuv_frame_plane_move yuv_format_switch yuv_counters yuv_reset_mid_commit yuv10_reset_mid_commit
TB_CASES += yuv_plane_move_reset yuv_wrapped_bases yuv_stale_r8_reset frame_p010_direct
TB_CASES += tile_frame0_testsrc2 tile_frame_testsrc2 tile_rescan_testsrc2 tile_one_pixel tile_rotation tile_fit \
  tile_runs tile_beat_rule tile_spread_reads tile_run_pressure tile_back_to_back tile_hdr_read_error tile_toggle \
  tile_merges tile_reset_cuts tile_write_error tile_corrupt_header tile_counters tile_nv12 tile_p010

TB_CASES += pool_frame_r8 pool_frame_rg8 pool_frame_rgb565 pool_frame_rgb10a2 pool_frame_rgba16f pool_rgba8_testsrc2 \
  pool_rgba8_smptebars pool_nv12 pool_p010 pool_second_frame pool_changed_frame pool_solid_free pool_merges \
  pool_fallback pool_exhaustion pool_ring_full pool_cp1_frees pool_cp2_bad_entries pool_cp3_free_error \
  pool_cp4_given_up pool_cp5_tile_elim pool_refill_error pool_write_errors pool_old_hdr_fail pool_hdr_faults \
  pool_compact_toggle pool_ring_grow pool_base_change pool_reset_cuts pool_reset_mid_traffic pool_first_access \
  pool_registers pool_bad_front pool_reprogram_refill pool_reuse

TB_CASES += tex_formats tex_partial_regions tex_compacted tex_window_edges tex_bursts_across tex_wrap tex_slot_hits \
  tex_stale_after_write tex_read_during_write tex_merge_busy tex_corrupt_header tex_read_error tex_writes \
  tex_pt_both_ports tex_age_floor tex_tx3_two_region tex_tx3_three_region tex_tx3_compacted tex_pool_reuse \
  tex_pool_split_empty tex_pool_split_race tex_frame_invalidate tex_reset_mid_traffic tex_first_access \
  tex_random_hits tex_random_misses tex_scan tex_display_scan
TB_CASES += tex_formats_ids tex_edges_tile_elim tex_wrap_edges tex_window_writes tex_pool_low_frame \
  tex_compacted_reuse tex_compacted_split tex_pool_base_change tex_miss_writes tex_miss_writes_pool tex_lead_age \
  tex_buffers_move tex_pt_surface_ids
TB_CASES += scan_short_first scan_noise_cold scan_solid_first probe_solid_row_short_plain probe_short_then_full_plain
TB_CASES += read_after_body_error read_after_hdr_error read_after_error_frame read_after_hdr_fault tex_read_after_error
TB_CASES += pt_queue_bound body_error_held drain_gap_request inval_union floor_windows read_prefix_floor
TB_CASES += read_error_body_beats read_error_hdr_fetch read_error_frame_inval read_error_slot_churn \
  read_error_then_writes read_error_compacted read_error_tile_elim pool_ring8_rewrites reset_reads_in_flight \
  reset_back_to_back

TEST_LIST ?= dv/tests.txt
KNOWN_ISSUES ?= dv/known_issues.txt
TEST_RUN = python3 dv/run_tests.py --list $(TEST_LIST) --known $(KNOWN_ISSUES) --logs $(BUILD)/logs
TB_CASE_FILES = $(TB_CASES:%=build/tb/cases/%/ops.txt)

test-build: build/tb/verilator/tb_top build/tb/verilator_xinit/tb_top build/tb/icarus/tb_top.vvp $(TB_CASE_FILES)

# Under make ci the coverage stage runs the Verilator tests with its coverage builds, and these runs stand for
# the test stage's own (see COV_SHARED). test-own runs the rest of the list beside coverage, and test then
# reports every test of the list from the two runs. test-own exits 0 once it has written its results, so that
# a failing test still leaves the report to test, which fails.
CI_GOAL := $(if $(filter ci all,$(or $(MAKECMDGOALS),all)),1)

.PHONY: test-own
ifeq ($(CI_GOAL),1)
test: test-own coverage-runs
	$(TEST_RUN) --taken $(BUILD)/logs/own.results $(COV_RESULTS:%=--taken %)
else
test: test-build
	$(TEST_RUN) --jobs $(JOBS)
endif

test-own: coverage-list test-build
	rm -f $(BUILD)/logs/own.results
	$(TEST_RUN) --jobs $(JOBS) --skip $(COV_SHARED) --results $(BUILD)/logs/own.results || true

# PROTOCOL MODELS (outside CI)
# Two verifier threads each, so make -j3 model stays within the machine's share. The texture
# runs are the message and pipeline models with TEXTURE set.
MODELS := skf_commit skf_wrpipe skf_commit_pool skf_wrpipe_pool
TEX_MODELS := skf_commit_tex skf_wrpipe_tex

model: $(MODELS:%=$(BUILD)/protocol/%.ok) $(TEX_MODELS:%=$(BUILD)/protocol/%.ok)

$(BUILD)/protocol/%_tex.m: dv/protocol/%.m
	mkdir -p $(BUILD)/protocol
	sed 's/^  TEXTURE: 0;$$/  TEXTURE: 1;/' $< > $@
	grep -q '^  TEXTURE: 1;$$' $@

$(MODELS:%=$(BUILD)/protocol/%.ok): $(BUILD)/protocol/%.ok: dv/protocol/%.m
	mkdir -p $(BUILD)/protocol
	rumur --threads 2 --deadlock-detection stuck $< --output $(BUILD)/protocol/$*.c
	cc -O2 -mcx16 -o $(BUILD)/protocol/$* $(BUILD)/protocol/$*.c -lpthread
	timeout 300 $(BUILD)/protocol/$* > $(BUILD)/protocol/$*.log
	touch $@

$(TEX_MODELS:%=$(BUILD)/protocol/%.ok): $(BUILD)/protocol/%.ok: $(BUILD)/protocol/%.m
	rumur --threads 2 --deadlock-detection stuck $< --output $(BUILD)/protocol/$*.c
	cc -O2 -mcx16 -o $(BUILD)/protocol/$* $(BUILD)/protocol/$*.c -lpthread
	timeout 300 $(BUILD)/protocol/$* > $(BUILD)/protocol/$*.log
	touch $@

# Copies of the models with one deliberate fault each, every one of which must be reported
.PHONY: model-faults
model-faults:
	python3 dv/protocol/faults.py --out $(BUILD)/protocol/faults --jobs 3

clean:
	rm -rf $(BUILD)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/signoff.mk
include dv/unit/unit.mk
-include dv/tb/sim.mk
-include dv/tb/hazard.mk
-include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage.mk
