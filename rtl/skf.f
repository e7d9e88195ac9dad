rtl/skf_pkg.sv
rtl/skf_fifo.sv
rtl/skf_rr_arb.sv
rtl/skf_ram_1r1w.sv
rtl/skf_crc32.sv
rtl/skf_surf_dec.sv
rtl/skf_regs.sv
rtl/skf_ab_ctrl.sv
rtl/skf_ab_enc.sv
rtl/skf_wr_front_pt.sv
rtl/skf_wr_front.sv
rtl/skf_sig.sv
rtl/skf_sig_decide.sv
rtl/skf_sig_cache.sv
rtl/skf_enc_xform.sv
rtl/skf_enc_pack_width.sv
rtl/skf_enc_pack.sv
rtl/skf_wr_engine_bus.sv
rtl/skf_wr_engine_pool.sv
rtl/skf_wr_engine_issue.sv
rtl/skf_wr_engine.sv
rtl/skf_rd_front.sv
rtl/skf_hdr_cache_tags.sv
rtl/skf_hdr_cache_issue.sv
rtl/skf_hdr_cache.sv
rtl/skf_dec_body.sv
rtl/skf_dec_gather.sv
rtl/skf_dec_unpack.sv
rtl/skf_dec_predict.sv
rtl/skf_dec_pack.sv
rtl/skf_dec.sv
rtl/skf_rd_slot_ctrl.sv
rtl/skf_rd_buf_slot.sv
rtl/skf_rd_buf_pt.sv
rtl/skf_rd_return.sv
rtl/skf_rd_buf.sv
rtl/skf_tex_buf.sv
rtl/skf_pool_free.sv
rtl/skf_pool.sv
rtl/skf_tex_wr_sink.sv
rtl/skf_mst_arb.sv
rtl/skf_top.sv
