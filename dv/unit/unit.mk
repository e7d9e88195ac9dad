# Unit testbenches: make unit-NAME-verilator or unit-NAME-icarus (NAME: enc, dec, commit, sig_decide, rd_buf, rd_front,
# wr_front). The sig_decide testbench drives the commit decision alone and computes its expected values itself.
# The mst_arb and rr_arb testbenches run in Verilator only, because Icarus does not elaborate the first one's
# arrays of structs and stops with a segmentation fault on the second.

UNIT_DIR := $(BUILD)/unit
UNIT_VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 rtl/lint.vlt
UNIT_ICARUS := iverilog -g2012 -DSKF_NO_ASSERT

# stimulus and expected values from the reference model
$(UNIT_DIR)/vec_commit/done: dv/unit/gen_commit_cases.py dv/ref/skf_model.py
	python3 dv/unit/gen_commit_cases.py --out $(UNIT_DIR)/vec_commit --seed 1
	touch $@

$(UNIT_DIR)/vec_dec/done: dv/ref/gen_vectors.py dv/ref/skf_model.py
	mkdir -p $(UNIT_DIR)/vec_dec
	for format in 0 1 2 3 4 5 6 7; do \
	  python3 dv/ref/gen_vectors.py dec --format $$format --count 24 --seed 7 \
	    --out $(UNIT_DIR)/vec_dec/dec_$$format.txt || exit 1; \
	done
	touch $@

$(UNIT_DIR)/vec_enc/done:
	python3 dv/unit/tb_enc_vectors.py --out $(UNIT_DIR)/vec_enc
	touch $@

UNIT_VEC_commit := $(UNIT_DIR)/vec_commit/done
UNIT_VEC_dec := $(UNIT_DIR)/vec_dec/done
UNIT_VEC_enc := $(UNIT_DIR)/vec_enc/done
UNIT_ARGS_commit := +vec=$(abspath $(UNIT_DIR))/vec_commit
UNIT_ARGS_dec := +vectors=$(abspath $(UNIT_DIR))/vec_dec
UNIT_ARGS_enc := +vecdir=$(abspath $(UNIT_DIR))/vec_enc

.SECONDEXPANSION:
unit-%-verilator: $$(UNIT_VEC_$$*)
	mkdir -p $(UNIT_DIR)
	$(UNIT_VERILATOR) -f $(RTL_F) dv/unit/tb_$*.sv --top-module tb_$* -Mdir $(UNIT_DIR)/vl_$* -o tb
	cd $(UNIT_DIR) && ./vl_$*/tb $(UNIT_ARGS_$*) +seed=1

unit-%-icarus: $$(UNIT_VEC_$$*)
	mkdir -p $(UNIT_DIR)
	$(UNIT_ICARUS) -f $(RTL_F) dv/unit/tb_$*.sv -s tb_$* -o $(UNIT_DIR)/tb_$*.vvp
	cd $(UNIT_DIR) && vvp -n tb_$*.vvp $(UNIT_ARGS_$*) +seed=1

# pool unit: stimulus and expected values from the reference model, POOL_ARGS=+bp=N adds backpressure
$(UNIT_DIR)/vec_pool/pool.txt: dv/unit/gen_pool_vectors.py dv/ref/skf_model.py
	python3 dv/unit/gen_pool_vectors.py --out $@

UNIT_VEC_pool := $(UNIT_DIR)/vec_pool/pool.txt
UNIT_ARGS_pool = +vec=$(abspath $(UNIT_DIR))/vec_pool/pool.txt $(POOL_ARGS)

# The read front's testbench again with the texture port's parameters
unit-rd_front_tex-verilator:
	mkdir -p $(UNIT_DIR)
	$(UNIT_VERILATOR) -GTexture=1 -f $(RTL_F) dv/unit/tb_rd_front.sv --top-module tb_rd_front \
	  -Mdir $(UNIT_DIR)/vl_rd_front_tex -o tb
	cd $(UNIT_DIR) && ./vl_rd_front_tex/tb +seed=1

unit-rd_front_tex-icarus:
	mkdir -p $(UNIT_DIR)
	$(UNIT_ICARUS) -Ptb_rd_front.Texture=1 -f $(RTL_F) dv/unit/tb_rd_front.sv -s tb_rd_front \
	  -o $(UNIT_DIR)/tb_rd_front_tex.vvp
	cd $(UNIT_DIR) && vvp -n tb_rd_front_tex.vvp +seed=1
