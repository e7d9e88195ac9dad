// Old signature and header prefetch, merge and commit requests for the assembly buffers.
module skf_sig_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    // verilator lint_off UNUSEDSIGNAL
    // The ring settings belong to the pool unit. Only the base page and the size are read here.
    input  skf_pkg::skf_pool_cfg_t                           pool_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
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
    // block allocation of compacted commits
    output skf_pkg::skf_alloc_req_t                          alloc_o,
    output logic                                             alloc_valid_o,
    input  logic                                             alloc_ready_i,
    input  skf_pkg::skf_alloc_rsp_t                          alloc_rsp_i,
    // commit
    output skf_pkg::skf_commit_req_t                         commit_req_o,
    output logic                                             commit_req_valid_o,
    input  logic                                             commit_req_ready_i
);

  import skf_pkg::*;

  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned MaxRuns = cfg_field(Cfg, CfgMaxRuns);
  localparam int unsigned ArReqs = 2 * NumAb;
  localparam int unsigned ArIndexW = $clog2(ArReqs);
  localparam int unsigned OrderCountW = $clog2(NumAb + 1);
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);
  localparam int unsigned NumRegions = 3;
  localparam int unsigned RunsW = 5;

  typedef logic [AB_IDX_W-1:0] ab_index_t;
  typedef logic [NUM_TILES-1:0][LEN_W-1:0] tile_lens_t;

  // Descriptor view captured at prefetch start
  typedef struct packed {
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic elim_en;
    logic tile_elim;
    logic compact;
    logic [EPOCH_W-1:0] epoch;
    logic [PAGE_W-1:0] body_page;  // pool base page on a compacted surface
    logic [ADDR_W-1:0] hdr_address;
    logic [ADDR_W-1:0] sig_address;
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
  logic [NumAb-1:0] hdr_plan_q;  // reservation offsets and tile burst beats written
  logic [NumAb-1:0] enc_plan_q;  // packed offsets written

  // SLOT DATA
  slot_info_t [NumAb-1:0] info_q;
  logic [NumAb-1:0][DATA_W-1:0] old_sig_low_q;
  logic [NumAb-1:0][DATA_W-1:0] old_sig_high_q;
  logic [NumAb-1:0][CRC_W-1:0] old_crc_q;  // running CRC after beat 0, digest after beat 1
  skf_hdr_t [NumAb-1:0] old_hdr_q;
  logic [NumAb-1:0] hdr_corrupt_q;  // check code or mode bad: live region unknown
  logic [NumAb-1:0] hdr_fault_q;  // corrupt, or faults 2 to 7 with the compacted bit
  logic [NumAb-1:0] hdr_match_q;  // good, sig_valid, SB format, layout, epoch, body_page current
  logic [NumAb-1:0][SIG_BEATS-1:0][DATA_W-1:0] new_crc_q;
  skf_enc_result_t [NumAb-1:0] enc_q;
  logic [NumAb-1:0][NumRegions-1:0][ADDR_W-1:0] body_address_q;  // per half or region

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
  logic [NumAb-1:0] hdr_plan_hit;
  logic [NumAb-1:0] enc_plan_hit;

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
  logic rd_err_q;

  // OLD HEADER CHECK
  logic hdr_beat_valid_q;
  ab_index_t hdr_beat_ab_q;
  skf_hdr_t hdr_beat_q;
  skf_sb_fmt_t check_sb_fmt;
  logic check_tile_elim;
  logic check_compact;
  skf_hdr_t check_fields;
  logic [15:0] check_code;
  logic check_sb_fmt_equal;
  logic check_faulty;
  logic check_corrupt;
  logic check_match;

  // CAPTURE
  skf_desc_t start_desc;
  logic capture_valid_q;
  ab_index_t capture_ab_q;
  skf_key_t capture_key_q;
  skf_sb_fmt_t capture_sb_fmt_q;
  skf_desc_t capture_desc_q;
  slot_info_t capture_info;
  logic [NumRegions-1:0][SB_IDX_W+1:0] capture_body_index;
  logic body_valid_q;
  ab_index_t body_ab_q;
  logic [PAGE_W-1:0] body_page_q;
  logic [3:0] body_shift_q;
  logic [NumRegions-1:0][SB_IDX_W+1:0] body_index_q;  // SB index times two or three, plus region
  logic [NumRegions-1:0][ADDR_W-1:0] body_address_next;

  // MERGE
  logic [NumAb-1:0] merge_ready_slots;
  logic merge_grant_valid;
  logic merge_load;
  ab_index_t merge_pick;
  logic merge_valid_q;
  ab_index_t merge_ab_q;

  // ENCODE ORDER
  logic order_push_ready;
  ab_index_t order_head;
  logic order_valid;
  logic [OrderCountW-1:0] order_count;
  logic head_ready;
  logic issue_ready;
  logic issue;

  // DECISION
  logic hdr_plan_valid;
  ab_index_t hdr_plan_ab;
  logic enc_plan_valid;
  ab_index_t enc_plan_ab;
  skf_sb_fmt_t [NumAb-1:0] slot_sb_fmt;
  logic [NumAb-1:0] slot_elim_en;
  logic [NumAb-1:0] slot_tile_elim;
  logic [NumAb-1:0] slot_compact;
  logic [NumAb-1:0][EPOCH_W-1:0] slot_epoch;
  logic [NumAb-1:0][PAGE_W-1:0] slot_body_page;
  logic [NumAb-1:0][SIG_BEATS-1:0][DATA_W-1:0] slot_old_sig;
  logic commit_valid;
  ab_index_t commit_ab;
  logic commit_eliminate;
  logic commit_partial;
  logic [NUM_TILES-1:0] commit_changed;
  logic [NUM_TILES-1:0][SB_OFS_W-1:0] commit_packed_offset;
  logic [NUM_TILES-1:0][SB_OFS_W-1:0] commit_tile_offset;
  logic [ADDR_W-1:0] commit_body_addr;
  logic [BEATS_W-1:0] commit_body_beats;
  skf_hdr_t commit_hdr;
  logic commit_poison;
  logic commit_alloc;
  logic commit_alloc_fail;
  skf_block_t commit_new_block;
  logic commit_free_old;
  logic commit_leak_old;
  skf_block_t commit_old_block;
  logic commit_done;

  // EVENT DECODE
  assign r_kind_hdr = r_i.id[AB_IDX_W];
  assign r_ab = r_i.id[AB_IDX_W-1:0];
  assign r_err = r_i.resp[1];
  assign commit_done = commit_valid && commit_req_ready_i;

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
  assign commit_hit = commit_done ? ab_onehot(commit_ab) : '0;
  assign hdr_plan_hit = hdr_plan_valid ? ab_onehot(hdr_plan_ab) : '0;
  assign enc_plan_hit = enc_plan_valid ? ab_onehot(enc_plan_ab) : '0;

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
      hdr_plan_q     <= '0;
      enc_plan_q     <= '0;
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
      hdr_plan_q <= (hdr_plan_q & ~start_hit) | hdr_plan_hit;
      enc_plan_q <= (enc_plan_q & ~start_hit) | enc_plan_hit;
    end
  end

  // CAPTURE
  // Addresses are taken from the active descriptor once, because it cannot change while a buffer
  // of the surface is in use. The descriptor is registered first and the addresses are summed a
  // cycle later, so the slot's prefetch reads are requested one cycle after the start. Body
  // addresses take one more cycle: the slot index (two or three times the SB index, plus the
  // region) is summed before the format shift, which keeps the add after the shift to one.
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
    capture_info.tile_elim = capture_desc_q.tile_elim;
    capture_info.compact = capture_desc_q.compact;
    capture_info.epoch = capture_desc_q.epoch;
    // The header of a UV SB keeps the UV body page, which moves with the plane offset. The pool
    // registers change only at a FRAME, when no buffer is in use, like the descriptors.
    capture_info.body_page = capture_desc_q.compact ? pool_cfg_i.base_page :
        sb_body_page(capture_desc_q, capture_sb_fmt_q);
    capture_info.hdr_address = skf_pkg::hdr_addr(capture_desc_q, capture_key_q.sb);
    capture_info.sig_address = skf_pkg::sig_addr(capture_desc_q, capture_key_q.sb);
    for (int region = 0; region < NumRegions; region++) begin
      capture_body_index[region] = ((SB_IDX_W + 2)'(capture_key_q.sb) << 1) +
          (capture_desc_q.tile_elim ? (SB_IDX_W + 2)'(capture_key_q.sb) : '0) +
          (SB_IDX_W + 2)'(region);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_valid_q <= 1'b0;
    end else begin
      body_valid_q <= capture_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      info_q[capture_ab_q] <= capture_info;
      body_ab_q <= capture_ab_q;
      body_page_q <= capture_info.body_page;
      body_shift_q <= sb_shift(capture_sb_fmt_q);
      body_index_q <= capture_body_index;
    end
    if (body_valid_q) begin
      body_address_q[body_ab_q] <= body_address_next;
    end
  end

  always_comb begin
    for (int region = 0; region < NumRegions; region++) begin
      body_address_next[region] = page_addr(body_page_q) +
          (ADDR_W'(body_index_q[region]) << body_shift_q);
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

  assign r_hdr = skf_hdr_t'(r_i.data);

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
      old_hdr_q[r_ab] <= r_hdr;
    end
  end

  // OLD HEADER CHECK
  // The last header beat of a slot is registered and checked in the next cycle, which keeps the
  // check code off the master R path. Only the decision reads the result, and it waits for the
  // offset plan, which ends later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_beat_valid_q <= 1'b0;
    end else begin
      hdr_beat_valid_q <= (r_hdr_final != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_kind_hdr) begin
      hdr_beat_ab_q <= r_ab;
      hdr_beat_q    <= r_hdr;
    end
  end

  assign check_sb_fmt = info_q[hdr_beat_ab_q].sb_fmt;
  assign check_tile_elim = info_q[hdr_beat_ab_q].tile_elim;
  assign check_compact = info_q[hdr_beat_ab_q].compact;

  // A compacted header keeps its block where a two-region header has the delta mask, which the
  // field check requires to be zero, so the block is cleared for that check.
  always_comb begin
    check_fields = hdr_beat_q;
    if (check_compact) check_fields.colour[COLOUR_W-1:CRC_W] = '0;
  end
  assign check_code = hdr_check_code(hdr_beat_q);
  assign check_sb_fmt_equal = (hdr_sb_fmt(hdr_beat_q) == check_sb_fmt);

  // A format, length or mask fault keeps the old live region, because its body may be the only
  // good one. The block faults of a compacted header are checked in the decision's offset plan,
  // which already sums the lengths. A solid header trusted on a compacted surface must carry the
  // compacted bit, which the field faults test on compressed headers only.
  assign check_corrupt = (hdr_beat_q.check != check_code) || hdr_beat_q.mode[1];
  assign check_faulty = check_corrupt || hdr_field_fault(
      check_fields, check_sb_fmt, check_tile_elim, check_compact
  );
  assign check_match = !check_faulty && hdr_beat_q.sig_valid && check_sb_fmt_equal &&
      (hdr_beat_q.layout == check_tile_elim) &&
      (hdr_beat_q.epoch == info_q[hdr_beat_ab_q].epoch) &&
      (hdr_beat_q.body_page == info_q[hdr_beat_ab_q].body_page) &&
      (hdr_beat_q.compact || !check_compact);

  always_ff @(posedge clk_i) begin
    if (hdr_beat_valid_q) begin
      hdr_corrupt_q[hdr_beat_ab_q] <= check_corrupt;
      hdr_fault_q[hdr_beat_ab_q]   <= check_faulty;
      hdr_match_q[hdr_beat_ab_q]   <= check_match;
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

  // The head goes to the decision once its prefetch and both offset plans are complete.
  assign head_ready = order_valid && enc_plan_q[order_head] && sig_done_q[order_head] &&
      hdr_plan_q[order_head];
  assign issue = head_ready && issue_ready;

  // DECISION
  always_comb begin
    for (int ab = 0; ab < NumAb; ab++) begin
      slot_sb_fmt[ab] = info_q[ab].sb_fmt;
      slot_elim_en[ab] = info_q[ab].elim_en;
      slot_tile_elim[ab] = info_q[ab].tile_elim;
      slot_compact[ab] = info_q[ab].compact;
      slot_epoch[ab] = info_q[ab].epoch;
      slot_body_page[ab] = info_q[ab].body_page;
      slot_old_sig[ab] = {old_sig_high_q[ab], old_sig_low_q[ab]};
    end
  end

  skf_sig_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pool_pages_i          (pool_cfg_i.pages),
      .hdr_beat_valid_i      (hdr_beat_valid_q),
      .hdr_beat_ab_i         (hdr_beat_ab_q),
      .hdr_beat_i            (hdr_beat_q),
      .enc_len_valid_i       (enc_result_valid_i),
      .enc_len_ab_i          (enc_result_i.ab),
      .enc_len_i             (enc_result_i.len),
      .hdr_plan_valid_o      (hdr_plan_valid),
      .hdr_plan_ab_o         (hdr_plan_ab),
      .enc_plan_valid_o      (enc_plan_valid),
      .enc_plan_ab_o         (enc_plan_ab),
      .slot_sb_fmt_i         (slot_sb_fmt),
      .slot_elim_en_i        (slot_elim_en),
      .slot_tile_elim_i      (slot_tile_elim),
      .slot_compact_i        (slot_compact),
      .slot_epoch_i          (slot_epoch),
      .slot_body_page_i      (slot_body_page),
      .slot_body_addr_i      (body_address_q),
      .slot_merged_i         (partial_q),
      .slot_prefetch_err_i   (prefetch_err_q),
      .slot_hdr_err_i        (hdr_err_q),
      .slot_hdr_corrupt_i    (hdr_corrupt_q),
      .slot_hdr_fault_i      (hdr_fault_q),
      .slot_hdr_match_i      (hdr_match_q),
      .slot_old_hdr_i        (old_hdr_q),
      .slot_old_digest_i     (old_crc_q),
      .slot_old_sig_i        (slot_old_sig),
      .slot_new_sig_i        (new_crc_q),
      .slot_enc_i            (enc_q),
      .issue_valid_i         (head_ready),
      .issue_ab_i            (order_head),
      .issue_ready_o         (issue_ready),
      .alloc_o               (alloc_o),
      .alloc_valid_o         (alloc_valid_o),
      .alloc_ready_i         (alloc_ready_i),
      .alloc_rsp_i           (alloc_rsp_i),
      .commit_valid_o        (commit_valid),
      .commit_ready_i        (commit_req_ready_i),
      .commit_ab_o           (commit_ab),
      .commit_eliminate_o    (commit_eliminate),
      .commit_partial_o      (commit_partial),
      .commit_changed_o      (commit_changed),
      .commit_packed_offset_o(commit_packed_offset),
      .commit_tile_offset_o  (commit_tile_offset),
      .commit_body_addr_o    (commit_body_addr),
      .commit_body_beats_o   (commit_body_beats),
      .commit_hdr_o          (commit_hdr),
      .commit_poison_o       (commit_poison),
      .commit_alloc_o        (commit_alloc),
      .commit_alloc_fail_o   (commit_alloc_fail),
      .commit_new_block_o    (commit_new_block),
      .commit_free_old_o     (commit_free_old),
      .commit_leak_old_o     (commit_leak_old),
      .commit_old_block_o    (commit_old_block)
  );

  // COMMIT REQUEST
  // Signatures, addresses and lengths stay in the slot until the handshake, because the buffer
  // cannot start a new prefetch before the commit engine has taken it.
  always_comb begin
    commit_req_o = '0;
    commit_req_o.ab = commit_ab;
    commit_req_o.key = info_q[commit_ab].key;
    commit_req_o.eliminate = commit_eliminate;
    commit_req_o.merged = partial_q[commit_ab];
    commit_req_o.poison = commit_poison;
    commit_req_o.partial = commit_partial;
    commit_req_o.changed = commit_changed;
    commit_req_o.new_len = enc_q[commit_ab].len;
    commit_req_o.packed_offset = commit_packed_offset;
    commit_req_o.tile_offset = commit_tile_offset;
    commit_req_o.hdr_addr = info_q[commit_ab].hdr_address;
    commit_req_o.sig_addr = info_q[commit_ab].sig_address;
    commit_req_o.body_addr = commit_body_addr;
    commit_req_o.body_beats = commit_body_beats;
    commit_req_o.sb_bytes = (SB_OFS_W + 1)'(1) << sb_shift(info_q[commit_ab].sb_fmt);
    commit_req_o.hdr = commit_hdr;
    commit_req_o.sig = new_crc_q[commit_ab];
    commit_req_o.compact = info_q[commit_ab].compact;
    commit_req_o.alloc_fail = commit_alloc_fail;
    commit_req_o.alloc = commit_alloc;
    commit_req_o.new_block = commit_new_block;
    commit_req_o.free_old = commit_free_old;
    commit_req_o.leak_old = commit_leak_old;
    commit_req_o.old_block = commit_old_block;
  end

  assign commit_req_valid_o = commit_valid;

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
                   commit_req_valid_o |-> active_q[commit_ab] && sig_done_q[commit_ab] &&
                   hdr_done_q[commit_ab] && enc_result_q[commit_ab]);
  a_no_elim_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.merged |-> !commit_req_o.eliminate);
  a_no_elim_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && prefetch_err_q[commit_ab] |-> !commit_req_o.eliminate);
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= OrderCountW'(NumAb));
  a_prefetch_fill_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   capture_valid_q |-> active_q[capture_ab_q] && !start_hit[capture_ab_q]);
  a_ar_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_load |-> !start_fill[ar_pick_ab] && !start_hit[ar_pick_ab]);

  // offset plans
  a_hdr_check_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_beat_valid_q |-> active_q[hdr_beat_ab_q] && hdr_done_q[hdr_beat_ab_q] &&
                   !hdr_plan_q[hdr_beat_ab_q]);
  a_hdr_plan_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_plan_valid |-> active_q[hdr_plan_ab] && hdr_done_q[hdr_plan_ab] &&
                   !hdr_plan_q[hdr_plan_ab]);
  a_enc_plan_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_plan_valid |-> active_q[enc_plan_ab] && enc_result_q[enc_plan_ab] &&
                   !enc_plan_q[enc_plan_ab]);
  a_commit_planned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o |-> hdr_plan_q[commit_ab] && enc_plan_q[commit_ab]);

  // commit invariants
  function automatic logic changed_fit(logic [NUM_TILES-1:0] changed, tile_lens_t new_len,
                                       tile_lens_t reserved);
    logic fit;
    fit = 1'b1;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (changed[tile] && (new_len[tile] > reserved[tile])) fit = 1'b0;
    end
    return fit;
  endfunction

  logic commit_three;
  logic commit_written;
  logic commit_fit;
  logic [RunsW-1:0] commit_runs;
  skf_region_t commit_region;
  skf_region_t commit_old_region;
  skf_region_t commit_body_region;
  logic [NUM_TILES-1:0] commit_delta;
  logic [NUM_TILES-1:0] commit_old_delta;
  skf_hdr_t commit_fields;  // block cleared, as in the old header check
  logic commit_fault;
  logic [15:0] commit_check;
  logic [ADDR_W-1:0] commit_body_expect;

  assign commit_three = info_q[commit_ab].tile_elim;
  assign commit_written = commit_req_valid_o && !commit_req_o.eliminate;
  assign commit_fit = changed_fit(commit_req_o.changed, commit_req_o.new_len, commit_req_o.hdr.len);
  assign commit_runs = mask_runs(commit_delta);
  assign commit_region = hdr_region(commit_req_o.hdr);
  assign commit_old_region = hdr_region(old_hdr_q[commit_ab]);
  assign commit_body_region = commit_req_o.partial ? 2'd0 : commit_region;
  assign commit_delta = hdr_delta(commit_req_o.hdr);
  assign commit_old_delta = hdr_delta(old_hdr_q[commit_ab]);
  assign commit_fault = hdr_field_fault(
      commit_fields, info_q[commit_ab].sb_fmt, commit_three, commit_req_o.compact
  );

  always_comb begin
    commit_fields = commit_req_o.hdr;
    if (commit_req_o.compact) commit_fields.colour[COLOUR_W-1:CRC_W] = '0;
  end
  assign commit_check = hdr_check_code(commit_req_o.hdr);
  assign commit_body_expect = skf_pkg::body_addr(
      desc_i[commit_req_o.key.surf],
      info_q[commit_ab].sb_fmt,
      commit_req_o.key.sb,
      commit_body_region
  );

  a_partial_changed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.partial |->
                   (commit_req_o.changed != '0) && commit_fit);
  a_partial_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.partial |->
                   !commit_req_o.poison && !commit_req_o.eliminate &&
                   !enc_q[commit_ab].solid && (commit_req_o.hdr.mode == MODE_COMP) &&
                   commit_three && info_q[commit_ab].elim_en && !prefetch_err_q[commit_ab]);
  a_partial_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.partial |->
                   32'(commit_runs) <= MaxRuns);
  a_partial_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.partial |->
                   commit_req_o.body_beats < enc_q[commit_ab].body_beats);
  a_partial_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.partial |->
                   (commit_req_o.body_addr == body_address_q[commit_ab][0]) &&
                   (commit_region == commit_old_region) &&
                   (commit_req_o.hdr.len == old_hdr_q[commit_ab].len) &&
                   (commit_delta == (commit_old_delta ^ commit_req_o.changed)));
  a_full_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written && !commit_req_o.partial && !commit_req_o.compact |->
                   (commit_req_o.body_addr == body_address_q[commit_ab][commit_region]) &&
                   (commit_req_o.changed == '1));
  a_body_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written && !commit_req_o.compact |->
                   commit_req_o.body_addr == commit_body_expect);
  a_body_fill_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   body_valid_q |-> active_q[body_ab_q] && !start_hit[body_ab_q]);
  a_region_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written |-> (commit_region != 2'd3) &&
                   (commit_three || !commit_req_o.hdr.region_hi));
  a_layout_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written |-> commit_req_o.hdr.layout == commit_three);
  a_two_region_masks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written && !commit_three && !commit_req_o.compact &&
                   (commit_req_o.hdr.mode == MODE_COMP) |->
                   commit_req_o.hdr.colour[COLOUR_W-1:CRC_W] == '0);
  a_header_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_written |-> !commit_fault && (commit_req_o.hdr.check == commit_check));
  a_poison_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.poison |->
                   (commit_region == 2'd0) && !commit_req_o.partial);
  a_elim_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.eliminate |->
                   !commit_req_o.partial && (commit_req_o.changed == '0));

  // compacted surfaces
  logic commit_placed;  // compacted commit that writes its header

  assign commit_placed = commit_written && commit_req_o.compact && !commit_req_o.alloc_fail;

  a_pool_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |(active_q & slot_compact) |=> $stable(
      pool_cfg_i.base_page
  ) && $stable(
      pool_cfg_i.pages
  ));
  a_compact_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_placed |->
                   (commit_req_o.body_addr ==
                    pool_block_addr(
      pool_cfg_i.base_page, commit_req_o.new_block.offset
  )) && (commit_req_o.hdr.body_page == pool_cfg_i.base_page) && commit_req_o.hdr.compact &&
      (commit_region == '0) && !commit_req_o.poison);
  a_compact_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_placed && (commit_req_o.hdr.mode == MODE_COMP) |->
                   commit_req_o.alloc && (hdr_block(
      commit_req_o.hdr
  ) == commit_req_o.new_block) && !hdr_block_fault(
      commit_req_o.hdr, pool_cfg_i.base_page, pool_cfg_i.pages
  ));
  a_free_old_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.free_old |->
                   commit_placed && !hdr_err_q[commit_ab] && !hdr_fault_q[commit_ab] &&
                   (old_hdr_q[commit_ab].mode == MODE_COMP) && old_hdr_q[commit_ab].compact &&
                   (commit_req_o.old_block == hdr_block(
      old_hdr_q[commit_ab]
  )));
  a_leak_old_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_o && commit_req_o.leak_old |->
                   commit_placed && !commit_req_o.free_old);
`endif

endmodule
