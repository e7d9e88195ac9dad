# Formal proofs with SymbiYosys: make formal

.PHONY: formal

formal:
	python3 dv/formal/run_formal.py --out $(BUILD)/formal --jobs $(JOBS)
