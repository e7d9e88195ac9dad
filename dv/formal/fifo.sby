[tasks]
depth2
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -DFORMAL -DSKF_NO_ASSERT -G Depth=2 skf_fifo.sv fv_fifo.sv --top fv_fifo
depth3: read_slang -DFORMAL -DSKF_NO_ASSERT -G Depth=3 skf_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../rtl/skf_fifo.sv
fv_fifo.sv
