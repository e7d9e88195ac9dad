// Commit decision of the signature cache: offset plans, compare, tally and header completion.
module skf_sig_decide #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumRegions = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [skf_pkg::POOL_PAGES_W-1:0] pool_pages_i,
    // old header and new lengths for the offset plans
    input logic hdr_beat_valid_i,
    input logic [skf_pkg::AB_IDX_W-1:0] hdr_beat_ab_i,
    input skf_pkg::skf_hdr_t hdr_beat_i,
    input logic enc_len_valid_i,
    input logic [skf_pkg::AB_IDX_W-1:0] enc_len_ab_i,
    input logic [skf_pkg::NUM_TILES-1:0][skf_pkg::LEN_W-1:0] enc_len_i,  // new record lengths
    output logic hdr_plan_valid_o,
    output logic [skf_pkg::AB_IDX_W-1:0] hdr_plan_ab_o,
    output logic enc_plan_valid_o,
    output logic [skf_pkg::AB_IDX_W-1:0] enc_plan_ab_o,
    // slot state by buffer
    input skf_pkg::skf_sb_fmt_t [NumAb-1:0] slot_sb_fmt_i,
    input logic [NumAb-1:0] slot_elim_en_i,
    input logic [NumAb-1:0] slot_tile_elim_i,
    input logic [NumAb-1:0] slot_compact_i,
    input logic [NumAb-1:0][skf_pkg::EPOCH_W-1:0] slot_epoch_i,
    input logic [NumAb-1:0][skf_pkg::PAGE_W-1:0] slot_body_page_i,
    input logic [NumAb-1:0][NumRegions-1:0][skf_pkg::ADDR_W-1:0] slot_body_addr_i,
    input logic [NumAb-1:0] slot_merged_i,
    input logic [NumAb-1:0] slot_prefetch_err_i,
    input logic [NumAb-1:0] slot_hdr_err_i,
    input logic [NumAb-1:0] slot_hdr_corrupt_i,
    input logic [NumAb-1:0] slot_hdr_fault_i,  // faults 1 to 7, corrupt included
    input logic [NumAb-1:0] slot_hdr_match_i,
    input skf_pkg::skf_hdr_t [NumAb-1:0] slot_old_hdr_i,
    input logic [NumAb-1:0][skf_pkg::CRC_W-1:0] slot_old_digest_i,
    input logic [NumAb-1:0][skf_pkg::SIG_BEATS-1:0][skf_pkg::DATA_W-1:0] slot_old_sig_i,
    input logic [NumAb-1:0][skf_pkg::SIG_BEATS-1:0][skf_pkg::DATA_W-1:0] slot_new_sig_i,
    input skf_pkg::skf_enc_result_t [NumAb-1:0] slot_enc_i,
    // head of the encode order, prefetched and planned
    input logic issue_valid_i,
    input logic [skf_pkg::AB_IDX_W-1:0] issue_ab_i,
    output logic issue_ready_o,
    // block allocation of compacted full commits
    output skf_pkg::skf_alloc_req_t alloc_o,
    output logic alloc_valid_o,
    input logic alloc_ready_i,
    input skf_pkg::skf_alloc_rsp_t alloc_rsp_i,
    // decision with its completed header
    output logic commit_valid_o,
    input logic commit_ready_i,
    output logic [skf_pkg::AB_IDX_W-1:0] commit_ab_o,
    output logic commit_eliminate_o,
    output logic commit_partial_o,
    output logic [skf_pkg::NUM_TILES-1:0] commit_changed_o,
    output logic [skf_pkg::NUM_TILES-1:0][skf_pkg::SB_OFS_W-1:0] commit_packed_offset_o,
    output logic [skf_pkg::NUM_TILES-1:0][skf_pkg::SB_OFS_W-1:0] commit_tile_offset_o,
    output logic [skf_pkg::ADDR_W-1:0] commit_body_addr_o,
    output logic [skf_pkg::BEATS_W-1:0] commit_body_beats_o,
    output skf_pkg::skf_hdr_t commit_hdr_o,
    output logic commit_poison_o,
    output logic commit_alloc_o,
    output logic commit_alloc_fail_o,
    output skf_pkg::skf_block_t commit_new_block_o,
    output logic commit_free_old_o,
    output logic commit_leak_old_o,
    output skf_pkg::skf_block_t commit_old_block_o
);

  import skf_pkg::*;

  localparam int unsigned MaxRuns = cfg_field(Cfg, CfgMaxRuns);
  localparam int unsigned SigBytes = SIG_BEATS * BEAT_BYTES;
  localparam int unsigned GroupTiles = 4;  // tiles per group of the offset scan
  localparam int unsigned NumGroups = NUM_TILES / GroupTiles;
  localparam int unsigned InnerW = LEN_W + 2;  // offset inside a group or group total, up to 512
  localparam int unsigned SumW = SB_OFS_W + 1;  // sum of all sixteen lengths, up to 2048
  localparam int unsigned TileBeatsW = 3;  // beats of one tile burst, up to 5
  localparam int unsigned RunsW = 5;

  typedef logic [AB_IDX_W-1:0] ab_index_t;
  typedef logic [NUM_TILES-1:0][LEN_W-1:0] tile_lens_t;
  typedef logic [NUM_TILES-1:0][SB_OFS_W-1:0] tile_offsets_t;
  typedef logic [NUM_TILES-1:0][TileBeatsW-1:0] tile_beats_t;

  // First half of a length prefix sum: offsets inside groups of four tiles, and group totals
  typedef struct packed {
    logic [NUM_TILES-1:0][InnerW-1:0] inner;
    logic [NumGroups-1:0][InnerW-1:0] total;
  } len_scan_t;

  typedef struct packed {
    logic [SumW-1:0] total;
    tile_offsets_t   offset;
  } len_prefix_t;

  // LENGTH PREFIX SUMS
  // Two stages of at most three dependent 11-bit adds, written as trees so that no add chain
  // runs over all sixteen tiles. Struct members are copied to plain arrays before they are
  // indexed by a loop variable, which Icarus Verilog needs.
  function automatic len_scan_t scan_groups(tile_lens_t len);
    len_scan_t scan;
    logic [NUM_TILES-1:0][InnerW-1:0] inner;
    logic [NumGroups-1:0][InnerW-1:0] total;
    logic [InnerW-1:0] low_pair;
    logic [InnerW-1:0] high_pair;
    for (int group = 0; group < NumGroups; group++) begin
      low_pair = InnerW'(len[GroupTiles*group]) + InnerW'(len[GroupTiles*group+1]);
      high_pair = InnerW'(len[GroupTiles*group+2]) + InnerW'(len[GroupTiles*group+3]);
      inner[GroupTiles*group] = '0;
      inner[GroupTiles*group+1] = InnerW'(len[GroupTiles*group]);
      inner[GroupTiles*group+2] = low_pair;
      inner[GroupTiles*group+3] = low_pair + InnerW'(len[GroupTiles*group+2]);
      total[group] = low_pair + high_pair;
    end
    scan.inner = inner;
    scan.total = total;
    return scan;
  endfunction

  function automatic len_prefix_t scan_offsets(len_scan_t scan);
    len_prefix_t prefix;
    logic [NUM_TILES-1:0][InnerW-1:0] inner;
    logic [NumGroups-1:0][InnerW-1:0] total;
    tile_offsets_t offset;
    logic [NumGroups:0][SumW-1:0] base;
    logic [SumW-1:0] first_pair;
    inner = scan.inner;
    total = scan.total;
    first_pair = SumW'(total[0]) + SumW'(total[1]);
    base[0] = '0;
    base[1] = SumW'(total[0]);
    base[2] = first_pair;
    base[3] = first_pair + SumW'(total[2]);
    base[4] = first_pair + (SumW'(total[2]) + SumW'(total[3]));
    for (int group = 0; group < NumGroups; group++) begin
      for (int tile = 0; tile < GroupTiles; tile++) begin
        offset[GroupTiles*group+tile] =
            SB_OFS_W'(base[group] + SumW'(inner[GroupTiles*group+tile]));
      end
    end
    prefix.offset = offset;
    prefix.total  = base[NumGroups];
    return prefix;
  endfunction

  // Beats of each tile burst, ceil((O_t + R_t) / 32) - floor(O_t / 32)
  function automatic tile_beats_t burst_beats(len_prefix_t prefix);
    tile_beats_t beats;
    tile_offsets_t offset;
    logic [NUM_TILES:0][SumW-1:0] bound;
    logic [SumW-1:0] tile_end;
    logic [SumW-1:0] last_beat;
    offset = prefix.offset;
    for (int tile = 0; tile < NUM_TILES; tile++) bound[tile] = SumW'(offset[tile]);
    bound[NUM_TILES] = prefix.total;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tile_end = bound[tile+1];
      last_beat = (tile_end >> BEAT_SHIFT) + SumW'(tile_end[BEAT_SHIFT-1:0] != '0);
      beats[tile] = TileBeatsW'(last_beat - (bound[tile] >> BEAT_SHIFT));
    end
    return beats;
  endfunction

  // Sum of sixteen small terms as a four-level tree
  function automatic logic [BEATS_W-1:0] tree_sum(tile_beats_t term);
    logic [7:0][  TileBeatsW:0] level1;
    logic [3:0][TileBeatsW+1:0] level2;
    logic [1:0][TileBeatsW+2:0] level3;
    for (int index = 0; index < 8; index++) begin
      level1[index] = (TileBeatsW + 1)'(term[2*index]) + (TileBeatsW + 1)'(term[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      level2[index] = (TileBeatsW + 2)'(level1[2*index]) + (TileBeatsW + 2)'(level1[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      level3[index] = (TileBeatsW + 3)'(level2[2*index]) + (TileBeatsW + 3)'(level2[2*index+1]);
    end
    return BEATS_W'(level3[0]) + BEATS_W'(level3[1]);
  endfunction

  // OFFSET PLANS
  logic hdr_scan_valid_q;
  ab_index_t hdr_scan_ab_q;
  len_scan_t hdr_scan_q;
  logic hdr_prefix_valid_q;
  ab_index_t hdr_prefix_ab_q;
  len_prefix_t hdr_prefix_q;
  logic enc_scan_valid_q;
  ab_index_t enc_scan_ab_q;
  len_scan_t enc_scan_q;
  len_prefix_t enc_prefix;
  tile_offsets_t [NumAb-1:0] tile_offset_q;  // O_t of the old header
  tile_beats_t [NumAb-1:0] tile_beats_q;  // tile burst beats at O_t
  tile_offsets_t [NumAb-1:0] packed_offset_q;  // P_t of the new records

  // BLOCK CHECK
  skf_block_t hdr_beat_block;
  logic hdr_beat_range_fault;  // class above 9, past the pool end or across 4 KB
  logic hdr_beat_place_fault;  // body page or region
  logic hdr_scan_check_q;  // compressed header of a compacted surface
  logic hdr_scan_fault_q;  // class, pool range, 4 KB crossing, body page or region
  logic [BEATS_W-1:0] hdr_scan_class_beats_q;
  logic hdr_prefix_check_q;
  logic hdr_prefix_fault_q;
  logic [BEATS_W-1:0] hdr_prefix_class_beats_q;
  logic hdr_prefix_short;
  logic [NumAb-1:0] block_fault_q;  // fault 8 of the old header

  // PIPELINE CONTROL
  logic issue;
  logic compare_free;
  logic compare_advance;
  logic tally_free;
  logic tally_advance;
  logic decision_free;
  logic decision_advance;
  logic commit_free;

  // compare stage, from the issued buffer
  logic [CRC_W-1:0] new_digest_raw;
  logic [NUM_TILES-1:0] head_changed;
  logic [NUM_TILES-1:0] head_fits;
  logic crc_equal;
  logic digest_equal;
  logic head_trust;
  logic head_eliminate;
  logic compare_valid_q;
  ab_index_t compare_ab_q;
  logic compare_eliminate_q;
  logic compare_trust_q;
  logic [NUM_TILES-1:0] compare_changed_q;
  logic [NUM_TILES-1:0] compare_fits_q;
  logic [CRC_W-1:0] compare_digest_q;

  // tally stage: runs, beats, placement
  skf_hdr_t tally_old;
  skf_region_t tally_old_region;
  skf_region_t tally_free_region;
  logic [NUM_TILES-1:0] tally_delta;
  tile_beats_t tally_edges;
  tile_beats_t tally_terms;
  logic tally_fit;
  logic tally_candidate;
  logic tally_region_lost;
  skf_region_t tally_full_region;
  logic tally_valid_q;
  ab_index_t tally_ab_q;
  logic tally_eliminate_q;
  logic tally_candidate_q;
  logic [NUM_TILES-1:0] tally_changed_q;
  logic [NUM_TILES-1:0] tally_delta_q;
  logic [RunsW-1:0] tally_runs_q;
  logic [BEATS_W-1:0] tally_beats_q;
  skf_region_t tally_region_q;
  logic [CRC_W-1:0] tally_digest_q;
  logic compare_alloc;
  logic tally_alloc_q;  // compacted full commit with a body: takes a block
  skf_class_t tally_class_q;
  logic tally_granted_q;  // block taken, tally waits for the decision stage
  skf_alloc_rsp_t tally_rsp_q;
  logic tally_alloc_done;
  logic alloc_take;

  // decision stage
  logic [LEN_W:0] head_tile_bytes;
  logic [NUM_TILES-1:0] head_old_raw;
  skf_region_t head_old_region;
  logic [NUM_TILES-1:0] head_raw;
  logic [NUM_TILES-1:0] head_new_raw;
  logic head_partial;
  logic decision_valid_q;
  ab_index_t decision_ab_q;
  logic decision_eliminate_q;
  logic decision_partial_q;
  logic [NUM_TILES-1:0] decision_changed_q;
  logic [NUM_TILES-1:0] decision_delta_q;
  logic [NUM_TILES-1:0] decision_raw_q;
  logic [BEATS_W-1:0] decision_beats_q;
  skf_region_t decision_region_q;
  logic [CRC_W-1:0] decision_digest_q;
  logic decision_alloc_q;
  logic decision_alloc_ok_q;
  skf_block_t decision_block_q;  // zero unless a block was taken

  // header completion
  skf_hdr_t new_fields;
  logic [15:0] new_check;
  logic [ADDR_W-1:0] decision_body_address;
  logic [ADDR_W-1:0] decision_pool_address;
  logic commit_valid_q;
  ab_index_t commit_ab_q;
  logic commit_eliminate_q;
  logic commit_partial_q;
  logic [NUM_TILES-1:0] commit_changed_q;
  logic [BEATS_W-1:0] commit_body_beats_q;
  logic [ADDR_W-1:0] commit_body_addr_q;
  skf_hdr_t commit_hdr_q;
  logic decision_compact;
  logic decision_written;
  logic decision_old_fault;
  logic decision_old_named;  // old header good and compressed: it names a block
  logic decision_free_old;
  logic commit_poison_q;
  logic commit_alloc_q;
  logic commit_alloc_fail_q;
  skf_block_t commit_new_block_q;
  logic commit_free_old_q;
  logic commit_leak_old_q;
  skf_block_t commit_old_block_q;

  // OFFSET PLANS
  // Reservation offsets and tile burst beats are written three cycles after the old header
  // lengths, and packed offsets two cycles after the encoder result. The decision waits for both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_scan_valid_q   <= 1'b0;
      hdr_prefix_valid_q <= 1'b0;
      enc_scan_valid_q   <= 1'b0;
    end else begin
      hdr_scan_valid_q   <= hdr_beat_valid_i;
      hdr_prefix_valid_q <= hdr_scan_valid_q;
      enc_scan_valid_q   <= enc_len_valid_i;
    end
  end

  assign enc_prefix = scan_offsets(enc_scan_q);

  always_ff @(posedge clk_i) begin
    if (hdr_beat_valid_i) begin
      hdr_scan_ab_q <= hdr_beat_ab_i;
      hdr_scan_q    <= scan_groups(hdr_beat_i.len);
    end
    if (hdr_scan_valid_q) begin
      hdr_prefix_ab_q <= hdr_scan_ab_q;
      hdr_prefix_q    <= scan_offsets(hdr_scan_q);
    end
    if (hdr_prefix_valid_q) begin
      tile_offset_q[hdr_prefix_ab_q] <= hdr_prefix_q.offset;
      tile_beats_q[hdr_prefix_ab_q]  <= burst_beats(hdr_prefix_q);
    end
    if (enc_len_valid_i) begin
      enc_scan_ab_q <= enc_len_ab_i;
      enc_scan_q    <= scan_groups(enc_len_i);
    end
    if (enc_scan_valid_q) begin
      packed_offset_q[enc_scan_ab_q] <= enc_prefix.offset;
    end
  end

  // BLOCK CHECK
  // Fault 8 of a compacted compressed header is formed beside the offset plan, so the class is
  // compared with the length sum of the plan and no second adder tree is needed. The slot's body
  // page is the pool base page on a compacted surface.
  assign hdr_beat_block = hdr_block(hdr_beat_i);
  assign hdr_beat_range_fault = block_fault(hdr_beat_block, pool_pages_i);
  assign hdr_beat_place_fault = (hdr_beat_i.body_page != slot_body_page_i[hdr_beat_ab_i]) ||
      hdr_beat_i.region_hi || hdr_beat_i.half;
  assign hdr_prefix_short = hdr_prefix_q.total > (SumW'(hdr_prefix_class_beats_q) << BEAT_SHIFT);

  always_ff @(posedge clk_i) begin
    if (hdr_beat_valid_i) begin
      hdr_scan_check_q <= slot_compact_i[hdr_beat_ab_i] && (hdr_beat_i.mode == MODE_COMP);
      hdr_scan_fault_q <= hdr_beat_range_fault || hdr_beat_place_fault;
      hdr_scan_class_beats_q <= class_beats(hdr_beat_block.block_class);
    end
    if (hdr_scan_valid_q) begin
      hdr_prefix_check_q <= hdr_scan_check_q;
      hdr_prefix_fault_q <= hdr_scan_fault_q;
      hdr_prefix_class_beats_q <= hdr_scan_class_beats_q;
    end
    if (hdr_prefix_valid_q) begin
      block_fault_q[hdr_prefix_ab_q] <= hdr_prefix_check_q &&
          (hdr_prefix_fault_q || hdr_prefix_short);
    end
  end

  assign hdr_plan_valid_o = hdr_prefix_valid_q;
  assign hdr_plan_ab_o = hdr_prefix_ab_q;
  assign enc_plan_valid_o = enc_scan_valid_q;
  assign enc_plan_ab_o = enc_scan_ab_q;

  // DECISION
  // Four registered stages: compare, tally, decision and header completion. Each stage reads the
  // slot arrays by its own buffer number, because a slot stays put until its commit handshake.
  assign commit_free = !commit_valid_q || commit_ready_i;
  assign decision_advance = decision_valid_q && commit_free;
  assign decision_free = !decision_valid_q || decision_advance;
  assign tally_advance = tally_valid_q && decision_free && tally_alloc_done;
  assign tally_free = !tally_valid_q || tally_advance;
  assign compare_advance = compare_valid_q && tally_free;
  assign compare_free = !compare_valid_q || compare_advance;
  assign issue_ready_o = compare_free;
  assign issue = issue_valid_i && compare_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q  <= 1'b0;
      tally_valid_q    <= 1'b0;
      decision_valid_q <= 1'b0;
    end else begin
      if (compare_free) compare_valid_q <= issue;
      if (tally_free) tally_valid_q <= compare_valid_q;
      if (decision_free) decision_valid_q <= tally_advance;
    end
  end

  // compare
  skf_crc32 #(
      .Bytes(SigBytes)
  ) u_new_digest (
      .crc_i ('1),
      .data_i(slot_new_sig_i[issue_ab_i]),
      .crc_o (new_digest_raw)
  );

  always_comb begin
    logic [SIG_BEATS*DATA_W-1:0] new_sig;
    logic [SIG_BEATS*DATA_W-1:0] old_sig;
    tile_lens_t new_len;
    tile_lens_t reserved;
    new_sig  = slot_new_sig_i[issue_ab_i];
    old_sig  = slot_old_sig_i[issue_ab_i];
    new_len  = slot_enc_i[issue_ab_i].len;
    reserved = slot_old_hdr_i[issue_ab_i].len;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      head_changed[tile] = (new_sig[CRC_W*tile+:CRC_W] != old_sig[CRC_W*tile+:CRC_W]);
      head_fits[tile] = (new_len[tile] <= reserved[tile]);
    end
  end

  assign crc_equal = (head_changed == '0);
  assign digest_equal = (slot_old_digest_i[issue_ab_i] == hdr_digest(slot_old_hdr_i[issue_ab_i]));
  assign head_trust = !slot_prefetch_err_i[issue_ab_i] && slot_hdr_match_i[issue_ab_i] &&
      !block_fault_q[issue_ab_i] && digest_equal;
  assign head_eliminate = !slot_merged_i[issue_ab_i] && slot_elim_en_i[issue_ab_i] && head_trust &&
      crc_equal;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      compare_ab_q        <= issue_ab_i;
      compare_eliminate_q <= head_eliminate;
      compare_trust_q     <= head_trust;
      compare_changed_q   <= head_changed;
      compare_fits_q      <= head_fits;
      compare_digest_q    <= ~new_digest_raw;
    end
  end

  // tally
  assign tally_old = slot_old_hdr_i[compare_ab_q];
  assign tally_old_region = hdr_region(tally_old);
  assign tally_free_region = region_free(tally_old_region);
  assign tally_delta = hdr_delta(tally_old) ^ compare_changed_q;

  always_comb begin
    tile_beats_t beats;
    beats = tile_beats_q[compare_ab_q];
    tally_edges[0] = '0;
    for (int tile = 1; tile < NUM_TILES; tile++) begin
      tally_edges[tile] = TileBeatsW'(tally_delta[tile] != tally_delta[tile-1]);
    end
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tally_terms[tile] = compare_changed_q[tile] ? beats[tile] : '0;
    end
  end

  assign tally_fit = ((compare_fits_q | ~compare_changed_q) == '1);
  assign tally_candidate = slot_tile_elim_i[compare_ab_q] && slot_elim_en_i[compare_ab_q] &&
      compare_trust_q && (tally_old.mode == MODE_COMP) && !slot_enc_i[compare_ab_q].solid &&
      (compare_changed_q != '0) && tally_fit;

  // A corrupt or unread old header names no live region, so the full body goes to region 0 (the
  // poisoned header goes ahead of it when the read failed).
  assign tally_region_lost = slot_hdr_corrupt_i[compare_ab_q] || slot_hdr_err_i[compare_ab_q] ||
      (slot_tile_elim_i[compare_ab_q] && (tally_old_region == 2'd3));
  assign compare_alloc = slot_compact_i[compare_ab_q] && !compare_eliminate_q &&
      !slot_enc_i[compare_ab_q].solid;

  assign tally_full_region = (tally_region_lost || slot_compact_i[compare_ab_q]) ? 2'd0 :
      slot_tile_elim_i[compare_ab_q] ? tally_free_region : {1'b0, !tally_old.half};

  always_ff @(posedge clk_i) begin
    if (compare_advance) begin
      tally_ab_q        <= compare_ab_q;
      tally_eliminate_q <= compare_eliminate_q;
      tally_candidate_q <= tally_candidate;
      tally_changed_q   <= compare_changed_q;
      tally_delta_q     <= tally_delta;
      tally_runs_q      <= RunsW'(tree_sum(tally_edges)) + RunsW'(1);
      tally_beats_q     <= tree_sum(tally_terms);
      tally_region_q    <= tally_full_region;
      tally_digest_q    <= compare_digest_q;
      tally_alloc_q     <= compare_alloc;
      tally_class_q     <= beats_class(slot_enc_i[compare_ab_q].body_beats);
    end
  end

  // block allocation
  // The request is held from a register until the pool takes it, also while the decision stage
  // is stalled by the commit handshake. The response is registered in the tally stage and moves
  // on a cycle later, so the pool's ready does not reach the stall chain and the issue logic.
  assign alloc_valid_o = tally_valid_q && tally_alloc_q && !tally_granted_q;
  assign alloc_o.min_class = tally_class_q;
  assign alloc_take = alloc_valid_o && alloc_ready_i;
  assign tally_alloc_done = !tally_alloc_q || tally_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_granted_q <= 1'b0;
    end else if (tally_advance) begin
      tally_granted_q <= 1'b0;
    end else if (alloc_take) begin
      tally_granted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) tally_rsp_q <= alloc_rsp_i;
  end

  // decision
  assign head_partial = tally_candidate_q && (32'(tally_runs_q) <= MaxRuns) &&
      (tally_beats_q < slot_enc_i[tally_ab_q].body_beats);
  assign head_tile_bytes = sb_tile_bytes(slot_sb_fmt_i[tally_ab_q]);
  assign head_old_raw = hdr_raw(slot_old_hdr_i[tally_ab_q]);
  assign head_old_region = hdr_region(slot_old_hdr_i[tally_ab_q]);
  assign head_raw = head_partial ?
      (head_old_raw & ~tally_changed_q) | (head_new_raw & tally_changed_q) : head_new_raw;

  always_comb begin
    tile_lens_t new_len;
    new_len = slot_enc_i[tally_ab_q].len;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      head_new_raw[tile] = ({1'b0, new_len[tile]} == head_tile_bytes);
    end
  end

  // A full or solid commit rewrites every tile, so its changed mask is all ones.
  always_ff @(posedge clk_i) begin
    if (tally_advance) begin
      decision_ab_q        <= tally_ab_q;
      decision_eliminate_q <= tally_eliminate_q;
      decision_partial_q   <= head_partial;
      decision_changed_q   <= head_partial ? tally_changed_q : {NUM_TILES{!tally_eliminate_q}};
      decision_delta_q     <= head_partial ? tally_delta_q : '0;
      decision_raw_q       <= head_raw;
      decision_beats_q     <= head_partial ? tally_beats_q : slot_enc_i[tally_ab_q].body_beats;
      decision_region_q    <= head_partial ? head_old_region : tally_region_q;
      decision_digest_q    <= tally_digest_q;
      decision_alloc_q     <= tally_alloc_q;
      decision_alloc_ok_q  <= tally_alloc_q && tally_rsp_q.ok;
      decision_block_q     <= (tally_alloc_q && tally_rsp_q.ok) ? tally_rsp_q.block : '0;
    end
  end

  // HEADER COMPLETION
  always_comb begin
    new_fields           = '0;
    new_fields.mode      = slot_enc_i[decision_ab_q].solid ? MODE_SOLID : MODE_COMP;
    new_fields.format    = slot_sb_fmt_i[decision_ab_q].format;
    new_fields.plane     = slot_sb_fmt_i[decision_ab_q].plane;
    new_fields.sig_valid = 1'b1;
    new_fields.half      = decision_region_q[0];
    new_fields.region_hi = decision_region_q[1];
    new_fields.layout    = slot_tile_elim_i[decision_ab_q];
    new_fields.compact   = decision_compact;
    new_fields.epoch     = slot_epoch_i[decision_ab_q];
    new_fields.body_page = slot_body_page_i[decision_ab_q];
    if (slot_enc_i[decision_ab_q].solid) begin
      new_fields.len[3:0] = decision_digest_q;
      new_fields.colour   = slot_enc_i[decision_ab_q].colour;
    end else begin
      new_fields.len = decision_partial_q ? slot_old_hdr_i[decision_ab_q].len :
          slot_enc_i[decision_ab_q].len;
      // masks are zero in a two-region header, and a compacted one holds the block instead
      if (decision_compact) begin
        new_fields.colour = {decision_block_q, decision_digest_q};
      end else begin
        new_fields.colour = slot_tile_elim_i[decision_ab_q] ?
            {decision_raw_q, decision_delta_q, decision_digest_q} :
            COLOUR_W'(decision_digest_q);
      end
    end
  end

  assign new_check = hdr_check_code(new_fields);

  // A partial commit names region 0 of the slot, and its tile bursts add their own region.
  always_comb begin
    logic [NumRegions-1:0][ADDR_W-1:0] addresses;
    skf_region_t region;
    addresses = slot_body_addr_i[decision_ab_q];
    region = decision_partial_q ? 2'd0 : decision_region_q;
    decision_body_address = decision_compact ? decision_pool_address : addresses[region];
  end

  assign decision_pool_address = pool_block_addr(
      slot_body_page_i[decision_ab_q], decision_block_q.offset
  );

  // pool requests of the commit
  // A compacted surface writes no poisoned header, because a new block is named by no header.
  // A failed allocation writes nothing, so the old block is neither freed nor counted.
  assign decision_compact = slot_compact_i[decision_ab_q];
  assign decision_written = !decision_eliminate_q && !(decision_alloc_q && !decision_alloc_ok_q);
  assign decision_old_fault = slot_hdr_err_i[decision_ab_q] || slot_hdr_fault_i[decision_ab_q] ||
      block_fault_q[decision_ab_q];
  assign decision_old_named = !decision_old_fault &&
      (slot_old_hdr_i[decision_ab_q].mode == MODE_COMP);
  assign decision_free_old = decision_compact && decision_written && decision_old_named;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else if (commit_free) begin
      commit_valid_q <= decision_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_advance) begin
      commit_ab_q         <= decision_ab_q;
      commit_eliminate_q  <= decision_eliminate_q;
      commit_partial_q    <= decision_partial_q;
      commit_changed_q    <= decision_changed_q;
      commit_body_beats_q <= slot_enc_i[decision_ab_q].solid ? '0 : decision_beats_q;
      commit_body_addr_q  <= decision_body_address;
      commit_hdr_q        <= new_fields;
      commit_hdr_q.check  <= new_check;
      commit_poison_q     <= slot_hdr_err_i[decision_ab_q] && !decision_compact;
      commit_alloc_q      <= decision_alloc_ok_q;
      commit_alloc_fail_q <= decision_alloc_q && !decision_alloc_ok_q;
      commit_new_block_q  <= decision_block_q;
      commit_free_old_q   <= decision_free_old;
      commit_leak_old_q   <= decision_compact && decision_written && decision_old_fault;
      commit_old_block_q  <= decision_free_old ? hdr_block(slot_old_hdr_i[decision_ab_q]) : '0;
    end
  end


  // DECISION OUTPUT
  // Offsets stay in the slot until the handshake, because no plan of the buffer is written
  // before its next prefetch. A full commit places its records packed, at P_t.
  assign commit_valid_o = commit_valid_q;
  assign commit_ab_o = commit_ab_q;
  assign commit_eliminate_o = commit_eliminate_q;
  assign commit_partial_o = commit_partial_q;
  assign commit_changed_o = commit_changed_q;
  assign commit_packed_offset_o = packed_offset_q[commit_ab_q];
  assign commit_tile_offset_o = commit_partial_q ? tile_offset_q[commit_ab_q] :
      packed_offset_q[commit_ab_q];
  assign commit_body_addr_o = commit_body_addr_q;
  assign commit_body_beats_o = commit_body_beats_q;
  assign commit_hdr_o = commit_hdr_q;
  assign commit_poison_o = commit_poison_q;
  assign commit_alloc_o = commit_alloc_q;
  assign commit_alloc_fail_o = commit_alloc_fail_q;
  assign commit_new_block_o = commit_new_block_q;
  assign commit_free_old_o = commit_free_old_q;
  assign commit_leak_old_o = commit_leak_old_q;
  assign commit_old_block_o = commit_old_block_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_packed_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_scan_valid_q && !slot_enc_i[enc_scan_ab_q].solid |->
                   ((enc_prefix.total + SumW'(BEAT_BYTES - 1)) >> BEAT_SHIFT) ==
                   SumW'(slot_enc_i[enc_scan_ab_q].body_beats));

  // issue and decision handshakes
  logic [NumAb-1:0] stage_slots;  // buffers held by the four stages

  always_comb begin
    stage_slots = '0;
    if (compare_valid_q) stage_slots[compare_ab_q] = 1'b1;
    if (tally_valid_q) stage_slots[tally_ab_q] = 1'b1;
    if (decision_valid_q) stage_slots[decision_ab_q] = 1'b1;
    if (commit_valid_q) stage_slots[commit_ab_q] = 1'b1;
  end

  a_issue_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_i && !issue_ready_o |=> issue_valid_i && $stable(
      issue_ab_i
  ));
  a_stage_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(compare_valid_q) + 32'(tally_valid_q) + 32'(decision_valid_q) +
                   32'(commit_valid_q) == 32'($countones(
      stage_slots
  )));
  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_i |-> !stage_slots[issue_ab_i]);
  a_hdr_plan_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_beat_valid_i |-> !stage_slots[hdr_beat_ab_i]);
  a_enc_plan_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_len_valid_i |-> !stage_slots[enc_len_ab_i]);
  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      {
        commit_ab_o,
        commit_eliminate_o,
        commit_partial_o,
        commit_changed_o,
        commit_packed_offset_o,
        commit_tile_offset_o,
        commit_body_addr_o,
        commit_body_beats_o,
        commit_hdr_o,
        commit_poison_o,
        commit_alloc_o,
        commit_alloc_fail_o,
        commit_new_block_o,
        commit_free_old_o,
        commit_leak_old_o,
        commit_old_block_o
      }
  ));
  a_commit_changed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o |-> commit_eliminate_o ? (commit_changed_o == '0) :
                   commit_partial_o ? (commit_changed_o != '0) : (commit_changed_o == '1));

  // compacted surfaces
  a_tile_elim_effective :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_i |-> !(slot_tile_elim_i[issue_ab_i] && slot_compact_i[issue_ab_i]));

  // The package function truncates a length sum above 4064 bytes, which only a header with
  // lengths beyond every tile size (fault 4) can reach, so those headers are left out.
  logic block_fault_expect;
  logic hdr_beat_lengths_legal;
  logic commit_block_fits;

  always_comb begin
    tile_lens_t lengths;
    lengths = hdr_beat_i.len;
    hdr_beat_lengths_legal = 1'b1;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (32'(lengths[tile]) > TILE_BYTES_MAX) hdr_beat_lengths_legal = 1'b0;
    end
  end

  assign block_fault_expect = slot_compact_i[hdr_beat_ab_i] &&
      (hdr_beat_i.mode == MODE_COMP) && hdr_block_fault(
      hdr_beat_i, slot_body_page_i[hdr_beat_ab_i], pool_pages_i
  );

  assign commit_block_fits = !block_fault(
      commit_new_block_o, pool_pages_i
  ) && (class_beats(
      commit_new_block_o.block_class
  ) >= commit_body_beats_o);

  a_block_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_beat_valid_i && hdr_beat_lengths_legal |-> ##3
                   block_fault_q[$past(
      hdr_beat_ab_i, 3
  )] == $past(
      block_fault_expect, 3
  ));
  a_commit_pool_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o && !slot_compact_i[commit_ab_o] |->
                   !commit_alloc_o && !commit_alloc_fail_o && !commit_free_old_o &&
                   !commit_leak_old_o && !commit_hdr_o.compact);
  a_commit_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o && slot_compact_i[commit_ab_o] |->
                   (commit_alloc_o || commit_alloc_fail_o) ==
                   (!commit_eliminate_o && !slot_enc_i[commit_ab_o].solid));
  a_commit_compact_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o && slot_compact_i[commit_ab_o] |->
                   !commit_poison_o && !commit_partial_o && !commit_hdr_o.region_hi &&
                   !commit_hdr_o.half && !commit_hdr_o.layout &&
                   !(commit_free_old_o && commit_leak_old_o));
  a_commit_block_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_o && commit_alloc_o |-> commit_block_fits);

  // allocation handshake
  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(
      alloc_o
  ));
  a_alloc_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_o |-> alloc_o.min_class < CLASS_W'(NUM_CLASSES));
  a_alloc_rsp_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_o && alloc_ready_i && alloc_rsp_i.ok |->
                   (alloc_rsp_i.block.block_class >= alloc_o.min_class) &&
                   (alloc_rsp_i.block.block_class < CLASS_W'(NUM_CLASSES)));
  a_region_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decision_valid_q && !decision_partial_q |->
                   decision_region_q < REGION_W'(NumRegions));
`endif

endmodule
