# Unit testbenches: make unit-NAME-verilator or unit-NAME-icarus (NAME: enc, dec, commit, sig_decide, rd_buf, tex_buf,
# rd_front, rd_front_tex, wr_front). The sig_decide testbench drives the commit decision alone and computes its expected
# values itself. The mst_arb, rr_arb, hdr_cache and tex_buf testbenches run in Verilator only, because Icarus does not
# elaborate the first one's arrays of structs, stops with a segmentation fault on the second, has no unpacked structs
# for the third and takes no variable index into the texture buffer's two-dimensional packed arrays. rd_front_tex and
# hdr_cache_display run the read front's testbench on the texture instance and the header cache's on the display
# instance. mst_arb_aged_three runs only the arbiter testbench's case of three texture ARs aged at once.
# hdr_cache_display_lead runs the display instance with the body AR channel and the job output always ready,
# and times every first body read against a model of the decoder busy time at four FETCH_LEAD values.
# pool_q32 runs the pool testbench with a prefetch queue of 32 entries, more than the 16 pointer values of an
# 8-entry ring.

UNIT_DIR := $(BUILD)/unit
UNIT_VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(if $(JOBSERVER),,-j 4) rtl/lint.vlt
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

# A variant runs another unit's testbench with other parameters: UNIT_TB_NAME names the testbench,
# UNIT_PARAMS_NAME holds the Verilator parameters and UNIT_IV_PARAMS_NAME the Icarus ones.
UNIT_TB_rd_front_tex := rd_front
UNIT_PARAMS_rd_front_tex := -GTexture=1
UNIT_IV_PARAMS_rd_front_tex := -Ptb_rd_front.Texture=1
UNIT_TB_hdr_cache_display := hdr_cache
UNIT_PARAMS_hdr_cache_display := -GTexture=0
UNIT_TB_hdr_cache_display_lead := hdr_cache
UNIT_PARAMS_hdr_cache_display_lead := -GTexture=0
UNIT_ARGS_hdr_cache_display_lead := +lead
UNIT_TB_mst_arb_aged_three := mst_arb
UNIT_ARGS_mst_arb_aged_three := +aged_three

unit_tb = $(or $(UNIT_TB_$(1)),$(1))

.SECONDEXPANSION:
unit-%-verilator: $$(UNIT_VEC_$$*)
	mkdir -p $(UNIT_DIR)
	$(UNIT_VERILATOR) $(UNIT_PARAMS_$*) -f $(RTL_F) dv/unit/tb_$(call unit_tb,$*).sv \
	  --top-module tb_$(call unit_tb,$*) -Mdir $(UNIT_DIR)/vl_$* -o tb
	$(call drop_objects,$(UNIT_DIR)/vl_$*)
	cd $(UNIT_DIR) && ./vl_$*/tb $(UNIT_ARGS_$*) +seed=1

unit-%-icarus: $$(UNIT_VEC_$$*)
	mkdir -p $(UNIT_DIR)
	$(UNIT_ICARUS) $(UNIT_IV_PARAMS_$*) -f $(RTL_F) dv/unit/tb_$(call unit_tb,$*).sv \
	  -s tb_$(call unit_tb,$*) -o $(UNIT_DIR)/tb_$*.vvp
	cd $(UNIT_DIR) && vvp -n tb_$*.vvp $(UNIT_ARGS_$*) +seed=1

# register unit: REGS_ARGS=+snapshot keeps the idle bus's address and carries a counter into bit 32
UNIT_ARGS_regs = $(REGS_ARGS)

# pool unit: stimulus and expected values from the reference model, POOL_ARGS=+bp=N adds backpressure
$(UNIT_DIR)/vec_pool/pool.txt: dv/unit/gen_pool_vectors.py dv/ref/skf_model.py
	python3 dv/unit/gen_pool_vectors.py --out $@

UNIT_VEC_pool := $(UNIT_DIR)/vec_pool/pool.txt
UNIT_ARGS_pool = +vec=$(abspath $(UNIT_DIR))/vec_pool/pool.txt $(POOL_ARGS)
UNIT_TB_pool_q32 := pool
UNIT_PARAMS_pool_q32 := -GPoolQueue=32
UNIT_VEC_pool_q32 := $(UNIT_VEC_pool)
UNIT_ARGS_pool_q32 = $(UNIT_ARGS_pool)
