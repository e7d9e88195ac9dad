[tasks]
tail_okay
tail_recover_d14
handout_d14
refill_d14
full_d14
distinct_d14
ports_d14
two_d10
reach_d15
reprogram_d18

[options]
tail_okay: mode prove
tail_recover_d14: mode bmc
tail_recover_d14: depth 14
handout_d14: mode bmc
handout_d14: depth 14
refill_d14: mode bmc
refill_d14: depth 14
full_d14: mode bmc
full_d14: depth 14
distinct_d14: mode bmc
distinct_d14: depth 14
ports_d14: mode bmc
ports_d14: depth 14
two_d10: mode bmc
two_d10: depth 10
reach_d15: mode cover
reach_d15: depth 15
reprogram_d18: mode bmc
reprogram_d18: depth 18

[engines]
tail_okay: abc pdr
tail_recover_d14: smtbmc yices
handout_d14: smtbmc yices
refill_d14: smtbmc yices
full_d14: smtbmc yices
distinct_d14: smtbmc yices
ports_d14: smtbmc yices
two_d10: smtbmc yices
reach_d15: smtbmc yices
reprogram_d18: smtbmc yices

[script]
tail_okay: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 -G Recover=0 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
tail_recover_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
handout_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
refill_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
full_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
distinct_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
ports_d14: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
two_d10: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=2 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
reach_d15: read_slang -DFORMAL -DFV_REACH -DSKF_NO_ASSERT -G Classes=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
reprogram_d18: read_slang -DFORMAL -DSKF_NO_ASSERT -G Classes=1 -G Reprogram=1 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_pool_free.sv skf_pool.sv fv_pool.sv --top fv_pool
prep -top fv_pool
flatten
memory_map
opt -fast
splitcells
opt_clean
tail_okay: chformal -remove fv_pool/f_no_double_handout fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
tail_recover_d14: chformal -remove fv_pool/f_no_double_handout fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
handout_d14: chformal -remove fv_pool/f_tail_over_okay fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
refill_d14: chformal -remove fv_pool/f_no_double_handout fv_pool/f_tail_over_okay fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
full_d14: chformal -remove fv_pool/f_no_double_handout fv_pool/f_tail_over_okay fv_pool/f_refill_inside fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
distinct_d14: chformal -remove fv_pool/f_no_double_handout fv_pool/f_tail_over_okay fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle
ports_d14: chformal -remove fv_pool/f_no_double_handout fv_pool/f_tail_over_okay fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail
reach_d15: chformal -assert -remove
reprogram_d18: chformal -remove fv_pool/f_no_double_handout fv_pool/f_refill_inside fv_pool/f_full_ring fv_pool/f_write_distinct fv_pool/f_head_below_tail fv_pool/f_write_addressed fv_pool/f_read_addressed fv_pool/f_write_stable fv_pool/f_read_stable fv_pool/f_alloc_response fv_pool/f_idle

[files]
../../rtl/skf_pkg.sv
../../rtl/skf_fifo.sv
../../rtl/skf_rr_arb.sv
../../rtl/skf_pool_free.sv
../../rtl/skf_pool.sv
fv_pool.sv
