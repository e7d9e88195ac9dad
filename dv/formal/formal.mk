# Formal proofs with SymbiYosys: make formal

.PHONY: formal formal-pool

POOL_PROOFS := pool_tail_okay pool_tail_recover_d14 pool_handout_d14 pool_refill_d14 pool_full_d14 \
  pool_distinct_d14 pool_ports_d14 pool_two_d10 pool_reach_d15 pool_reprogram_d18

formal:
	python3 dv/formal/run_formal.py --out $(BUILD)/formal --jobs $(JOBS)

# the pool unit's proofs alone
formal-pool:
	python3 dv/formal/run_formal.py --out $(BUILD)/formal --jobs $(JOBS) $(POOL_PROOFS)
