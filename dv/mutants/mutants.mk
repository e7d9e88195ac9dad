# MUTATION TESTING
# MUTANT_TESTS lists the tests whose rows run, comma-separated, or all.
MUTANT_TESTS ?= all
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants-draw mutants

mutants-draw:
	python3 dv/mutants/draw.py $(MUTANT_DRAW_FLAGS)

mutants:
	python3 dv/mutants/run.py --only $(MUTANT_TESTS) --jobs $(MUTANT_JOBS) --out $(BUILD)/mutants \
	  $(MUTANT_FLAGS)
