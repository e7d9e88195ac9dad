[tasks]
order
stream
partial
partial_hdr
partial_reach
partial_hdr_reach
compact
compact_w
compact_reach

[options]
order: mode prove
stream: mode bmc
stream: depth 18
partial: mode bmc
partial: depth 17
partial_hdr: mode bmc
partial_hdr: depth 16
partial_reach: mode cover
partial_reach: depth 17
partial_hdr_reach: mode cover
partial_hdr_reach: depth 16
compact: mode bmc
compact: depth 18
compact_w: mode bmc
compact_w: depth 14
compact_reach: mode cover
compact_reach: depth 14

[engines]
order: abc pdr
stream: smtbmc boolector
partial: abc bmc3
partial_hdr: abc bmc3
partial_reach: smtbmc boolector
partial_hdr_reach: smtbmc boolector
compact: abc bmc3
compact_w: abc bmc3
compact_reach: smtbmc boolector

[script]
order: read_slang -DFORMAL -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
stream: read_slang -DFORMAL -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
partial: read_slang -DFORMAL -DFV_PARTIAL -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
partial_hdr: read_slang -DFORMAL -DFV_PARTIAL -DFV_EARLY_B -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
partial_hdr_reach: read_slang -DFORMAL -DFV_PARTIAL -DFV_EARLY_B -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
partial_reach: read_slang -DFORMAL -DFV_PARTIAL -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
compact_w: read_slang -DFORMAL -DFV_COMPACT -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
compact: read_slang -DFORMAL -DFV_COMPACT -DFV_EARLY_B -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
compact_reach: read_slang -DFORMAL -DFV_COMPACT -DFV_EARLY_B -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_wr_engine_bus.sv skf_wr_engine_pool.sv skf_wr_engine_issue.sv skf_wr_engine.sv fv_wr_engine.sv --top fv_wr_engine
prep -top fv_wr_engine
flatten
memory_map
opt -fast
splitcells
opt_clean
order: chformal -remove fv_wr_engine/f_w_after_aw fv_wr_engine/f_w_strobe fv_wr_engine/f_burst_room fv_wr_engine/f_release_owned
partial_hdr: chformal -remove fv_wr_engine/f_w_after_aw fv_wr_engine/f_w_strobe fv_wr_engine/f_burst_room fv_wr_engine/f_release_owned
compact: chformal -remove fv_wr_engine/f_w_after_aw fv_wr_engine/f_w_strobe fv_wr_engine/f_burst_room fv_wr_engine/f_release_owned
stream: chformal -remove fv_wr_engine/f_hdr_after_okay fv_wr_engine/f_aw_once fv_wr_engine/f_aw_kind_order fv_wr_engine/f_aw_fields fv_wr_engine/f_alloc_matches fv_wr_engine/f_retire_once fv_wr_engine/f_retire_reported

[files]
../../rtl/skf_pkg.sv
../../rtl/skf_fifo.sv
../../rtl/skf_rr_arb.sv
../../rtl/skf_wr_engine_bus.sv
../../rtl/skf_wr_engine_pool.sv
../../rtl/skf_wr_engine_issue.sv
../../rtl/skf_wr_engine.sv
fv_wr_engine.sv
