// Commit table: body, signature and header writes in order, response tracking and retirement.
module skf_wr_engine #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // commit requests
    input  skf_pkg::skf_commit_req_t                          commit_req_i,
    input  logic                                              commit_req_valid_i,
    output logic                                              commit_req_ready_o,
    // assembly buffer read-out and release
    output skf_pkg::skf_ab_read_t                             ab_read_o,
    output logic                                              ab_read_valid_o,
    input  logic                      [  skf_pkg::DATA_W-1:0] ab_read_data_i,
    output logic                      [skf_pkg::AB_IDX_W-1:0] ab_release_o,
    output logic                                              ab_release_valid_o,
    // commit entry state for hazards
    output logic                      [        NumCommit-1:0] ce_valid_o,
    output skf_pkg::skf_key_t         [        NumCommit-1:0] ce_key_o,
    output skf_pkg::skf_ce_alloc_t                            ce_alloc_o,
    output logic                                              ce_alloc_valid_o,
    output logic                      [        NumCommit-1:0] ce_retire_o,
    // write after read
    output skf_pkg::skf_key_t                                 war_key_o,
    output logic                                              war_key_valid_o,
    input  logic                                              war_busy_i,
    // master writes (class BODY)
    output skf_pkg::skf_axi_mst_ax_t                          aw_o,
    output logic                                              aw_valid_o,
    input  logic                                              aw_ready_i,
    output skf_pkg::skf_axi_w_t                               w_o,
    output logic                                              w_valid_o,
    input  logic                                              w_ready_i,
    input  skf_pkg::skf_axi_mst_b_t                           b_i,
    input  logic                                              b_valid_i,
    // header cache, counters, errors
    output skf_pkg::skf_hdr_update_t                          hdr_update_o,
    output logic                                              hdr_update_valid_o,
    output skf_pkg::skf_count_event_t                         count_o,
    output logic                                              count_valid_o,
    output logic                                              wr_err_o,
    // pool frees, ring entry writes and log
    output skf_pkg::skf_free_req_t                            free_o,
    output logic                                              free_valid_o,
    input  logic                                              free_ready_i,
    input  skf_pkg::skf_free_write_t                          free_wr_i,
    input  logic                                              free_wr_valid_i,
    output logic                                              free_wr_ready_o,
    output logic                      [                  1:0] free_b_resp_o,
    output logic                                              free_b_valid_o,
    output skf_pkg::skf_pool_log_t                            pool_log_o,
    output logic                                              pool_log_valid_o,
    output logic                                              idle_o
);

  import skf_pkg::*;

  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned EntryW = (NumCommit > 1) ? $clog2(NumCommit) : 1;
  localparam int unsigned CountW = $clog2(NumCommit + 1);

  localparam int unsigned BurstCountW = $clog2(NUM_TILES + 1);
  localparam int unsigned RegionOffsetW = SB_OFS_W + 2;  // up to two SBs and an SB offset

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [AB_IDX_W-1:0] ab_index_t;
  typedef logic [NUM_TILES-1:0] tile_mask_t;
  typedef logic [BurstCountW-1:0] burst_count_t;
  typedef logic [RegionOffsetW-1:0] region_offset_t;

  function automatic logic [NumCommit-1:0] entry_onehot(entry_t entry);
    return NumCommit'(1) << entry;
  endfunction

  function automatic logic [NumAb-1:0] ab_onehot(ab_index_t ab);
    return NumAb'(1) << ab;
  endfunction

  // Start of a region in the body slot
  function automatic region_offset_t region_offset(skf_region_t region,
                                                   logic [SB_OFS_W:0] sb_bytes);
    if (region[1]) return RegionOffsetW'(sb_bytes) << 1;
    if (region[0]) return RegionOffsetW'(sb_bytes);
    return '0;
  endfunction

  function automatic tile_mask_t lowest_tile(tile_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // ENTRY CONTROL
  logic [NumCommit-1:0] valid_q;
  logic [NumCommit-1:0] has_body_q;
  logic [NumCommit-1:0] poison_q;
  logic [NumCommit-1:0] war_ok_q;
  logic [NumCommit-1:0] poison_aw_q;
  logic [NumCommit-1:0] body_aw_q;
  logic [NumCommit-1:0] sig_aw_q;
  logic [NumCommit-1:0] hdr_aw_q;
  logic [NumCommit-1:0] poison_b_q;
  logic [NumCommit-1:0] sig_b_q;
  logic [NumCommit-1:0] err_q;
  logic [NumCommit-1:0] partial_q;
  logic [NumCommit-1:0] compact_q;
  logic [NumCommit-1:0] alloc_q;
  logic [NumCommit-1:0] free_old_q;
  logic [NumCommit-1:0] leak_old_q;
  logic [NumCommit-1:0] body_done;
  skf_key_t [NumCommit-1:0] key_q;
  tile_mask_t [NumCommit-1:0] changed_q;
  tile_mask_t [NumCommit-1:0] unsent_q;  // changed tiles whose burst is still to be issued
  burst_count_t [NumCommit-1:0] body_open_q;  // body bursts issued and not yet answered

  // ENTRY DATA
  ab_index_t ab_q[NumCommit];
  skf_hdr_t hdr_q[NumCommit];
  logic [SIG_BEATS-1:0][DATA_W-1:0] sig_q[NumCommit];
  logic [ADDR_W-1:0] hdr_address_q[NumCommit];
  logic [ADDR_W-1:0] sig_address_q[NumCommit];
  logic [ADDR_W-1:0] body_address_q[NumCommit];
  logic [BEATS_W-1:0] body_beats_q[NumCommit];
  logic [SB_OFS_W:0] saved_q[NumCommit];
  logic [4:0] kept_q[NumCommit];
  logic sig_skip_q[NumCommit];  // partial commit with no changed word in signature beat 0
  logic [BEATS_W-1:0] sig_beats_q[NumCommit];
  logic [ADDR_W-1:0] region_address_q[NumCommit][2];  // base and delta region
  logic [NUM_TILES-1:0][LEN_W-1:0] record_len_q[NumCommit];
  logic [NUM_TILES-1:0][SB_OFS_W-1:0] packed_offset_q[NumCommit];
  logic [NUM_TILES-1:0][SB_OFS_W-1:0] tile_offset_q[NumCommit];
  logic [NUM_TILES-1:0][BEATS_W-1:0] tile_beats_q[NumCommit];  // body beats of each tile's burst
  skf_block_t new_block_q[NumCommit];
  skf_block_t old_block_q[NumCommit];

  // ACCEPT
  logic accept;
  logic accept_entry;
  logic accept_eliminate;
  logic accept_fail;
  logic accept_compact;
  logic free_any;
  entry_t free_entry;
  logic [NumCommit-1:0] alloc_hit;
  logic elim_hold_q;
  skf_count_event_t elim_count_q;
  logic ce_alloc_valid_q;
  skf_ce_alloc_t ce_alloc_q;
  logic accept_sig_low;
  logic accept_sig_high;
  tile_mask_t accept_changed;
  logic [4:0] accept_changed_count;
  skf_region_t accept_region;

  // AW ISSUE
  entry_t head_entry;
  logic [CountW-1:0] queued;
  logic [NumCommit-1:0] war_pass_hit;
  logic [NumCommit-1:0] hdr_req;
  logic aw_ready;
  logic aw_load_hdr;
  logic aw_load_data;
  logic free_load;
  logic aw_load;
  entry_t aw_entry;
  skf_wr_kind_e aw_kind;
  logic [BEATS_W-1:0] aw_beats;
  skf_wr_burst_t aw_burst;
  logic [ADDR_W-1:0] aw_addr;
  logic [BEAT_W-1:0] aw_first;
  logic aw_release;
  logic aw_partial;
  logic [NumCommit-1:0] poison_aw_hit;
  logic [NumCommit-1:0] body_aw_hit;
  logic [NumCommit-1:0] sig_aw_hit;
  logic [NumCommit-1:0] hdr_aw_hit;
  logic [NumCommit-1:0] tile_aw_hit;
  logic [NumCommit-1:0] body_b_hit;

  // TILE BURSTS
  tile_mask_t head_unsent;
  tile_mask_t head_tile;
  skf_hdr_t head_hdr;
  tile_mask_t head_delta;
  logic [NUM_TILES-1:0][LEN_W-1:0] head_reserve_len;
  logic head_tile_last;
  logic head_partial;
  logic tile_delta;
  logic [LEN_W-1:0] tile_record_len;
  logic [LEN_W-1:0] tile_reserve_len;
  logic [SB_OFS_W-1:0] tile_packed_offset;
  logic [SB_OFS_W-1:0] tile_offset;
  logic [BEATS_W-1:0] tile_beats;
  logic [NUM_TILES-1:0][LEN_W:0] accept_tile_end;
  logic [NUM_TILES-1:0][BEATS_W-1:0] accept_tile_beats;
  logic [BEATS_W-1:0] body_beats;
  logic [ADDR_W-1:0] tile_burst_addr;

  // W DATA
  skf_wr_beat_t w_beat;
  entry_t w_entry;
  logic [DATA_W-1:0] w_beat_data;
  logic release_accept;
  logic release_poison;
  logic [NumAb-1:0] release_unread;
  tile_mask_t w_changed;
  logic [NUM_TILES/SIG_BEATS-1:0] w_beat_words;  // changed tiles of the signature beat
  logic [STRB_W-1:0] w_beat_strb;
  logic wdata_idle;

  // RESPONSES
  logic b_free;
  logic b_commit;
  entry_t b_entry;
  logic b_err;
  logic b_is_poison;
  logic b_is_body;
  logic b_is_sig;
  logic b_is_hdr;
  logic b_err_after;
  logic b_data_done_after;
  logic poison_fail;
  logic retire_now;
  logic [NumCommit-1:0] b_hit;
  logic [NumCommit-1:0] retire_hit;
  logic [NumCommit-1:0] retire_q;
  logic hdr_update_valid_q;
  skf_hdr_update_t hdr_update_q;
  logic count_valid_q;
  skf_count_event_t count_q;
  logic wr_err_q;

  // POOL
  logic free_room;
  logic fail_hold;
  entry_t retire_entry_q;  // entry and kind of the last B, read with the header update
  logic retire_hdr_q;
  logic pool_idle;

  // ACCEPT
  always_comb begin
    free_entry = '0;
    for (int entry = NumCommit - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_entry = entry_t'(entry);
      end
    end
  end

  // A compacted entry also needs room for its free request, so the free queue can't overflow
  // however long the pool holds it. An eliminated SB, and one that got no block, take no entry.
  assign free_any = (valid_q != '1);
  assign commit_req_ready_o = !elim_hold_q && !fail_hold && (commit_req_i.eliminate ||
      commit_req_i.alloc_fail || (free_any && (!commit_req_i.compact || free_room)));
  assign accept = commit_req_valid_i && commit_req_ready_o;
  assign accept_eliminate = accept && commit_req_i.eliminate;
  assign accept_fail = accept && !commit_req_i.eliminate && commit_req_i.alloc_fail;
  assign accept_entry = accept && !commit_req_i.eliminate && !commit_req_i.alloc_fail;
  assign accept_compact = accept_entry && commit_req_i.compact;
  assign alloc_hit = accept_entry ? entry_onehot(free_entry) : '0;

  // Partial commits: signature beats with a changed word, tiles left alone, region offsets
  assign accept_sig_low = !commit_req_i.partial || (commit_req_i.changed[NUM_TILES/2-1:0] != '0);
  assign accept_sig_high = !commit_req_i.partial ||
      (commit_req_i.changed[NUM_TILES-1:NUM_TILES/2] != '0);
  assign accept_region = hdr_region(commit_req_i.hdr);

  assign accept_changed = commit_req_i.changed;

  always_comb begin
    accept_changed_count = '0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      accept_changed_count += 5'(accept_changed[tile]);
    end
  end

  // Beats of each changed tile's burst, from its reservation's start in the beat to its last byte
  for (genvar tile = 0; tile < NUM_TILES; tile++) begin : g_tile_beats
    assign accept_tile_end[tile] = (LEN_W + 1)'(commit_req_i.tile_offset[tile][BEAT_SHIFT-1:0]) +
        (LEN_W + 1)'(commit_req_i.hdr.len[tile]) - 1'b1;
    assign accept_tile_beats[tile] = BEATS_W'(accept_tile_end[tile] >> BEAT_SHIFT) + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_alloc_valid_q <= 1'b0;
      ce_alloc_q       <= '0;
      key_q            <= '0;
    end else begin
      ce_alloc_valid_q <= accept_entry;
      if (accept_entry) begin
        ce_alloc_q.ab     <= commit_req_i.ab;
        ce_alloc_q.entry  <= CE_IDX_W'(free_entry);
        key_q[free_entry] <= commit_req_i.key;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_entry) begin
      ab_q[free_entry] <= commit_req_i.ab;
      hdr_q[free_entry] <= commit_req_i.hdr;
      sig_q[free_entry] <= commit_req_i.sig;
      hdr_address_q[free_entry] <= commit_req_i.hdr_addr;
      sig_address_q[free_entry] <= commit_req_i.sig_addr +
          (accept_sig_low ? '0 : ADDR_W'(BEAT_BYTES));
      body_address_q[free_entry] <= commit_req_i.body_addr;
      body_beats_q[free_entry] <= commit_req_i.body_beats;
      saved_q[free_entry] <= commit_req_i.sb_bytes -
          ((SB_OFS_W + 1)'(commit_req_i.body_beats) << BEAT_SHIFT);
      kept_q[free_entry] <= commit_req_i.partial ? 5'(NUM_TILES) - accept_changed_count : '0;
      sig_skip_q[free_entry] <= !accept_sig_low;
      sig_beats_q[free_entry] <= BEATS_W'(accept_sig_low) + BEATS_W'(accept_sig_high);
      region_address_q[free_entry][0] <= commit_req_i.body_addr + ADDR_W'(region_offset(
          accept_region, commit_req_i.sb_bytes
      ));
      region_address_q[free_entry][1] <= commit_req_i.body_addr + ADDR_W'(region_offset(
          region_next(accept_region), commit_req_i.sb_bytes
      ));
      record_len_q[free_entry] <= commit_req_i.new_len;
      packed_offset_q[free_entry] <= commit_req_i.packed_offset;
      tile_offset_q[free_entry] <= commit_req_i.tile_offset;
      tile_beats_q[free_entry] <= accept_tile_beats;
      new_block_q[free_entry] <= commit_req_i.new_block;
      old_block_q[free_entry] <= commit_req_i.old_block;
    end
  end

  assign ce_alloc_o = ce_alloc_q;
  assign ce_alloc_valid_o = ce_alloc_valid_q;
  assign ce_valid_o = valid_q;
  assign ce_key_o = key_q;

  // AW ISSUE
  // Body B responses of an entry are all back once its last body AW has gone out and no body
  // burst is open.
  for (genvar entry = 0; entry < NumCommit; entry++) begin : g_body_done
    assign body_done[entry] = (body_open_q[entry] == '0) &&
        (body_aw_q[entry] || !has_body_q[entry]);
  end

  assign hdr_req = valid_q & sig_b_q & body_done & ~err_q & ~hdr_aw_q;

  skf_wr_engine_issue #(
      .NumCommit(NumCommit)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept_entry),
      .accept_entry_i (free_entry),
      .key_i          (key_q),
      .war_key_o      (war_key_o),
      .war_key_valid_o(war_key_valid_o),
      .war_busy_i     (war_busy_i),
      .war_pass_hit_o (war_pass_hit),
      .war_ok_i       (war_ok_q),
      .has_body_i     (has_body_q),
      .body_aw_i      (body_aw_q),
      .poison_i       (poison_q),
      .poison_aw_i    (poison_aw_q),
      .poison_b_i     (poison_b_q),
      .hdr_req_i      (hdr_req),
      .poison_fail_i  (poison_fail),
      .head_entry_o   (head_entry),
      .queued_o       (queued),
      .aw_entry_o     (aw_entry),
      .aw_kind_o      (aw_kind),
      .aw_ready_i     (aw_ready),
      .aw_load_o      (aw_load),
      .aw_load_hdr_o  (aw_load_hdr),
      .aw_load_data_o (aw_load_data),
      .free_wr_valid_i(free_wr_valid_i),
      .free_wr_ready_o(free_wr_ready_o),
      .free_load_o    (free_load)
  );

  // TILE BURSTS
  // A partial entry sends its changed tiles lowest first, each to the region that does not hold
  // it: the delta region when the new mask bit is set, else the base region. Region addresses are
  // formed at acceptance. They are multiples of S and O_t is below S, so the burst address takes
  // the tile's beat with an OR and the AW path has no adder.
  assign head_partial = partial_q[head_entry];
  assign head_unsent = unsent_q[head_entry];
  assign head_tile = lowest_tile(head_unsent);
  assign head_tile_last = ((head_unsent & ~head_tile) == '0);
  assign head_hdr = hdr_q[head_entry];
  assign head_delta = hdr_delta(head_hdr);
  assign head_reserve_len = head_hdr.len;

  always_comb begin
    tile_delta = 1'b0;
    tile_record_len = '0;
    tile_reserve_len = '0;
    tile_packed_offset = '0;
    tile_offset = '0;
    tile_beats = '0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (head_tile[tile]) begin
        tile_delta |= head_delta[tile];
        tile_record_len |= record_len_q[head_entry][tile];
        tile_reserve_len |= head_reserve_len[tile];
        tile_packed_offset |= packed_offset_q[head_entry][tile];
        tile_offset |= tile_offset_q[head_entry][tile];
        tile_beats |= tile_beats_q[head_entry][tile];
      end
    end
  end

  assign body_beats = head_partial ? tile_beats : body_beats_q[head_entry];
  assign tile_burst_addr = head_partial ? (region_address_q[head_entry][tile_delta] |
      ADDR_W'({tile_offset[SB_OFS_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}})) :
      body_address_q[head_entry];

  always_comb begin
    unique case (aw_kind)
      WR_BODY: aw_beats = body_beats;
      WR_SIG:  aw_beats = sig_beats_q[aw_entry];
      default: aw_beats = BEATS_W'(1);
    endcase
  end

  always_comb begin
    unique case (aw_kind)
      WR_BODY: aw_addr = tile_burst_addr;
      WR_SIG:  aw_addr = sig_address_q[aw_entry];
      default: aw_addr = hdr_address_q[aw_entry];
    endcase
  end

  assign aw_first = (aw_kind == WR_SIG && sig_skip_q[aw_entry]) ? BEAT_W'(1) : '0;
  assign aw_partial = (aw_kind == WR_BODY) && head_partial;
  assign aw_release = (aw_kind == WR_BODY) && (!head_partial || head_tile_last);

  assign poison_aw_hit = (aw_load && aw_kind == WR_POISON) ? entry_onehot(aw_entry) : '0;
  assign tile_aw_hit = (aw_load && aw_kind == WR_BODY) ? entry_onehot(aw_entry) : '0;
  assign body_aw_hit = aw_release && aw_load ? entry_onehot(aw_entry) : '0;
  assign sig_aw_hit = (aw_load && aw_kind == WR_SIG) ? entry_onehot(aw_entry) : '0;
  assign hdr_aw_hit = (aw_load && aw_kind == WR_HDR) ? entry_onehot(aw_entry) : '0;

  assign aw_burst.entry = CE_IDX_W'(aw_entry);
  assign aw_burst.ab = ab_q[aw_entry];
  assign aw_burst.kind = aw_kind;
  assign aw_burst.beats = aw_beats;

  // W DATA
  // The signature or header beat of the entry is looked up here and registered in the W path.
  // A partial commit writes only the signature words of its changed tiles.
  assign w_entry = entry_t'(w_beat.entry);

  always_comb begin
    unique case (w_beat.kind)
      WR_SIG:    w_beat_data = sig_q[w_entry][w_beat.beat[0]];
      WR_POISON: w_beat_data = HDR_POISON;
      default:   w_beat_data = hdr_q[w_entry];
    endcase
  end

  assign w_changed = changed_q[w_entry];
  assign w_beat_words = w_beat.beat[0] ? w_changed[NUM_TILES-1:NUM_TILES/SIG_BEATS] :
      w_changed[NUM_TILES/SIG_BEATS-1:0];

  always_comb begin
    w_beat_strb = '1;
    if (partial_q[w_entry]) begin
      for (int word = 0; word < NUM_TILES / SIG_BEATS; word++) begin
        w_beat_strb[4*word+:4] = {4{w_beat_words[word]}};
      end
    end
  end

  // A buffer with nothing to read goes back at acceptance. A failed poisoned header leaves its
  // body unread, so that buffer goes back with the retirement.
  assign release_accept = accept && (commit_req_i.eliminate || commit_req_i.alloc_fail ||
      commit_req_i.body_beats == '0);
  assign release_poison = poison_fail && has_body_q[b_entry];
  assign release_unread = (release_accept ? ab_onehot(
      commit_req_i.ab
  ) : '0) | (release_poison ? ab_onehot(
      ab_q[b_entry]
  ) : '0);

  skf_wr_engine_bus #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .burst_i              (aw_burst),
      .burst_addr_i         (aw_addr),
      .burst_first_i        (aw_first),
      .burst_release_i      (aw_release),
      .burst_partial_i      (aw_partial),
      .burst_tile_offset_i  (tile_offset),
      .burst_packed_offset_i(tile_packed_offset),
      .burst_record_len_i   (tile_record_len),
      .burst_reserve_len_i  (tile_reserve_len),
      .burst_valid_i        (aw_load),
      .burst_ready_o        (aw_ready),
      .free_wr_i            (free_wr_i),
      .free_wr_valid_i      (free_load),
      .beat_o               (w_beat),
      .beat_data_i          (w_beat_data),
      .beat_strb_i          (w_beat_strb),
      .ab_read_o            (ab_read_o),
      .ab_read_valid_o      (ab_read_valid_o),
      .ab_read_data_i       (ab_read_data_i),
      .release_i            (release_unread),
      .ab_release_o         (ab_release_o),
      .ab_release_valid_o   (ab_release_valid_o),
      .idle_o               (wdata_idle),
      .aw_o                 (aw_o),
      .aw_valid_o           (aw_valid_o),
      .aw_ready_i           (aw_ready_i),
      .w_o                  (w_o),
      .w_valid_o            (w_valid_o),
      .w_ready_i            (w_ready_i)
  );

  // RESPONSES
  // Per entry the B responses return in AW order: poisoned header, body bursts, signatures, then
  // the header. An entry whose body or signature write failed retires at its last data response,
  // with no header, and one whose poisoned header failed retires at that response.
  assign b_commit = b_valid_i && !b_free;
  assign b_entry = b_i.id[EntryW-1:0];
  assign b_err = b_i.resp[1];
  assign b_is_poison = poison_q[b_entry] && !poison_b_q[b_entry];
  assign b_is_body = !b_is_poison && (body_open_q[b_entry] != '0);
  assign b_is_sig = !b_is_poison && !b_is_body && !sig_b_q[b_entry];
  assign b_is_hdr = !b_is_poison && !b_is_body && !b_is_sig;
  assign b_err_after = err_q[b_entry] || (!b_is_hdr && b_err);
  assign b_data_done_after = (!has_body_q[b_entry] || body_aw_q[b_entry]) &&
      (body_open_q[b_entry] == burst_count_t'(b_is_body)) && (sig_b_q[b_entry] || b_is_sig);
  assign poison_fail = b_commit && b_is_poison && b_err;
  assign retire_now = (b_commit && (b_is_hdr || (b_err_after && b_data_done_after))) || poison_fail;
  assign b_hit = b_commit ? entry_onehot(b_entry) : '0;
  assign body_b_hit = b_is_body ? b_hit : '0;
  assign retire_hit = retire_now ? entry_onehot(b_entry) : '0;

  // ENTRY CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      has_body_q  <= '0;
      poison_q    <= '0;
      war_ok_q    <= '0;
      poison_aw_q <= '0;
      body_aw_q   <= '0;
      sig_aw_q    <= '0;
      hdr_aw_q    <= '0;
      poison_b_q  <= '0;
      sig_b_q     <= '0;
      err_q       <= '0;
      partial_q   <= '0;
      compact_q   <= '0;
      alloc_q     <= '0;
      free_old_q  <= '0;
      leak_old_q  <= '0;
      changed_q   <= '0;
      unsent_q    <= '0;
      body_open_q <= '0;
    end else begin
      valid_q     <= (valid_q | alloc_hit) & ~retire_hit;
      has_body_q  <= (has_body_q & ~alloc_hit) | ((commit_req_i.body_beats != '0) ? alloc_hit : '0);
      poison_q    <= (poison_q & ~alloc_hit) | (commit_req_i.poison ? alloc_hit : '0);
      war_ok_q    <= (war_ok_q & ~alloc_hit) | war_pass_hit;
      poison_aw_q <= (poison_aw_q & ~alloc_hit) | poison_aw_hit;
      body_aw_q   <= (body_aw_q & ~alloc_hit) | body_aw_hit;
      sig_aw_q    <= (sig_aw_q & ~alloc_hit) | sig_aw_hit;
      hdr_aw_q    <= (hdr_aw_q & ~alloc_hit) | hdr_aw_hit;
      poison_b_q  <= (poison_b_q & ~alloc_hit) | (b_is_poison ? b_hit : '0);
      sig_b_q     <= (sig_b_q & ~alloc_hit) | (b_is_sig ? b_hit : '0);
      err_q       <= (err_q & ~alloc_hit) | ((b_err && !b_is_hdr) ? b_hit : '0);
      partial_q   <= (partial_q & ~alloc_hit) | (commit_req_i.partial ? alloc_hit : '0);
      compact_q   <= (compact_q & ~alloc_hit) | (commit_req_i.compact ? alloc_hit : '0);
      alloc_q     <= (alloc_q & ~alloc_hit) | (commit_req_i.alloc ? alloc_hit : '0);
      free_old_q  <= (free_old_q & ~alloc_hit) | (commit_req_i.free_old ? alloc_hit : '0);
      leak_old_q  <= (leak_old_q & ~alloc_hit) | (commit_req_i.leak_old ? alloc_hit : '0);
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (alloc_hit[entry]) begin
          changed_q[entry]   <= commit_req_i.changed;
          unsent_q[entry]    <= commit_req_i.partial ? commit_req_i.changed : '0;
          body_open_q[entry] <= '0;
        end else begin
          if (tile_aw_hit[entry]) begin
            unsent_q[entry] <= unsent_q[entry] & ~head_tile;
          end
          body_open_q[entry] <= body_open_q[entry] + burst_count_t'(tile_aw_hit[entry]) -
              burst_count_t'(body_b_hit[entry]);
        end
      end
    end
  end

  // RETIREMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q           <= '0;
      hdr_update_valid_q <= 1'b0;
      count_valid_q      <= 1'b0;
      elim_hold_q        <= 1'b0;
      wr_err_q           <= 1'b0;
    end else begin
      retire_q           <= retire_hit;
      hdr_update_valid_q <= retire_now;
      wr_err_q           <= b_commit && b_err;
      if (retire_now && b_is_hdr && !b_err) begin
        count_valid_q <= 1'b1;
      end else if (elim_hold_q) begin
        count_valid_q <= 1'b1;
        elim_hold_q   <= 1'b0;
      end else begin
        count_valid_q <= 1'b0;
      end
      if (accept_eliminate) begin
        elim_hold_q <= 1'b1;
      end
    end
  end

  // The header update is loaded with every B and read only with its valid, so the wide register
  // takes its enable straight from the port and not from the response decode.
  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      retire_entry_q    <= b_entry;
      retire_hdr_q      <= b_is_hdr;
      hdr_update_q.key  <= key_q[b_entry];
      hdr_update_q.drop <= !b_is_hdr || b_err;
      hdr_update_q.hdr  <= hdr_q[b_entry];
    end
    if (retire_now && b_is_hdr && !b_err) begin
      count_q.surf        <= key_q[b_entry].surf;
      count_q.eliminated  <= 1'b0;
      count_q.bytes_saved <= saved_q[b_entry];
      count_q.tiles_kept  <= kept_q[b_entry];
    end else if (elim_hold_q) begin
      count_q <= elim_count_q;
    end
    if (accept_eliminate) begin
      elim_count_q.surf        <= commit_req_i.key.surf;
      elim_count_q.eliminated  <= 1'b1;
      elim_count_q.bytes_saved <= commit_req_i.sb_bytes;
      elim_count_q.tiles_kept  <= '0;
    end
  end

  assign ce_retire_o = retire_q;
  assign hdr_update_o = hdr_update_q;
  assign hdr_update_valid_o = hdr_update_valid_q;
  assign count_o = count_q;
  assign count_valid_o = count_valid_q;
  assign wr_err_o = wr_err_q;

  // POOL FREES AND LOG
  skf_wr_engine_pool #(
      .NumCommit(NumCommit)
  ) u_pool (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_compact_i  (accept_compact),
      .accept_fail_i     (accept_fail),
      .accept_key_i      (commit_req_i.key),
      .free_room_o       (free_room),
      .fail_hold_o       (fail_hold),
      .retire_valid_i    (hdr_update_valid_q),
      .retire_hdr_i      (retire_hdr_q),
      .retire_drop_i     (hdr_update_q.drop),
      .retire_key_i      (hdr_update_q.key),
      .retire_compact_i  (compact_q[retire_entry_q]),
      .retire_alloc_i    (alloc_q[retire_entry_q]),
      .retire_free_old_i (free_old_q[retire_entry_q]),
      .retire_leak_old_i (leak_old_q[retire_entry_q]),
      .retire_new_block_i(new_block_q[retire_entry_q]),
      .retire_old_block_i(old_block_q[retire_entry_q]),
      .compact_live_i    (valid_q & compact_q),
      .free_o            (free_o),
      .free_valid_o      (free_valid_o),
      .free_ready_i      (free_ready_i),
      .pool_log_o        (pool_log_o),
      .pool_log_valid_o  (pool_log_valid_o),
      .b_i               (b_i),
      .b_valid_i         (b_valid_i),
      .b_free_o          (b_free),
      .free_b_resp_o     (free_b_resp_o),
      .free_b_valid_o    (free_b_valid_o),
      .idle_o            (pool_idle)
  );

  // STATUS
  assign idle_o = (valid_q == '0) && !elim_hold_q && pool_idle && wdata_idle;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [NumAb-1:0] owned_q;  // buffers handed over and not yet released

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q | (accept ? ab_onehot(commit_req_i.ab) : '0)) & ~(
          ab_release_valid_o ? ab_onehot(ab_release_o) : '0);
    end
  end

  a_commit_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_i && !commit_req_ready_o |=>
                   commit_req_valid_i && $stable(
      commit_req_i
  ));
  a_accept_unowned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !owned_q[commit_req_i.ab]);
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_release_valid_o |-> owned_q[ab_release_o]);
  a_retire_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retire_hit & ~valid_q) == '0);
  a_retire_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retire_q));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_hit & valid_q) == '0);
  a_hdr_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_hdr |-> sig_b_q[aw_entry] && !err_q[aw_entry] && body_done[aw_entry]);
  a_first_write_after_war :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data |-> war_ok_q[head_entry] && valid_q[head_entry]);
  a_data_after_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data && aw_kind != WR_POISON && poison_q[head_entry] |->
                   poison_b_q[head_entry] && !err_q[head_entry]);
  a_poison_fail_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   poison_fail |-> queued != '0 && b_entry == head_entry &&
                   !body_aw_q[b_entry] && !sig_aw_q[b_entry] && body_open_q[b_entry] == '0);
  a_b_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> b_i.id[MST_ID_W-1-:ID_CLASS_W] == ID_BODY);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_commit |-> valid_q[b_entry] &&
                   (b_is_poison ? poison_aw_q[b_entry] :
                    b_is_body ? has_body_q[b_entry] :
                    b_is_sig ? sig_aw_q[b_entry] : hdr_aw_q[b_entry]));

  // Partial commits
  logic [5:0] data_open_q[NumCommit];  // poisoned header, body and signature bursts not answered
  logic [SB_OFS_W:0] sb_bytes_q[NumCommit];
  logic [NUM_TILES-1:0] request_fits;
  skf_region_t tile_region;
  logic [ADDR_W-1:0] tile_expect_addr;
  int tile_expect_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumCommit; entry++) begin
        data_open_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (alloc_hit[entry]) begin
          data_open_q[entry] <= '0;
        end else begin
          data_open_q[entry] <= data_open_q[entry] +
              6'(aw_load_data && aw_entry == entry_t'(entry)) -
              6'(b_commit && !b_is_hdr && b_entry == entry_t'(entry));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_entry) begin
      sb_bytes_q[free_entry] <= commit_req_i.sb_bytes;
    end
  end

  always_comb begin
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      request_fits[tile] = !commit_req_i.changed[tile] || (commit_req_i.new_len[tile] != '0 &&
          commit_req_i.new_len[tile] <= commit_req_i.hdr.len[tile]);
    end
  end

  assign tile_region = tile_delta ? region_next(
      hdr_region(hdr_q[head_entry])
  ) : hdr_region(
      hdr_q[head_entry]
  );
  assign tile_expect_addr = body_address_q[head_entry] +
      ADDR_W'(tile_region) * ADDR_W'(sb_bytes_q[head_entry]) +
      (ADDR_W'(tile_offset >> BEAT_SHIFT) << BEAT_SHIFT);
  assign tile_expect_beats = (int'(tile_offset) + int'(tile_reserve_len) + BEAT_BYTES - 1) /
      BEAT_BYTES - int'(tile_offset) / BEAT_BYTES;

  a_partial_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_entry && commit_req_i.partial |-> commit_req_i.changed != '0 &&
                   !commit_req_i.poison && commit_req_i.body_beats != '0 && request_fits == '1 &&
                   accept_region != 2'd3 && (commit_req_i.body_addr & ADDR_W'(
      commit_req_i.sb_bytes - 1'b1
  )) == '0);
  a_hdr_after_every_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_hdr |-> data_open_q[aw_entry] == '0 && sig_aw_q[aw_entry] &&
                   unsent_q[aw_entry] == '0);
  a_tile_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load_data && aw_partial |-> $onehot(
      head_tile
  ) && (head_tile & ~changed_q[head_entry]) == '0 &&
      (changed_q[head_entry] & (head_tile - 1'b1) & unsent_q[head_entry]) == '0);
  a_tile_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data && aw_partial |-> aw_addr == tile_expect_addr &&
                   int'(aw_beats) == tile_expect_beats);
  a_sig_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data && aw_kind == WR_SIG && partial_q[head_entry] |->
                   aw_addr[BEAT_SHIFT] == (changed_q[head_entry][NUM_TILES/2-1:0] == '0) &&
                   aw_beats == BEATS_W'(changed_q[head_entry][NUM_TILES/2-1:0] != '0) +
                   BEATS_W'(changed_q[head_entry][NUM_TILES-1:NUM_TILES/2] != '0));

  // Pool
  logic [7:0] free_open_q;  // ring entry writes issued and not yet answered

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_open_q <= '0;
    end else begin
      free_open_q <= free_open_q + 8'(free_load) - 8'(free_b_valid_o);
    end
  end

  a_compact_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_compact |-> !commit_req_i.poison && !commit_req_i.partial &&
                   !(commit_req_i.free_old && commit_req_i.leak_old) &&
                   commit_req_i.alloc == (commit_req_i.body_beats != '0) &&
                   (!commit_req_i.alloc || commit_req_i.body_beats <= class_beats(
      commit_req_i.new_block.block_class
  )));
  a_plain_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !commit_req_i.compact |-> !commit_req_i.alloc &&
                   !commit_req_i.alloc_fail && !commit_req_i.free_old && !commit_req_i.leak_old);
  a_fail_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && (commit_req_i.eliminate || commit_req_i.alloc_fail) |->
                   !commit_req_i.alloc && !(commit_req_i.eliminate && commit_req_i.alloc_fail));
  a_retire_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_update_valid_q |-> retire_q[retire_entry_q] &&
                   hdr_update_q.key == key_q[retire_entry_q]);
  a_free_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_wr_valid_i && !free_wr_ready_o |=> free_wr_valid_i && $stable(
      free_wr_i
  ));
  a_free_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_b_valid_o |-> free_open_q != '0);
  a_no_poison_compact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_now && compact_q[b_entry] |-> !b_is_poison);
`endif

endmodule
