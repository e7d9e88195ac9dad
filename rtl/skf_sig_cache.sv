// Old signature and header prefetch, elimination and header completion for the assembly buffers.
module skf_sig_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    output logic                                             rd_err_o,
    output logic                                             idle_o,
    // buffer events
    input  skf_pkg::skf_ab_event_t                           prefetch_start_i,
    input  logic                                             prefetch_start_valid_i,
    input  skf_pkg::skf_ab_close_t                           ab_close_i,
    input  logic                                             ab_close_valid_i,
    // prefetch reads on the master (class WRP)
    output skf_pkg::skf_axi_mst_ax_t                         ar_o,
    output logic                                             ar_valid_o,
    input  logic                                             ar_ready_i,
    input  skf_pkg::skf_axi_mst_r_t                          r_i,
    input  logic                                             r_valid_i,
    // encode results
    input  skf_pkg::skf_sig_result_t                         sig_result_i,
    input  logic                                             sig_result_valid_i,
    input  skf_pkg::skf_enc_result_t                         enc_result_i,
    input  logic                                             enc_result_valid_i,
    // merge of partial buffers
    output skf_pkg::skf_merge_req_t                          merge_req_o,
    output logic                                             merge_req_valid_o,
    input  logic                                             merge_req_ready_i,
    // commit
    output skf_pkg::skf_commit_req_t                         commit_req_o,
    output logic                                             commit_req_valid_o,
    input  logic                                             commit_req_ready_i
);

  import skf_pkg::*;

  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned ArReqs = 2 * NumAb;
  localparam int unsigned ArIndexW = $clog2(ArReqs);
  localparam int unsigned OrderCountW = $clog2(NumAb + 1);
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);
  localparam int unsigned SigBytes = SIG_BEATS * BEAT_BYTES;

  typedef logic [AB_IDX_W-1:0] ab_index_t;

  // Descriptor view captured at prefetch start
  typedef struct packed {
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic elim_en;
    logic [EPOCH_W-1:0] epoch;
    logic [PAGE_W-1:0] body_page;
    logic [ADDR_W-1:0] hdr_address;
    logic [ADDR_W-1:0] sig_address;
    logic [1:0][ADDR_W-1:0] body_address;  // per body half
  } slot_info_t;

  function automatic logic [NumAb-1:0] ab_onehot(ab_index_t ab);
    return NumAb'(1) << ab;
  endfunction

  // SLOT CONTROL
  logic [NumAb-1:0] active_q;
  logic [NumAb-1:0] sig_ar_pend_q;
  logic [NumAb-1:0] hdr_ar_pend_q;
  logic [NumAb-1:0] sig_beat_q;  // next old signature beat
  logic [NumAb-1:0] sig_done_q;
  logic [NumAb-1:0] hdr_done_q;
  logic [NumAb-1:0] hdr_retry_q;  // first header read failed, retry issued or pending
  logic [NumAb-1:0] prefetch_err_q;
  logic [NumAb-1:0] hdr_err_q;
  logic [NumAb-1:0] closed_q;
  logic [NumAb-1:0] partial_q;
  logic [NumAb-1:0] merge_pend_q;
  logic [NumAb-1:0] sig_result_q;
  logic [NumAb-1:0] enc_result_q;

  // SLOT DATA
  slot_info_t [NumAb-1:0] info_q;
  logic [NumAb-1:0][DATA_W-1:0] old_sig_low_q;
  logic [NumAb-1:0][DATA_W-1:0] old_sig_high_q;
  logic [NumAb-1:0][CRC_W-1:0] old_crc_q;  // running CRC after beat 0, digest after beat 1
  skf_hdr_t [NumAb-1:0] old_hdr_q;
  logic [NumAb-1:0] hdr_corrupt_q;  // check code or mode bad: live half unknown
  logic [NumAb-1:0] hdr_match_q;  // good, sig_valid, SB format, epoch and body_page current
  logic [NumAb-1:0][SIG_BEATS-1:0][DATA_W-1:0] new_crc_q;
  skf_enc_result_t [NumAb-1:0] enc_q;

  // EVENT DECODE
  logic [NumAb-1:0] start_hit;
  logic [NumAb-1:0] start_fill;  // slot info written, addresses usable next cycle
  logic [NumAb-1:0] close_hit;
  logic [NumAb-1:0] r_sig_hit;
  logic [NumAb-1:0] r_hdr_hit;
  logic [NumAb-1:0] r_hdr_retry;
  logic [NumAb-1:0] r_hdr_final;
  logic [NumAb-1:0] r_hdr_fail;
  logic [NumAb-1:0] sig_result_hit;
  logic [NumAb-1:0] enc_result_hit;
  logic [NumAb-1:0] ar_sig_clear;
  logic [NumAb-1:0] ar_hdr_clear;
  logic [NumAb-1:0] merge_clear;
  logic [NumAb-1:0] commit_hit;

  // PREFETCH ISSUE
  logic [ArReqs-1:0] ar_req;
  logic ar_grant_valid;
  logic ar_load;
  logic ar_pick_hdr;
  logic [ArIndexW-1:0] ar_grant_index;
  ab_index_t ar_pick_ab;
  logic ar_valid_q;
  skf_axi_mst_ax_t ar_q;

  // PREFETCH RETURN
  logic r_kind_hdr;
  ab_index_t r_ab;
  logic r_err;
  logic [CRC_W-1:0] r_crc_seed;
  logic [CRC_W-1:0] r_crc_next;
  skf_hdr_t r_hdr;
  logic [15:0] r_check;
  logic [LEN_W:0] r_tile_bytes;
  logic [NUM_TILES-1:0][LEN_W-1:0] r_lens;
  logic r_len_fault;
  logic r_faulty;
  logic r_corrupt;
  logic r_match;
  logic rd_err_q;

  // CAPTURE
  skf_desc_t start_desc;
  logic capture_valid_q;
  ab_index_t capture_ab_q;
  skf_key_t capture_key_q;
  skf_sb_fmt_t capture_sb_fmt_q;
  skf_desc_t capture_desc_q;
  slot_info_t capture_info;

  // MERGE
  logic [NumAb-1:0] merge_ready_slots;
  logic merge_grant_valid;
  logic merge_load;
  ab_index_t merge_pick;
  logic merge_valid_q;
  ab_index_t merge_ab_q;

  // DECISION PIPELINE
  logic order_push_ready;
  ab_index_t order_head;
  logic order_valid;
  logic [OrderCountW-1:0] order_count;
  logic head_ready;
  logic issue;
  logic decision_free;
  logic decision_advance;
  logic commit_free;
  logic [CRC_W-1:0] new_digest_raw;
  logic crc_equal;
  logic digest_equal;
  logic head_eliminate;
  logic head_half;
  logic decision_valid_q;
  ab_index_t decision_ab_q;
  logic decision_eliminate_q;
  logic decision_half_q;
  logic [CRC_W-1:0] decision_digest_q;
  skf_hdr_t new_fields;
  logic [15:0] new_check;
  logic commit_valid_q;
  ab_index_t commit_ab_q;
  logic commit_eliminate_q;
  skf_hdr_t commit_hdr_q;
  logic commit_done;

  // EVENT DECODE
  assign r_kind_hdr = r_i.id[AB_IDX_W];
  assign r_ab = r_i.id[AB_IDX_W-1:0];
  assign r_err = r_i.resp[1];
  assign commit_done = commit_valid_q && commit_req_ready_i;

  assign start_hit = prefetch_start_valid_i ? ab_onehot(prefetch_start_i.ab) : '0;
  assign start_fill = capture_valid_q ? ab_onehot(capture_ab_q) : '0;
  assign close_hit = ab_close_valid_i ? ab_onehot(ab_close_i.ab) : '0;
  assign r_sig_hit = (r_valid_i && !r_kind_hdr) ? ab_onehot(r_ab) : '0;
  assign r_hdr_hit = (r_valid_i && r_kind_hdr) ? ab_onehot(r_ab) : '0;
  assign r_hdr_retry = r_err ? (r_hdr_hit & ~hdr_retry_q) : '0;
  assign r_hdr_final = r_hdr_hit & ~r_hdr_retry;
  assign r_hdr_fail = r_err ? r_hdr_final : '0;
  assign sig_result_hit = sig_result_valid_i ? ab_onehot(sig_result_i.ab) : '0;
  assign enc_result_hit = enc_result_valid_i ? ab_onehot(enc_result_i.ab) : '0;
  assign ar_sig_clear = (ar_load && !ar_pick_hdr) ? ab_onehot(ar_pick_ab) : '0;
  assign ar_hdr_clear = (ar_load && ar_pick_hdr) ? ab_onehot(ar_pick_ab) : '0;
  assign merge_clear = merge_load ? ab_onehot(merge_pick) : '0;
  assign commit_hit = commit_done ? ab_onehot(commit_ab_q) : '0;

  // SLOT CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= '0;
      sig_ar_pend_q  <= '0;
      hdr_ar_pend_q  <= '0;
      sig_beat_q     <= '0;
      sig_done_q     <= '0;
      hdr_done_q     <= '0;
      hdr_retry_q    <= '0;
      prefetch_err_q <= '0;
      hdr_err_q      <= '0;
      closed_q       <= '0;
      partial_q      <= '0;
      merge_pend_q   <= '0;
      sig_result_q   <= '0;
      enc_result_q   <= '0;
    end else begin
      active_q <= (active_q | start_hit) & ~commit_hit;
      sig_ar_pend_q <= (sig_ar_pend_q | start_fill) & ~ar_sig_clear;
      hdr_ar_pend_q <= (hdr_ar_pend_q | start_fill | r_hdr_retry) & ~ar_hdr_clear;
      sig_beat_q <= (sig_beat_q & ~start_hit) ^ r_sig_hit;
      sig_done_q <= (sig_done_q & ~start_hit) | (r_i.last ? r_sig_hit : '0);
      hdr_done_q <= (hdr_done_q & ~start_hit) | r_hdr_final;
      hdr_retry_q <= (hdr_retry_q & ~start_hit) | r_hdr_retry;
      prefetch_err_q <= (prefetch_err_q & ~start_hit) | (r_err ? r_sig_hit : '0) | r_hdr_fail;
      hdr_err_q <= (hdr_err_q & ~start_hit) | r_hdr_fail;
      closed_q <= (closed_q & ~start_hit) | close_hit;
      partial_q <= (partial_q & ~start_hit) | (ab_close_i.partial ? close_hit : '0);
      merge_pend_q  <= ((merge_pend_q & ~start_hit) | (ab_close_i.partial ? close_hit : '0)) &
          ~merge_clear;
      sig_result_q <= (sig_result_q & ~start_hit) | sig_result_hit;
      enc_result_q <= (enc_result_q & ~start_hit) | enc_result_hit;
    end
  end

  // CAPTURE
  // Addresses are taken from the active descriptor once, because it cannot change while a buffer
  // of the surface is in use. The descriptor is registered first and the addresses are summed a
  // cycle later, so the slot's prefetch reads are requested one cycle after the start.
  assign start_desc = desc_i[prefetch_start_i.key.surf];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_ab_q    <= '0;
    end else begin
      capture_valid_q <= prefetch_start_valid_i;
      if (prefetch_start_valid_i) capture_ab_q <= prefetch_start_i.ab;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_start_valid_i) begin
      capture_key_q    <= prefetch_start_i.key;
      capture_sb_fmt_q <= prefetch_start_i.sb_fmt;
      capture_desc_q   <= start_desc;
    end
  end

  always_comb begin
    capture_info = '0;
    capture_info.key = capture_key_q;
    capture_info.sb_fmt = capture_sb_fmt_q;
    capture_info.elim_en = capture_desc_q.elim_en;
    capture_info.epoch = capture_desc_q.epoch;
    // The header of a UV SB keeps the UV body page, which moves with the plane offset.
    capture_info.body_page =
        capture_sb_fmt_q.plane ? capture_desc_q.uv_body_page : capture_desc_q.body_page;
    capture_info.hdr_address = skf_pkg::hdr_addr(capture_desc_q, capture_key_q.sb);
    capture_info.sig_address = skf_pkg::sig_addr(capture_desc_q, capture_key_q.sb);
    capture_info.body_address[0] =
        skf_pkg::body_addr(capture_desc_q, capture_sb_fmt_q, capture_key_q.sb, 2'd0);
    capture_info.body_address[1] =
        skf_pkg::body_addr(capture_desc_q, capture_sb_fmt_q, capture_key_q.sb, 2'd1);
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      info_q[capture_ab_q] <= capture_info;
    end
  end

  // PREFETCH ISSUE
  // A failed header read asks once more through the same request bit, so its retry goes out
  // with the same ID and address and takes no other slot state.
  assign ar_req  = {hdr_ar_pend_q, sig_ar_pend_q};
  assign ar_load = ar_grant_valid && (!ar_valid_q || ar_ready_i);

  skf_rr_arb #(
      .NumReq(ArReqs)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .accept_i     (ar_load),
      .grant_o      (),
      .grant_index_o(ar_grant_index),
      .valid_o      (ar_grant_valid)
  );

  // Requests 0 to NumAb-1 are signature reads, the next NumAb header reads.
  assign ar_pick_hdr = (ar_grant_index >= ArIndexW'(NumAb));
  assign ar_pick_ab = ab_index_t'(ar_pick_hdr ? ar_grant_index - ArIndexW'(NumAb) : ar_grant_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q.id <= mst_id(
          ID_WRP, ID_INDEX_W'({ar_pick_hdr ? PREFETCH_HDR : PREFETCH_SIG, ar_pick_ab})
      );
      ar_q.addr <= ar_pick_hdr ? info_q[ar_pick_ab].hdr_address : info_q[ar_pick_ab].sig_address;
      ar_q.len <= ar_pick_hdr ? 8'd0 : 8'(SIG_BEATS - 1);
      ar_q.size <= AxSizeBeat;
      ar_q.burst <= BURST_INCR;
      ar_q.lock <= 1'b0;
      ar_q.cache <= AxCache;
      ar_q.prot <= 3'b000;
      ar_q.qos <= 4'd0;
    end
  end

  assign ar_o = ar_q;
  assign ar_valid_o = ar_valid_q;

  // PREFETCH RETURN
  // The old signature digest is folded in as the beats arrive, one 32-byte CRC step a beat.
  assign r_crc_seed = sig_beat_q[r_ab] ? old_crc_q[r_ab] : '1;

  skf_crc32 #(
      .Bytes(BEAT_BYTES)
  ) u_old_digest (
      .crc_i (r_crc_seed),
      .data_i(r_i.data),
      .crc_o (r_crc_next)
  );

  // old header check
  assign r_hdr = skf_hdr_t'(r_i.data);
  assign r_check = hdr_check_code(r_hdr);
  assign r_tile_bytes = sb_tile_bytes(info_q[r_ab].sb_fmt);

  assign r_lens = r_hdr.len;

  always_comb begin
    r_len_fault = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if ((r_lens[tile] == '0) || ({1'b0, r_lens[tile]} > r_tile_bytes)) begin
        r_len_fault = 1'b1;
      end
    end
  end

  // A format or length fault keeps the old live half, because its body may be the only good one.
  assign r_corrupt = (r_hdr.check != r_check) || r_hdr.mode[1];
  assign r_faulty = r_corrupt || ((r_hdr.mode == MODE_COMP) && ((hdr_sb_fmt(
      r_hdr
  ) != info_q[r_ab].sb_fmt) || r_len_fault));
  assign r_match = !r_faulty && r_hdr.sig_valid && (hdr_sb_fmt(
      r_hdr
  ) == info_q[r_ab].sb_fmt) && (r_hdr.epoch == info_q[r_ab].epoch) &&
      (r_hdr.body_page == info_q[r_ab].body_page);

  always_ff @(posedge clk_i) begin
    if (r_valid_i && !r_kind_hdr) begin
      if (sig_beat_q[r_ab]) begin
        old_sig_high_q[r_ab] <= r_i.data;
      end else begin
        old_sig_low_q[r_ab] <= r_i.data;
      end
      old_crc_q[r_ab] <= sig_beat_q[r_ab] ? ~r_crc_next : r_crc_next;
    end
    if (r_valid_i && r_kind_hdr) begin
      old_hdr_q[r_ab]    <= r_hdr;
      hdr_corrupt_q[r_ab] <= r_corrupt;
      hdr_match_q[r_ab]  <= r_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_q <= 1'b0;
    end else begin
      rd_err_q <= r_valid_i && r_err;
    end
  end

  assign rd_err_o = rd_err_q;

  // ENCODE RESULTS
  always_ff @(posedge clk_i) begin
    if (sig_result_valid_i) begin
      new_crc_q[sig_result_i.ab] <= sig_result_i.crc;
    end
    if (enc_result_valid_i) begin
      enc_q[enc_result_i.ab] <= enc_result_i;
    end
  end

  // MERGE
  assign merge_ready_slots = merge_pend_q & hdr_done_q;
  assign merge_load = merge_grant_valid && (!merge_valid_q || merge_req_ready_i);

  skf_rr_arb #(
      .NumReq(NumAb)
  ) u_merge_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (merge_ready_slots),
      .accept_i     (merge_load),
      .grant_o      (),
      .grant_index_o(merge_pick),
      .valid_o      (merge_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      merge_ab_q    <= '0;
    end else if (merge_load) begin
      merge_valid_q <= 1'b1;
      merge_ab_q    <= merge_pick;
    end else if (merge_req_ready_i) begin
      merge_valid_q <= 1'b0;
    end
  end

  always_comb begin
    merge_req_o = '0;
    merge_req_o.ab = merge_ab_q;
    merge_req_o.key = info_q[merge_ab_q].key;
    merge_req_o.sb_fmt = info_q[merge_ab_q].sb_fmt;
    merge_req_o.hdr_err = hdr_err_q[merge_ab_q];
    merge_req_o.hdr = old_hdr_q[merge_ab_q];
  end

  assign merge_req_valid_o = merge_valid_q;

  // ENCODE ORDER
  // Signature results arrive in encode order, so their buffer numbers give the commit order.
  skf_fifo #(
      .data_t(ab_index_t),
      .Depth (NumAb)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (sig_result_i.ab),
      .in_valid_i (sig_result_valid_i),
      .in_ready_o (order_push_ready),
      .out_data_o (order_head),
      .out_valid_o(order_valid),
      .out_ready_i(issue),
      .count_o    (order_count)
  );

  // DECISION
  assign commit_free = !commit_valid_q || commit_req_ready_i;
  assign decision_advance = decision_valid_q && commit_free;
  assign decision_free = !decision_valid_q || decision_advance;
  assign head_ready = order_valid && enc_result_q[order_head] && sig_done_q[order_head] &&
      hdr_done_q[order_head];
  assign issue = head_ready && decision_free;

  skf_crc32 #(
      .Bytes(SigBytes)
  ) u_new_digest (
      .crc_i ('1),
      .data_i(new_crc_q[order_head]),
      .crc_o (new_digest_raw)
  );

  assign crc_equal = (new_crc_q[order_head] ==
                      {old_sig_high_q[order_head], old_sig_low_q[order_head]});
  assign digest_equal = (old_crc_q[order_head] == hdr_digest(old_hdr_q[order_head]));
  assign head_eliminate = !partial_q[order_head] && info_q[order_head].elim_en &&
      !prefetch_err_q[order_head] && hdr_match_q[order_head] && crc_equal && digest_equal;
  assign head_half = (hdr_corrupt_q[order_head] || hdr_err_q[order_head]) ? 1'b0 :
      !old_hdr_q[order_head].half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
    end else if (decision_free) begin
      decision_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      decision_ab_q        <= order_head;
      decision_eliminate_q <= head_eliminate;
      decision_half_q      <= head_half;
      decision_digest_q    <= ~new_digest_raw;
    end
  end

  // HEADER COMPLETION
  always_comb begin
    new_fields           = '0;
    new_fields.mode      = enc_q[decision_ab_q].solid ? MODE_SOLID : MODE_COMP;
    new_fields.format    = info_q[decision_ab_q].sb_fmt.format;
    new_fields.plane     = info_q[decision_ab_q].sb_fmt.plane;
    new_fields.sig_valid = 1'b1;
    new_fields.half      = decision_half_q;
    new_fields.epoch     = info_q[decision_ab_q].epoch;
    new_fields.body_page = info_q[decision_ab_q].body_page;
    if (enc_q[decision_ab_q].solid) begin
      new_fields.len[3:0] = decision_digest_q;
      new_fields.colour   = enc_q[decision_ab_q].colour;
    end else begin
      new_fields.len               = enc_q[decision_ab_q].len;
      new_fields.colour[CRC_W-1:0] = decision_digest_q;
    end
  end

  assign new_check = hdr_check_code(new_fields);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else if (commit_free) begin
      commit_valid_q <= decision_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_advance) begin
      commit_ab_q        <= decision_ab_q;
      commit_eliminate_q <= decision_eliminate_q;
      commit_hdr_q       <= new_fields;
      commit_hdr_q.check <= new_check;
    end
  end

  // COMMIT REQUEST
  // Signatures, addresses and lengths stay in the slot until the handshake, because the buffer
  // cannot start a new prefetch before the commit engine has taken it.
  always_comb begin
    commit_req_o = '0;
    commit_req_o.ab = commit_ab_q;
    commit_req_o.key = info_q[commit_ab_q].key;
    commit_req_o.eliminate = commit_eliminate_q;
    commit_req_o.merged = partial_q[commit_ab_q];
    commit_req_o.poison = hdr_err_q[commit_ab_q];
    commit_req_o.hdr_addr = info_q[commit_ab_q].hdr_address;
    commit_req_o.sig_addr = info_q[commit_ab_q].sig_address;
    commit_req_o.body_addr  = commit_hdr_q.half ? info_q[commit_ab_q].body_address[1] :
        info_q[commit_ab_q].body_address[0];
    commit_req_o.body_beats = enc_q[commit_ab_q].solid ? '0 : enc_q[commit_ab_q].body_beats;
    commit_req_o.sb_bytes = (SB_OFS_W + 1)'(1) << sb_shift(info_q[commit_ab_q].sb_fmt);
    commit_req_o.hdr = commit_hdr_q;
    commit_req_o.sig = new_crc_q[commit_ab_q];
  end

  assign commit_req_valid_o = commit_valid_q;

  // STATUS
  assign idle_o = (active_q == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_prefetch_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prefetch_start_valid_i |-> !active_q[prefetch_start_i.ab]);
  a_prefetch_start_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prefetch_start_valid_i |-> prefetch_start_i.sb_fmt.format == start_desc.format);
  a_prefetch_start_plane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prefetch_start_valid_i && prefetch_start_i.sb_fmt.plane |-> fmt_video(
      start_desc.format
  ));
  a_close_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_close_valid_i |-> active_q[ab_close_i.ab] && !closed_q[ab_close_i.ab]);
  a_sig_result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sig_result_valid_i |-> active_q[sig_result_i.ab] &&
                   closed_q[sig_result_i.ab] && !sig_result_q[sig_result_i.ab]);
  a_enc_result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_result_valid_i |-> active_q[enc_result_i.ab] &&
                   closed_q[enc_result_i.ab] && !enc_result_q[enc_result_i.ab]);
  a_merge_before_encode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sig_result_valid_i |-> !merge_pend_q[sig_result_i.ab] &&
                   !(merge_valid_q && merge_ab_q == sig_result_i.ab));
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_result_valid_i |-> order_push_ready);
  a_r_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> r_i.id[MST_ID_W-1-:ID_CLASS_W] == ID_WRP);
  a_r_sig_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i && !r_kind_hdr |-> active_q[r_ab] && !sig_ar_pend_q[r_ab] &&
                   !sig_done_q[r_ab] && (r_i.last == sig_beat_q[r_ab]));
  a_r_hdr_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i && r_kind_hdr |-> active_q[r_ab] && !hdr_ar_pend_q[r_ab] &&
                   !hdr_done_q[r_ab] && r_i.last);
  a_hdr_retry_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (hdr_err_q & ~(hdr_retry_q & hdr_done_q)) == '0);
  a_poison_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.poison |->
                   !commit_req_o.eliminate && !commit_req_o.hdr.half);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  a_merge_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge_req_valid_o && !merge_req_ready_i |=>
                   merge_req_valid_o && $stable(
      merge_req_o
  ));
  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && !commit_req_ready_i |=>
                   commit_req_valid_o && $stable(
      commit_req_o
  ));
  a_commit_prefetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o |-> active_q[commit_ab_q] && sig_done_q[commit_ab_q] &&
                   hdr_done_q[commit_ab_q] && enc_result_q[commit_ab_q]);
  a_no_elim_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.merged |-> !commit_req_o.eliminate);
  a_no_elim_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && prefetch_err_q[commit_ab_q] |-> !commit_req_o.eliminate);
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= OrderCountW'(NumAb));
  a_prefetch_fill_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   capture_valid_q |-> active_q[capture_ab_q] && !start_hit[capture_ab_q]);
  a_ar_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_load |-> !start_fill[ar_pick_ab] && !start_hit[ar_pick_ab]);
`endif

endmodule
