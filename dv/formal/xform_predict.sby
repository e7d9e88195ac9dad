[tasks]
r8
rgb10a2

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
r8: read_slang -DFORMAL -DSKF_NO_ASSERT -G FormatCode=0 skf_pkg.sv skf_enc_xform.sv skf_dec_predict.sv fv_xform_predict.sv --top fv_xform_predict
rgb10a2: read_slang -DFORMAL -DSKF_NO_ASSERT -G FormatCode=4 skf_pkg.sv skf_enc_xform.sv skf_dec_predict.sv fv_xform_predict.sv --top fv_xform_predict
prep -top fv_xform_predict
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/skf_pkg.sv
../../rtl/skf_enc_xform.sv
../../rtl/skf_dec_predict.sv
fv_xform_predict.sv
