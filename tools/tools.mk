# Steps run by the team's own tools: synthesis lint (elab), the simulator's top-level runs, synthesis.

GATESYN ?= gatesyn
POPPY ?= poppy
ELAB_FLAGS := --top $(TOP) --rules chip --no-latches --clock clk_i --reset rst_ni

.PHONY: elab sim-poppy

# No latch, loop, undriven or multiply driven net, in both shipped builds.
elab:
	$(GATESYN) lint $(ELAB_FLAGS) -f $(RTL_F)
	$(GATESYN) lint $(ELAB_FLAGS) --ours syn/fakeregfile_64x64.sv -D SKF_RAM_MACRO -f $(RTL_F)

# One top-level case in the simulator, four-state, assertions on: make sim-poppy CASE=name [TEST=name] [SEED=n]
POPPY_SEED ?= 1
sim-poppy: build/tb/cases/$(CASE)/ops.txt
	rm -rf $(BUILD)/poppy/$(CASE) && mkdir -p $(BUILD)/poppy/$(CASE)
	$(POPPY) sim -f $(RTL_F) -f dv/tb/tb.f \
	  --top tb_top --seed $(POPPY_SEED) +case=$(CURDIR)/build/tb/cases/$(CASE) \
	  +test=$(or $(TEST),ops) +seed=$(POPPY_SEED) > $(BUILD)/poppy/$(CASE)/sim.log 2>&1; \
	tail -n 20 $(BUILD)/poppy/$(CASE)/sim.log; grep -q "^PASS " $(BUILD)/poppy/$(CASE)/sim.log
