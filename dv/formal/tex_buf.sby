[tasks]
order_d14
order_reach

[options]
order_d14: mode bmc
order_d14: depth 14
order_reach: mode cover
order_reach: depth 14

[engines]
order_d14: abc bmc3
order_reach: smtbmc boolector

[script]
read_slang -DFORMAL -DSKF_NO_ASSERT -G Slots=2 skf_pkg.sv skf_fifo.sv skf_rr_arb.sv fv_ram_free.sv skf_rd_buf_pt.sv skf_rd_return.sv skf_rd_slot_ctrl.sv skf_tex_buf.sv fv_tex_buf.sv --top fv_tex_buf
prep -top fv_tex_buf
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/skf_pkg.sv
../../rtl/skf_fifo.sv
../../rtl/skf_rr_arb.sv
fv_ram_free.sv
../../rtl/skf_rd_buf_pt.sv
../../rtl/skf_rd_return.sv
../../rtl/skf_rd_slot_ctrl.sv
../../rtl/skf_tex_buf.sv
fv_tex_buf.sv
