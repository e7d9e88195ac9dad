# Steps run by the team's own tools: synthesis lint (elab), the simulator's top-level runs, synthesis.

GATESYN ?= gatesyn
POPPY ?= poppy
ELAB_FLAGS := --top $(TOP) --rules chip --no-latches --clock clk_i --reset rst_ni

.PHONY: elab sim-four-state

# No latch, loop, undriven or multiply driven net, in both shipped builds.
elab:
	$(GATESYN) lint $(ELAB_FLAGS) -f $(RTL_F)
	$(GATESYN) lint $(ELAB_FLAGS) --ours syn/fakeregfile_64x64.sv -D SKF_RAM_MACRO -f $(RTL_F)

# One top-level case in the simulator, four-state, assertions on: make sim-four-state CASE=name [TEST=name] [SEED=n]
# It runs in its own folder, where the testbench leaves the dumps of pool_check operations, and their checkers
# run after it as in sim.mk.
POPPY_SEED ?= 1
POPPY_SIM_FLAGS ?=
POPPY_RUN = $(BUILD)/poppy/$(CASE)
POPPY_FILES = $(addprefix $(CURDIR)/,$(shell cat $(RTL_F) dv/tb/tb.f))
sim-four-state: build/tb/cases/$(CASE)/ops.txt
	rm -rf $(POPPY_RUN) && mkdir -p $(POPPY_RUN)
	cd $(POPPY_RUN) && $(POPPY) sim $(POPPY_SIM_FLAGS) -I $(CURDIR) $(POPPY_FILES) \
	  --top tb_top --seed $(POPPY_SEED) +case=$(CURDIR)/build/tb/cases/$(CASE) \
	  +test=$(or $(TEST),ops) +seed=$(POPPY_SEED) > sim.log 2>&1; \
	status=$$?; \
	$(sim-checks); \
	test $$status -eq 0 && grep -q "^PASS " sim.log && ! grep -q "^FAIL" sim.log

# The formal properties as concurrent assertions in the simulator, on random stimulus.
FORMAL_SVA_SEEDS ?= 1 2
.PHONY: formal-sva
formal-sva:
	set -e; for seed in $(FORMAL_SVA_SEEDS); do \
	  $(POPPY) sim rtl/skf_pkg.sv rtl/skf_fifo.sv rtl/skf_rr_arb.sv rtl/skf_wr_engine_bus.sv rtl/skf_wr_engine_pool.sv \
	    rtl/skf_wr_engine_issue.sv rtl/skf_wr_engine.sv dv/formal/fv_wr_engine.sv --top fv_wr_engine --seed $$seed; \
	  for width in 4 5 8; do \
	    $(POPPY) sim dv/formal/fv_tile_round_trip.sv --top fv_tile_round_trip -G Width=$$width --seed $$seed; \
	  done; \
	  for format in 0 4; do \
	    $(POPPY) sim rtl/skf_pkg.sv rtl/skf_enc_xform.sv rtl/skf_dec_predict.sv dv/formal/fv_xform_predict.sv \
	      --top fv_xform_predict -G FormatCode=$$format --seed $$seed; \
	  done; \
	  for depth in 2 3; do \
	    $(POPPY) sim rtl/skf_fifo.sv dv/formal/fv_fifo.sv --top fv_fifo -G Depth=$$depth --seed $$seed; \
	  done; \
	  for classes in 1 2; do \
	    $(POPPY) sim rtl/skf_pkg.sv rtl/skf_fifo.sv rtl/skf_rr_arb.sv rtl/skf_pool_free.sv rtl/skf_pool.sv \
	      dv/formal/fv_pool.sv --top fv_pool -G Classes=$$classes --seed $$seed; \
	  done; \
	  $(POPPY) sim rtl/skf_pkg.sv rtl/skf_fifo.sv rtl/skf_rr_arb.sv rtl/skf_mst_arb.sv dv/formal/fv_mst_arb.sv \
	    --top fv_mst_arb --seed $$seed; \
	  $(POPPY) sim rtl/skf_pkg.sv rtl/skf_fifo.sv rtl/skf_rr_arb.sv rtl/skf_ram_1r1w.sv rtl/skf_rd_buf_pt.sv \
	    rtl/skf_rd_return.sv rtl/skf_rd_slot_ctrl.sv rtl/skf_tex_buf.sv dv/formal/fv_tex_buf.sv --top fv_tex_buf \
	    --seed $$seed; \
	done

# Every tool that the CI steps call, the team's and the open ones.
.PHONY: check-tools
check-tools:
	@for tool in verilator iverilog slang $(GATESYN) $(POPPY) sby yosys ffmpeg; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
