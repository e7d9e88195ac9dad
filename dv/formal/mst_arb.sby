[tasks]
routing_d10
routing_reach

[options]
routing_d10: mode bmc
routing_d10: depth 10
routing_reach: mode cover
routing_reach: depth 10

[engines]
routing_d10: abc bmc3
routing_reach: smtbmc boolector

[script]
read_slang -DFORMAL -DSKF_NO_ASSERT skf_pkg.sv skf_fifo.sv skf_rr_arb.sv skf_mst_arb.sv fv_mst_arb.sv --top fv_mst_arb
prep -top fv_mst_arb
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/skf_pkg.sv
../../rtl/skf_fifo.sv
../../rtl/skf_rr_arb.sv
../../rtl/skf_mst_arb.sv
fv_mst_arb.sv
