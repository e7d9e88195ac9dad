// Skimmia-FBC top level: write path, display and texture read paths, master arbitration and registers.
module skf_top #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    parameter type slv_req_t = skf_pkg::skf_axi_slv_req_t,
    parameter type slv_rsp_t = skf_pkg::skf_axi_slv_rsp_t,
    parameter type mst_req_t = skf_pkg::skf_axi_mst_req_t,
    parameter type mst_rsp_t = skf_pkg::skf_axi_mst_rsp_t,
    parameter type apb_req_t = skf_pkg::skf_apb_req_t,
    parameter type apb_rsp_t = skf_pkg::skf_apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  slv_req_t slv_req_i,
    output slv_rsp_t slv_rsp_o,
    input  slv_req_t tex_req_i,
    output slv_rsp_t tex_rsp_o,
    output mst_req_t mst_req_o,
    input  mst_rsp_t mst_rsp_i,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  import skf_pkg::*;

  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam skf_cfg_t TexCfg = tex_cfg(Cfg);
  localparam int unsigned NumReaders = 2;  // read fronts that send close requests
  localparam int unsigned FrontDisplay = 0;
  localparam int unsigned FrontTexture = 1;

  // REGISTERS
  skf_desc_t [NUM_SURF-1:0] desc;
  logic hold;
  logic close_all;
  logic flush;
  logic [NUM_SURF-1:0] flush_mask;
  skf_qos_t qos;
  logic [7:0] fetch_lead;
  logic [7:0] tex_fetch_lead;
  logic idle;
  skf_count_event_t count_event;
  logic count_event_valid;
  skf_hdr_error_t hdr_error;
  logic hdr_error_valid;
  skf_hdr_error_t tex_hdr_error;
  logic tex_hdr_error_valid;
  logic wr_error;
  logic rd_error;
  logic illegal;
  skf_apb_rsp_t apb_rsp;
  skf_axi_mst_req_t mst_req;

  // UNIT STATUS
  logic wr_front_idle;
  logic wr_front_illegal;
  logic sig_cache_idle;
  logic sig_cache_rd_err;
  logic xform_idle;
  logic pack_idle;
  logic engine_idle;
  logic rd_front_idle;
  logic rd_front_illegal;
  logic hdr_cache_idle;
  logic hdr_cache_rd_err;
  logic dec_idle;
  logic rd_buf_idle;
  logic arb_idle;
  logic arb_rd_err;
  logic engine_wr_err;
  logic pool_idle;
  logic pool_rd_err;
  logic pool_wr_err;
  logic tex_front_idle;
  logic tex_front_illegal;
  logic tex_hdr_cache_idle;
  logic tex_hdr_cache_rd_err;
  logic tex_dec_idle;
  logic tex_buf_idle;
  logic tex_sink_idle;
  logic tex_sink_illegal;

  // WRITE PATH NETS
  skf_axi_slv_b_t slv_b;
  logic [NumAb-1:0] ab_busy;
  skf_key_t [NumAb-1:0] ab_key;
  logic [NumAb-1:0] ab_free;
  skf_ab_event_t ab_alloc;
  logic ab_alloc_valid;
  skf_key_t [NumReaders-1:0] close_req;
  logic [NumReaders-1:0] close_req_valid;
  skf_ab_event_t prefetch_start;
  logic prefetch_start_valid;
  skf_ab_close_t ab_close;
  logic ab_close_valid;
  skf_enc_beat_t enc_beat;
  logic enc_beat_valid;
  logic enc_beat_ready;
  skf_enc_tile_t enc_tile;
  logic enc_tile_valid;
  skf_ab_write_t enc_write;
  logic enc_write_valid;
  skf_enc_result_t enc_result;
  logic enc_result_valid;
  skf_sig_result_t sig_result;
  logic sig_result_valid;
  skf_merge_req_t merge_req;
  logic merge_req_valid;
  logic merge_req_ready;
  skf_commit_req_t commit_req;
  logic commit_req_valid;
  logic commit_req_ready;
  skf_ab_read_t ab_read;
  logic ab_read_valid;
  logic [DATA_W-1:0] ab_read_data;
  logic [AB_IDX_W-1:0] ab_release;
  logic ab_release_valid;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_ce_alloc_t ce_alloc;
  logic ce_alloc_valid;
  logic [NumCommit-1:0] ce_retire;
  skf_key_t war_key;
  logic war_key_valid;
  logic war_busy_front;
  logic war_busy_buf;
  logic war_busy_tex_front;
  logic war_busy_tex_buf;
  skf_hdr_update_t hdr_update;
  logic hdr_update_valid;

  // BODY POOL NETS
  skf_pool_cfg_t pool_cfg;
  skf_pool_load_t pool_load;
  logic pool_load_valid;
  logic pool_hold;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] pool_head;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] pool_tail;
  skf_pool_event_t pool_event;
  skf_pool_log_t pool_log;
  logic pool_log_valid;
  skf_alloc_req_t alloc;
  logic alloc_valid;
  logic alloc_ready;
  skf_alloc_rsp_t alloc_rsp;
  skf_free_req_t free;
  logic free_valid;
  logic free_ready;
  skf_free_write_t free_wr;
  logic free_wr_valid;
  logic free_wr_ready;
  logic [1:0] free_b_resp;
  logic free_b_valid;

  // READ PATH NETS
  skf_piece_t piece;
  logic piece_valid;
  logic piece_ready;
  logic [SLV_ID_W-1:0] burst_done_id;
  logic burst_done_valid;
  logic pt_pop;
  skf_lookup_t lookup;
  logic lookup_valid;
  logic lookup_ready;
  skf_dec_job_t dec_job;
  logic dec_job_valid;
  logic dec_job_ready;
  logic body_pop;
  skf_dec_write_t dec_write;
  logic dec_write_valid;
  skf_axi_slv_r_t slv_r;

  // TEXTURE PATH NETS
  skf_piece_t tex_piece;
  logic tex_piece_valid;
  logic tex_piece_ready;
  logic [SLV_ID_W-1:0] tex_burst_done_id;
  logic tex_burst_done_valid;
  logic tex_pt_pop;
  skf_lookup_t tex_lookup;
  logic tex_lookup_valid;
  logic tex_lookup_ready;
  skf_dec_job_t tex_dec_job;
  logic tex_dec_job_valid;
  logic tex_dec_job_ready;
  logic tex_body_pop;
  skf_dec_write_t tex_dec_write;
  logic tex_dec_write_valid;
  skf_axi_slv_r_t tex_r;
  skf_axi_slv_b_t tex_b;

  // MASTER PORT NETS
  skf_axi_mst_ax_t hdr_ar;
  logic hdr_ar_valid;
  logic hdr_ar_ready;
  skf_axi_mst_ax_t body_ar;
  logic body_ar_valid;
  logic body_ar_ready;
  skf_axi_mst_ax_t prefetch_ar;
  logic prefetch_ar_valid;
  logic prefetch_ar_ready;
  skf_axi_mst_ax_t pt_ar;
  logic pt_ar_valid;
  logic pt_ar_ready;
  skf_axi_mst_r_t hdr_r;
  logic hdr_r_valid;
  skf_body_beat_t body_beat;
  logic body_beat_valid;
  skf_axi_mst_r_t prefetch_r;
  logic prefetch_r_valid;
  skf_axi_mst_r_t pt_r;
  logic pt_r_valid;
  skf_axi_mst_ax_t commit_aw;
  logic commit_aw_valid;
  logic commit_aw_ready;
  skf_axi_w_t commit_w;
  logic commit_w_valid;
  logic commit_w_ready;
  skf_axi_mst_b_t commit_b;
  logic commit_b_valid;
  skf_axi_mst_ax_t pt_aw;
  logic pt_aw_valid;
  logic pt_aw_ready;
  skf_axi_w_t pt_w;
  logic pt_w_valid;
  logic pt_w_ready;
  skf_axi_mst_b_t pt_b;
  logic pt_b_valid;
  logic pt_b_ready;
  skf_axi_mst_ax_t refill_ar;
  logic refill_ar_valid;
  logic refill_ar_ready;
  skf_axi_mst_r_t refill_r;
  logic refill_r_valid;
  skf_axi_mst_ax_t tex_hdr_ar;
  logic tex_hdr_ar_valid;
  logic tex_hdr_ar_ready;
  skf_axi_mst_ax_t tex_body_ar;
  logic tex_body_ar_valid;
  logic tex_body_ar_ready;
  skf_axi_mst_ax_t tex_pt_ar;
  logic tex_pt_ar_valid;
  logic tex_pt_ar_ready;
  skf_axi_mst_r_t tex_hdr_r;
  logic tex_hdr_r_valid;
  skf_body_beat_t tex_body_beat;
  logic tex_body_beat_valid;
  skf_axi_mst_r_t tex_pt_r;
  logic tex_pt_r_valid;

  // STATUS COMBINING
  assign idle = wr_front_idle && sig_cache_idle && xform_idle && pack_idle && engine_idle &&
      rd_front_idle && hdr_cache_idle && dec_idle && rd_buf_idle && arb_idle && pool_idle &&
      tex_front_idle && tex_hdr_cache_idle && tex_dec_idle && tex_buf_idle && tex_sink_idle;
  assign illegal = wr_front_illegal || rd_front_illegal || tex_front_illegal || tex_sink_illegal;
  assign rd_error = sig_cache_rd_err || hdr_cache_rd_err || tex_hdr_cache_rd_err || arb_rd_err ||
      pool_rd_err;
  assign wr_error = engine_wr_err || pool_wr_err;

  // The FRAME load reaches the pool in the cycle after the drain lets go, so the pool is held
  // through that cycle too and issues no refill into a queue that the load drops.
  assign pool_hold = hold || pool_load_valid;

  // PORT MAPPING
  assign slv_rsp_o.b = slv_b;
  assign slv_rsp_o.r = slv_r;
  assign tex_rsp_o.b = tex_b;
  assign tex_rsp_o.r = tex_r;
  assign mst_req_o = mst_req;
  assign apb_rsp_o = apb_rsp;

  skf_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq_o),
      .desc_o             (desc),
      .hold_o             (hold),
      .close_all_o        (close_all),
      .flush_o            (flush),
      .flush_mask_o       (flush_mask),
      .qos_o              (qos),
      .fetch_lead_o       (fetch_lead),
      .tex_fetch_lead_o   (tex_fetch_lead),
      .idle_i             (idle),
      .count_i            (count_event),
      .count_valid_i      (count_event_valid),
      .hdr_err_i          (hdr_error),
      .hdr_err_valid_i    (hdr_error_valid),
      .tex_hdr_err_i      (tex_hdr_error),
      .tex_hdr_err_valid_i(tex_hdr_error_valid),
      .wr_err_i           (wr_error),
      .rd_err_i           (rd_error),
      .illegal_i          (illegal),
      .pool_cfg_o         (pool_cfg),
      .pool_load_o        (pool_load),
      .pool_load_valid_o  (pool_load_valid),
      .pool_head_i        (pool_head),
      .pool_tail_i        (pool_tail),
      .pool_event_i       (pool_event),
      .pool_log_i         (pool_log),
      .pool_log_valid_i   (pool_log_valid)
  );

  // WRITE PATH
  skf_wr_front #(
      .Cfg(Cfg)
  ) u_wr_front (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .aw_i                  (slv_req_i.aw),
      .aw_valid_i            (slv_req_i.aw_valid),
      .aw_ready_o            (slv_rsp_o.aw_ready),
      .w_i                   (slv_req_i.w),
      .w_valid_i             (slv_req_i.w_valid),
      .w_ready_o             (slv_rsp_o.w_ready),
      .b_o                   (slv_b),
      .b_valid_o             (slv_rsp_o.b_valid),
      .b_ready_i             (slv_req_i.b_ready),
      .desc_i                (desc),
      .hold_i                (hold),
      .close_all_i           (close_all),
      .illegal_o             (wr_front_illegal),
      .idle_o                (wr_front_idle),
      .pt_aw_o               (pt_aw),
      .pt_aw_valid_o         (pt_aw_valid),
      .pt_aw_ready_i         (pt_aw_ready),
      .pt_w_o                (pt_w),
      .pt_w_valid_o          (pt_w_valid),
      .pt_w_ready_i          (pt_w_ready),
      .pt_b_i                (pt_b),
      .pt_b_valid_i          (pt_b_valid),
      .pt_b_ready_o          (pt_b_ready),
      .ab_busy_o             (ab_busy),
      .ab_key_o              (ab_key),
      .ab_free_o             (ab_free),
      .ab_alloc_o            (ab_alloc),
      .ab_alloc_valid_o      (ab_alloc_valid),
      .close_req_i           (close_req),
      .close_req_valid_i     (close_req_valid),
      .ce_valid_i            (ce_valid),
      .ce_key_i              (ce_key),
      .prefetch_start_o      (prefetch_start),
      .prefetch_start_valid_o(prefetch_start_valid),
      .ab_close_o            (ab_close),
      .ab_close_valid_o      (ab_close_valid),
      .enc_beat_o            (enc_beat),
      .enc_beat_valid_o      (enc_beat_valid),
      .enc_beat_ready_i      (enc_beat_ready),
      .enc_write_i           (enc_write),
      .enc_write_valid_i     (enc_write_valid),
      .dec_write_i           (dec_write),
      .dec_write_valid_i     (dec_write_valid),
      .ab_read_i             (ab_read),
      .ab_read_valid_i       (ab_read_valid),
      .ab_read_data_o        (ab_read_data),
      .ab_release_i          (ab_release),
      .ab_release_valid_i    (ab_release_valid)
  );

  skf_sig #(
      .Cfg(Cfg)
  ) u_sig (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_i        (enc_beat),
      .beat_valid_i  (enc_beat_valid && enc_beat_ready),
      .result_o      (sig_result),
      .result_valid_o(sig_result_valid)
  );

  skf_enc_xform #(
      .Cfg(Cfg)
  ) u_enc_xform (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_i      (enc_beat),
      .beat_valid_i(enc_beat_valid),
      .beat_ready_o(enc_beat_ready),
      .tile_o      (enc_tile),
      .tile_valid_o(enc_tile_valid),
      .idle_o      (xform_idle)
  );

  skf_enc_pack #(
      .Cfg(Cfg)
  ) u_enc_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_i          (enc_tile),
      .tile_valid_i    (enc_tile_valid),
      .ab_write_o      (enc_write),
      .ab_write_valid_o(enc_write_valid),
      .result_o        (enc_result),
      .result_valid_o  (enc_result_valid),
      .idle_o          (pack_idle)
  );

  skf_sig_cache #(
      .Cfg(Cfg)
  ) u_sig_cache (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .desc_i                (desc),
      .rd_err_o              (sig_cache_rd_err),
      .idle_o                (sig_cache_idle),
      .prefetch_start_i      (prefetch_start),
      .prefetch_start_valid_i(prefetch_start_valid),
      .ab_close_i            (ab_close),
      .ab_close_valid_i      (ab_close_valid),
      .ar_o                  (prefetch_ar),
      .ar_valid_o            (prefetch_ar_valid),
      .ar_ready_i            (prefetch_ar_ready),
      .r_i                   (prefetch_r),
      .r_valid_i             (prefetch_r_valid),
      .sig_result_i          (sig_result),
      .sig_result_valid_i    (sig_result_valid),
      .enc_result_i          (enc_result),
      .enc_result_valid_i    (enc_result_valid),
      .merge_req_o           (merge_req),
      .merge_req_valid_o     (merge_req_valid),
      .merge_req_ready_i     (merge_req_ready),
      .commit_req_o          (commit_req),
      .commit_req_valid_o    (commit_req_valid),
      .commit_req_ready_i    (commit_req_ready),
      .pool_cfg_i            (pool_cfg),
      .alloc_o               (alloc),
      .alloc_valid_o         (alloc_valid),
      .alloc_ready_i         (alloc_ready),
      .alloc_rsp_i           (alloc_rsp)
  );

  skf_wr_engine #(
      .Cfg(Cfg)
  ) u_wr_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_req_i      (commit_req),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .ab_read_o         (ab_read),
      .ab_read_valid_o   (ab_read_valid),
      .ab_read_data_i    (ab_read_data),
      .ab_release_o      (ab_release),
      .ab_release_valid_o(ab_release_valid),
      .ce_valid_o        (ce_valid),
      .ce_key_o          (ce_key),
      .ce_alloc_o        (ce_alloc),
      .ce_alloc_valid_o  (ce_alloc_valid),
      .ce_retire_o       (ce_retire),
      .war_key_o         (war_key),
      .war_key_valid_o   (war_key_valid),
      .war_busy_i        (war_busy_front || war_busy_buf || war_busy_tex_front || war_busy_tex_buf),
      .aw_o              (commit_aw),
      .aw_valid_o        (commit_aw_valid),
      .aw_ready_i        (commit_aw_ready),
      .w_o               (commit_w),
      .w_valid_o         (commit_w_valid),
      .w_ready_i         (commit_w_ready),
      .b_i               (commit_b),
      .b_valid_i         (commit_b_valid),
      .hdr_update_o      (hdr_update),
      .hdr_update_valid_o(hdr_update_valid),
      .count_o           (count_event),
      .count_valid_o     (count_event_valid),
      .wr_err_o          (engine_wr_err),
      .idle_o            (engine_idle),
      .free_o            (free),
      .free_valid_o      (free_valid),
      .free_ready_i      (free_ready),
      .free_wr_i         (free_wr),
      .free_wr_valid_i   (free_wr_valid),
      .free_wr_ready_o   (free_wr_ready),
      .free_b_resp_o     (free_b_resp),
      .free_b_valid_o    (free_b_valid),
      .pool_log_o        (pool_log),
      .pool_log_valid_o  (pool_log_valid)
  );

  // BODY POOL
  skf_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (pool_cfg),
      .load_i           (pool_load),
      .load_valid_i     (pool_load_valid),
      .hold_i           (pool_hold),
      .head_o           (pool_head),
      .tail_o           (pool_tail),
      .event_o          (pool_event),
      .rd_err_o         (pool_rd_err),
      .wr_err_o         (pool_wr_err),
      .idle_o           (pool_idle),
      .alloc_i          (alloc),
      .alloc_valid_i    (alloc_valid),
      .alloc_ready_o    (alloc_ready),
      .alloc_rsp_o      (alloc_rsp),
      .free_i           (free),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_wr_o        (free_wr),
      .free_wr_valid_o  (free_wr_valid),
      .free_wr_ready_i  (free_wr_ready),
      .free_b_resp_i    (free_b_resp),
      .free_b_valid_i   (free_b_valid),
      .refill_ar_o      (refill_ar),
      .refill_ar_valid_o(refill_ar_valid),
      .refill_ar_ready_i(refill_ar_ready),
      .refill_r_i       (refill_r),
      .refill_r_valid_i (refill_r_valid)
  );

  // READ PATH
  skf_rd_front #(
      .Cfg(Cfg)
  ) u_rd_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ar_i              (slv_req_i.ar),
      .ar_valid_i        (slv_req_i.ar_valid),
      .ar_ready_o        (slv_rsp_o.ar_ready),
      .desc_i            (desc),
      .hold_i            (hold),
      .illegal_o         (rd_front_illegal),
      .idle_o            (rd_front_idle),
      .piece_o           (piece),
      .piece_valid_o     (piece_valid),
      .piece_ready_i     (piece_ready),
      .burst_done_id_i   (burst_done_id),
      .burst_done_valid_i(burst_done_valid),
      .pt_ar_o           (pt_ar),
      .pt_ar_valid_o     (pt_ar_valid),
      .pt_ar_ready_i     (pt_ar_ready),
      .pt_pop_i          (pt_pop),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_free_i         (ab_free),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .ce_alloc_i        (ce_alloc),
      .ce_alloc_valid_i  (ce_alloc_valid),
      .ce_retire_i       (ce_retire),
      .close_req_o       (close_req[FrontDisplay]),
      .close_req_valid_o (close_req_valid[FrontDisplay]),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy_front)
  );

  skf_hdr_cache #(
      .Cfg(Cfg)
  ) u_hdr_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc),
      .fetch_lead_i      (fetch_lead),
      .flush_i           (flush),
      .flush_mask_i      (flush_mask),
      .hdr_err_o         (hdr_error),
      .hdr_err_valid_o   (hdr_error_valid),
      .rd_err_o          (hdr_cache_rd_err),
      .idle_o            (hdr_cache_idle),
      .lookup_i          (lookup),
      .lookup_valid_i    (lookup_valid),
      .lookup_ready_o    (lookup_ready),
      .merge_req_i       (merge_req),
      .merge_req_valid_i (merge_req_valid),
      .merge_req_ready_o (merge_req_ready),
      .hdr_ar_o          (hdr_ar),
      .hdr_ar_valid_o    (hdr_ar_valid),
      .hdr_ar_ready_i    (hdr_ar_ready),
      .hdr_r_i           (hdr_r),
      .hdr_r_valid_i     (hdr_r_valid),
      .body_ar_o         (body_ar),
      .body_ar_valid_o   (body_ar_valid),
      .body_ar_ready_i   (body_ar_ready),
      .job_o             (dec_job),
      .job_valid_o       (dec_job_valid),
      .job_ready_i       (dec_job_ready),
      .body_pop_i        (body_pop),
      .dec_beat_i        (dec_write_valid),
      .hdr_update_i      (hdr_update),
      .hdr_update_valid_i(hdr_update_valid),
      .pool_cfg_i        (pool_cfg)
  );

  skf_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (dec_job),
      .job_valid_i  (dec_job_valid),
      .job_ready_o  (dec_job_ready),
      .body_i       (body_beat),
      .body_valid_i (body_beat_valid),
      .body_pop_o   (body_pop),
      .write_o      (dec_write),
      .write_valid_o(dec_write_valid),
      .idle_o       (dec_idle)
  );

  skf_rd_buf #(
      .Cfg(Cfg)
  ) u_rd_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .flush_mask_i      (flush_mask),
      .idle_o            (rd_buf_idle),
      .piece_i           (piece),
      .piece_valid_i     (piece_valid),
      .piece_ready_o     (piece_ready),
      .burst_done_id_o   (burst_done_id),
      .burst_done_valid_o(burst_done_valid),
      .lookup_o          (lookup),
      .lookup_valid_o    (lookup_valid),
      .lookup_ready_i    (lookup_ready),
      .dec_write_i       (dec_write),
      .dec_write_valid_i (dec_write_valid),
      .pt_r_i            (pt_r),
      .pt_r_valid_i      (pt_r_valid),
      .pt_pop_o          (pt_pop),
      .r_o               (slv_r),
      .r_valid_o         (slv_rsp_o.r_valid),
      .r_ready_i         (slv_req_i.r_ready),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_alloc_i        (ab_alloc),
      .ab_alloc_valid_i  (ab_alloc_valid),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy_buf)
  );

  // TEXTURE READ PATH
  skf_rd_front #(
      .Cfg    (TexCfg),
      .Texture(1'b1)
  ) u_tex_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ar_i              (tex_req_i.ar),
      .ar_valid_i        (tex_req_i.ar_valid),
      .ar_ready_o        (tex_rsp_o.ar_ready),
      .desc_i            (desc),
      .hold_i            (hold),
      .illegal_o         (tex_front_illegal),
      .idle_o            (tex_front_idle),
      .piece_o           (tex_piece),
      .piece_valid_o     (tex_piece_valid),
      .piece_ready_i     (tex_piece_ready),
      .burst_done_id_i   (tex_burst_done_id),
      .burst_done_valid_i(tex_burst_done_valid),
      .pt_ar_o           (tex_pt_ar),
      .pt_ar_valid_o     (tex_pt_ar_valid),
      .pt_ar_ready_i     (tex_pt_ar_ready),
      .pt_pop_i          (tex_pt_pop),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_free_i         (ab_free),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .ce_alloc_i        (ce_alloc),
      .ce_alloc_valid_i  (ce_alloc_valid),
      .ce_retire_i       (ce_retire),
      .close_req_o       (close_req[FrontTexture]),
      .close_req_valid_o (close_req_valid[FrontTexture]),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy_tex_front)
  );

  // The texture cache takes no merges, and every header update of the write path reaches it.
  skf_hdr_cache #(
      .Cfg    (TexCfg),
      .Texture(1'b1)
  ) u_tex_hdr_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc),
      .fetch_lead_i      (tex_fetch_lead),
      .flush_i           (flush),
      .flush_mask_i      (flush_mask),
      .hdr_err_o         (tex_hdr_error),
      .hdr_err_valid_o   (tex_hdr_error_valid),
      .rd_err_o          (tex_hdr_cache_rd_err),
      .idle_o            (tex_hdr_cache_idle),
      .lookup_i          (tex_lookup),
      .lookup_valid_i    (tex_lookup_valid),
      .lookup_ready_o    (tex_lookup_ready),
      .merge_req_i       ('0),
      .merge_req_valid_i (1'b0),
      .merge_req_ready_o (),
      .hdr_ar_o          (tex_hdr_ar),
      .hdr_ar_valid_o    (tex_hdr_ar_valid),
      .hdr_ar_ready_i    (tex_hdr_ar_ready),
      .hdr_r_i           (tex_hdr_r),
      .hdr_r_valid_i     (tex_hdr_r_valid),
      .body_ar_o         (tex_body_ar),
      .body_ar_valid_o   (tex_body_ar_valid),
      .body_ar_ready_i   (tex_body_ar_ready),
      .job_o             (tex_dec_job),
      .job_valid_o       (tex_dec_job_valid),
      .job_ready_i       (tex_dec_job_ready),
      .body_pop_i        (tex_body_pop),
      .dec_beat_i        (tex_dec_write_valid),
      .hdr_update_i      (hdr_update),
      .hdr_update_valid_i(hdr_update_valid),
      .pool_cfg_i        (pool_cfg)
  );

  skf_dec #(
      .Cfg(TexCfg)
  ) u_tex_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (tex_dec_job),
      .job_valid_i  (tex_dec_job_valid),
      .job_ready_o  (tex_dec_job_ready),
      .body_i       (tex_body_beat),
      .body_valid_i (tex_body_beat_valid),
      .body_pop_o   (tex_body_pop),
      .write_o      (tex_dec_write),
      .write_valid_o(tex_dec_write_valid),
      .idle_o       (tex_dec_idle)
  );

  skf_tex_buf #(
      .Cfg(TexCfg)
  ) u_tex_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .flush_mask_i      (flush_mask),
      .idle_o            (tex_buf_idle),
      .piece_i           (tex_piece),
      .piece_valid_i     (tex_piece_valid),
      .piece_ready_o     (tex_piece_ready),
      .burst_done_id_o   (tex_burst_done_id),
      .burst_done_valid_o(tex_burst_done_valid),
      .lookup_o          (tex_lookup),
      .lookup_valid_o    (tex_lookup_valid),
      .lookup_ready_i    (tex_lookup_ready),
      .dec_write_i       (tex_dec_write),
      .dec_write_valid_i (tex_dec_write_valid),
      .pt_r_i            (tex_pt_r),
      .pt_r_valid_i      (tex_pt_r_valid),
      .pt_pop_o          (tex_pt_pop),
      .r_o               (tex_r),
      .r_valid_o         (tex_rsp_o.r_valid),
      .r_ready_i         (tex_req_i.r_ready),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_alloc_i        (ab_alloc),
      .ab_alloc_valid_i  (ab_alloc_valid),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy_tex_buf)
  );

  skf_tex_wr_sink u_tex_wr_sink (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hold_i    (hold),
      .illegal_o (tex_sink_illegal),
      .idle_o    (tex_sink_idle),
      .aw_i      (tex_req_i.aw),
      .aw_valid_i(tex_req_i.aw_valid),
      .aw_ready_o(tex_rsp_o.aw_ready),
      .w_i       (tex_req_i.w),
      .w_valid_i (tex_req_i.w_valid),
      .w_ready_o (tex_rsp_o.w_ready),
      .b_o       (tex_b),
      .b_valid_o (tex_rsp_o.b_valid),
      .b_ready_i (tex_req_i.b_ready)
  );

  // MASTER PORT
  skf_mst_arb #(
      .Cfg(Cfg)
  ) u_mst_arb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .qos_i              (qos),
      .rd_err_o           (arb_rd_err),
      .idle_o             (arb_idle),
      .mst_req_o          (mst_req),
      .mst_rsp_i          (mst_rsp_i),
      .hdr_ar_i           (hdr_ar),
      .hdr_ar_valid_i     (hdr_ar_valid),
      .hdr_ar_ready_o     (hdr_ar_ready),
      .body_ar_i          (body_ar),
      .body_ar_valid_i    (body_ar_valid),
      .body_ar_ready_o    (body_ar_ready),
      .prefetch_ar_i      (prefetch_ar),
      .prefetch_ar_valid_i(prefetch_ar_valid),
      .prefetch_ar_ready_o(prefetch_ar_ready),
      .pt_ar_i            (pt_ar),
      .pt_ar_valid_i      (pt_ar_valid),
      .pt_ar_ready_o      (pt_ar_ready),
      .refill_ar_i        (refill_ar),
      .refill_ar_valid_i  (refill_ar_valid),
      .refill_ar_ready_o  (refill_ar_ready),
      .tex_hdr_ar_i       (tex_hdr_ar),
      .tex_hdr_ar_valid_i (tex_hdr_ar_valid),
      .tex_hdr_ar_ready_o (tex_hdr_ar_ready),
      .tex_body_ar_i      (tex_body_ar),
      .tex_body_ar_valid_i(tex_body_ar_valid),
      .tex_body_ar_ready_o(tex_body_ar_ready),
      .tex_pt_ar_i        (tex_pt_ar),
      .tex_pt_ar_valid_i  (tex_pt_ar_valid),
      .tex_pt_ar_ready_o  (tex_pt_ar_ready),
      .hdr_r_o            (hdr_r),
      .hdr_r_valid_o      (hdr_r_valid),
      .body_o             (body_beat),
      .body_valid_o       (body_beat_valid),
      .prefetch_r_o       (prefetch_r),
      .prefetch_r_valid_o (prefetch_r_valid),
      .pt_r_o             (pt_r),
      .pt_r_valid_o       (pt_r_valid),
      .refill_r_o         (refill_r),
      .refill_r_valid_o   (refill_r_valid),
      .tex_hdr_r_o        (tex_hdr_r),
      .tex_hdr_r_valid_o  (tex_hdr_r_valid),
      .tex_body_o         (tex_body_beat),
      .tex_body_valid_o   (tex_body_beat_valid),
      .tex_pt_r_o         (tex_pt_r),
      .tex_pt_r_valid_o   (tex_pt_r_valid),
      .commit_aw_i        (commit_aw),
      .commit_aw_valid_i  (commit_aw_valid),
      .commit_aw_ready_o  (commit_aw_ready),
      .commit_w_i         (commit_w),
      .commit_w_valid_i   (commit_w_valid),
      .commit_w_ready_o   (commit_w_ready),
      .pt_aw_i            (pt_aw),
      .pt_aw_valid_i      (pt_aw_valid),
      .pt_aw_ready_o      (pt_aw_ready),
      .pt_w_i             (pt_w),
      .pt_w_valid_i       (pt_w_valid),
      .pt_w_ready_o       (pt_w_ready),
      .commit_b_o         (commit_b),
      .commit_b_valid_o   (commit_b_valid),
      .pt_b_o             (pt_b),
      .pt_b_valid_o       (pt_b_valid),
      .pt_b_ready_i       (pt_b_ready)
  );

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_cfg_bounds :
  assert property (@(posedge clk_i) (NumAb <= (1 << AB_IDX_W)) &&
                   (NumCommit <= (1 << CE_IDX_W)) &&
                   (cfg_field(
      Cfg, CfgNumSlot
  ) <= (1 << SLOT_IDX_W)) && (cfg_field(
      Cfg, CfgNumMshr
  ) <= (1 << MSHR_IDX_W)));
  a_tex_cfg_bounds :
  assert property (@(posedge clk_i) (cfg_field(
      TexCfg, CfgNumSlot
  ) <= (1 << SLOT_IDX_W)) && (cfg_field(
      TexCfg, CfgNumMshr
  ) <= (1 << MSHR_IDX_W)) && (cfg_field(
      TexCfg, CfgNumMshr
  ) <= 16 - int'(TEX_HDR_INDEX_BASE)));
  a_irq_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(irq_o));
`endif

endmodule
