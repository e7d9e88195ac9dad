// Header cache with MSHRs, header checks, body fetch in job order and decoder job issue.
module skf_hdr_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    parameter bit Texture = 1'b0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    // verilator lint_off UNUSEDSIGNAL
    // The ring settings belong to the pool unit. Reads need the pool base and size only.
    input  skf_pkg::skf_pool_cfg_t                           pool_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     [                  7:0] fetch_lead_i,
    input  logic                                             flush_i,
    input  logic                     [skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output skf_pkg::skf_hdr_error_t                          hdr_err_o,
    output logic                                             hdr_err_valid_o,
    output logic                                             rd_err_o,
    output logic                                             idle_o,
    // lookups from newly allocated slots
    input  skf_pkg::skf_lookup_t                             lookup_i,
    input  logic                                             lookup_valid_i,
    output logic                                             lookup_ready_o,
    // merges of partial assembly buffers
    input  skf_pkg::skf_merge_req_t                          merge_req_i,
    input  logic                                             merge_req_valid_i,
    output logic                                             merge_req_ready_o,
    // header fetch (class HDR) and body fetch (class BODY) on the master
    output skf_pkg::skf_axi_mst_ax_t                         hdr_ar_o,
    output logic                                             hdr_ar_valid_o,
    input  logic                                             hdr_ar_ready_i,
    input  skf_pkg::skf_axi_mst_r_t                          hdr_r_i,
    input  logic                                             hdr_r_valid_i,
    output skf_pkg::skf_axi_mst_ax_t                         body_ar_o,
    output logic                                             body_ar_valid_o,
    input  logic                                             body_ar_ready_i,
    // decoder jobs and body FIFO accounting
    output skf_pkg::skf_dec_job_t                            job_o,
    output logic                                             job_valid_o,
    input  logic                                             job_ready_i,
    input  logic                                             body_pop_i,
    input  logic                                             dec_beat_i,
    // header written by a commit
    input  skf_pkg::skf_hdr_update_t                         hdr_update_i,
    input  logic                                             hdr_update_valid_i
);

  import skf_pkg::*;

  localparam int unsigned PrefixW = LEN_W + 2;
  localparam int unsigned OffsetW = SB_OFS_W + 1;
  localparam int unsigned RankW = RUN_IDX_W;

  // header under check: from a cache hit, an MSHR fill or a merge
  typedef struct packed {
    skf_hdr_t hdr;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic to_ab;
    logic [DEST_IDX_W-1:0] dest;
    logic fetch_err;
    logic [NUM_TILES-1:0] tile_mask;
  } check_in_t;

  // TAGS, LINES AND MSHRS
  skf_lookup_t hit;
  skf_hdr_t hit_hdr;
  logic hit_valid;
  logic hit_grant;
  skf_lookup_t fill;
  skf_hdr_t fill_hdr;
  logic fill_err;
  logic fill_valid;
  logic fill_grant;
  logic tags_idle;

  skf_hdr_cache_tags #(
      .Cfg    (Cfg),
      .Texture(Texture)
  ) u_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .flush_i           (flush_i),
      .flush_mask_i      (flush_mask_i),
      .rd_err_o          (rd_err_o),
      .idle_o            (tags_idle),
      .lookup_i          (lookup_i),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ready_o    (lookup_ready_o),
      .hdr_ar_o          (hdr_ar_o),
      .hdr_ar_valid_o    (hdr_ar_valid_o),
      .hdr_ar_ready_i    (hdr_ar_ready_i),
      .hdr_r_i           (hdr_r_i),
      .hdr_r_valid_i     (hdr_r_valid_i),
      .hdr_update_i      (hdr_update_i),
      .hdr_update_valid_i(hdr_update_valid_i),
      .hit_o             (hit),
      .hit_hdr_o         (hit_hdr),
      .hit_valid_o       (hit_valid),
      .hit_ready_i       (hit_grant),
      .fill_o            (fill),
      .fill_hdr_o        (fill_hdr),
      .fill_err_o        (fill_err),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_grant)
  );

  // HIT AND FILL INPUTS
  check_in_t hit_check;
  check_in_t fill_check;

  always_comb begin
    hit_check           = '0;
    hit_check.hdr       = hit_hdr;
    hit_check.key       = hit.key;
    hit_check.sb_fmt    = hit.sb_fmt;
    hit_check.dest      = DEST_IDX_W'(hit.slot);
    hit_check.tile_mask = hit.tile_mask;
  end

  always_comb begin
    fill_check           = '0;
    fill_check.hdr       = fill_hdr;
    fill_check.key       = fill.key;
    fill_check.sb_fmt    = fill.sb_fmt;
    fill_check.dest      = DEST_IDX_W'(fill.slot);
    fill_check.fetch_err = fill_err;
    fill_check.tile_mask = fill.tile_mask;
  end

  // MERGE INPUT
  check_in_t merge_check;
  logic merge_grant;

  always_comb begin
    merge_check           = '0;
    merge_check.hdr       = merge_req_i.hdr;
    merge_check.key       = merge_req_i.key;
    merge_check.sb_fmt    = merge_req_i.sb_fmt;
    merge_check.to_ab     = 1'b1;
    merge_check.dest      = DEST_IDX_W'(merge_req_i.ab);
    merge_check.fetch_err = merge_req_i.hdr_err;
    merge_check.tile_mask = '1;
  end

  // The texture cache serves no write-side lookups, and its merge port is tied off.
  logic merge_valid;

  assign merge_valid = merge_req_valid_i && !Texture;
  assign merge_req_ready_o = merge_grant;

  // CHECK INPUT ARBITRATION
  logic [2:0] check_request;
  logic [2:0] check_grant;
  logic check_grant_valid;
  logic check_in_ready;
  check_in_t check_pick;

  assign check_request = {merge_valid, fill_valid, hit_valid};

  skf_rr_arb #(
      .NumReq(3)
  ) u_check_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (check_request),
      .accept_i(check_in_ready),
      .grant_o (check_grant),
      .grant_index_o(),
      .valid_o (check_grant_valid)
  );

  assign hit_grant   = check_grant[0] && check_in_ready;
  assign fill_grant  = check_grant[1] && check_in_ready;
  assign merge_grant = check_grant[2] && check_in_ready;

  always_comb begin
    unique case (1'b1)
      check_grant[0]: check_pick = hit_check;
      check_grant[1]: check_pick = fill_check;
      default: check_pick = merge_check;
    endcase
  end

  // CHECK STAGE 1: CHECK CODE, FIELD TESTS, BLOCK FIELDS, RUN BOUNDS, OFFSET SUMS IN GROUPS OF FOUR
  // Runs cover the masked tiles only. A two-region or compacted body is one run from the first
  // masked tile to the last, and a three-region body opens a run at every masked tile whose
  // predecessor is unmasked or lies in the other region. With all tiles masked this is the run
  // plan of the delta mask alone.
  logic check1_valid_q;
  check_in_t check1_q;
  logic check1_ready;
  logic check1_fault;
  logic check1_block;  // compacted compressed header
  logic [NUM_TILES-1:0] check1_raw;
  logic [NUM_TILES-1:0] check1_delta;
  logic [NUM_TILES-1:0] check1_run_start;
  logic [NUM_TILES-1:0] check1_run_end;  // last tile of a run
  logic [NUM_TILES-1:0] check1_first;  // first masked tile
  logic [NUM_TILES-1:0] check1_last;  // last masked tile
  logic [NUM_TILES-1:0][PrefixW-1:0] check1_prefix;

  assign check_in_ready = !check1_valid_q || check1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_valid_q <= 1'b0;
    end else if (check_in_ready) begin
      check1_valid_q <= check_grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_in_ready && check_grant_valid) check1_q <= check_pick;
  end

  always_comb begin
    logic [NUM_TILES-1:0] delta;
    logic [NUM_TILES-1:0] tiles;
    logic seen;
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    logic tile_elim;
    logic compact;
    skf_block_t block;
    logic [PAGE_UNIT_SHIFT:0] page_end;
    logic code_fault;
    logic field_fault;
    logic block_range_fault;
    tile_elim = desc_i[check1_q.key.surf].tile_elim;
    compact = desc_i[check1_q.key.surf].compact;
    lengths = check1_q.hdr.len;
    block = hdr_block(check1_q.hdr);
    check1_block = check1_q.hdr.compact && (check1_q.hdr.mode == MODE_COMP);

    // Block fields that need no wide add. The pool end and the class size are tested in the last
    // stage, the size against the length sum of the beat count.
    page_end = {1'b0, block.offset[PAGE_UNIT_SHIFT-1:0]} +
        (PAGE_UNIT_SHIFT + 1)'(class_beats(block.block_class));
    block_range_fault = (block.block_class >= CLASS_W'(NUM_CLASSES)) ||
        (page_end > (PAGE_UNIT_SHIFT + 1)'(1 << PAGE_UNIT_SHIFT)) ||
        (check1_q.hdr.body_page != pool_cfg_i.base_page) || (hdr_region(check1_q.hdr) != '0);

    code_fault = (check1_q.hdr.check != hdr_check_code(check1_q.hdr));
    field_fault = hdr_field_fault(check1_q.hdr, check1_q.sb_fmt, tile_elim, compact);
    check1_fault = code_fault || field_fault || (check1_block && block_range_fault);
    check1_raw = hdr_tile_raw(check1_q.hdr, sb_tile_bytes(check1_q.sb_fmt));
    delta = check1_q.hdr.layout ? hdr_delta(check1_q.hdr) : '0;
    tiles = Texture ? check1_q.tile_mask : '1;
    check1_delta = delta;

    seen = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      check1_first[tile] = tiles[tile] && !seen;
      seen = seen || tiles[tile];
    end
    seen = 1'b0;
    for (int tile = NUM_TILES - 1; tile >= 0; tile--) begin
      check1_last[tile] = tiles[tile] && !seen;
      seen = seen || tiles[tile];
    end

    check1_run_start[0] = tiles[0];
    check1_run_end[NUM_TILES-1] = tiles[NUM_TILES-1];
    for (int tile = 1; tile < NUM_TILES; tile++) begin
      check1_run_start[tile] = check1_first[tile] || (check1_q.hdr.layout && tiles[tile] &&
          (!tiles[tile-1] || (delta[tile] != delta[tile-1])));
      check1_run_end[tile-1] = check1_last[tile-1] || (check1_q.hdr.layout && tiles[tile-1] &&
          (!tiles[tile] || (delta[tile] != delta[tile-1])));
    end
    for (int unsigned group = 0; group < NUM_TILES / 4; group++) begin
      logic [PrefixW-1:0] sum;
      sum = '0;
      for (int unsigned index = 0; index < 4; index++) begin
        sum += PrefixW'(lengths[4*group+index]);
        check1_prefix[4*group+index] = sum;
      end
    end
  end

  // CHECK STAGE 2: TILE OFFSETS, RUN RANKS, BODY PAGE
  logic check2_valid_q;
  logic check2_ready;
  check_in_t check2_q;
  logic check2_fault_q;
  logic check2_block_q;
  logic [BLOCK_OFS_W:0] check2_block_end;
  logic [NUM_TILES-1:0] check2_raw_q;
  logic [NUM_TILES-1:0] check2_delta_q;
  logic [NUM_TILES-1:0] check2_run_start_q;
  logic [NUM_TILES-1:0] check2_run_end_q;
  logic [NUM_TILES-1:0] check2_first_q;
  logic [NUM_TILES-1:0] check2_last_q;
  logic [NUM_TILES-1:0][PrefixW-1:0] check2_prefix_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] check2_end;  // packed byte after each reservation
  logic [NUM_TILES-1:0][RankW-1:0] check2_rank;  // run of each tile that opens or closes one
  logic [PAGE_W-1:0] check2_page;
  logic [1:0][ADDR_W-1:0] check2_region_offset;  // base and delta region from the body page

  assign check1_ready = !check2_valid_q || check2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check2_valid_q <= 1'b0;
    end else if (check1_ready) begin
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check1_ready && check1_valid_q) begin
      check2_q           <= check1_q;
      check2_fault_q     <= check1_fault;
      check2_block_q     <= check1_block;
      check2_raw_q       <= check1_raw;
      check2_delta_q     <= check1_delta;
      check2_run_start_q <= check1_run_start;
      check2_run_end_q   <= check1_run_end;
      check2_first_q     <= check1_first;
      check2_last_q      <= check1_last;
      check2_prefix_q    <= check1_prefix;
    end
  end

  always_comb begin
    logic [3:0][OffsetW-1:0] group_base;
    logic [RankW:0] count;
    group_base[0] = '0;
    group_base[1] = OffsetW'(check2_prefix_q[3]);
    group_base[2] = group_base[1] + OffsetW'(check2_prefix_q[7]);
    group_base[3] = group_base[2] + OffsetW'(check2_prefix_q[11]);
    count = '0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      check2_end[tile] = group_base[tile/4] + OffsetW'(check2_prefix_q[tile]);
      count += (RankW + 1)'(check2_run_start_q[tile]);
      check2_rank[tile] = RankW'(count - 1'b1);
    end
  end

  // Region r of SB j starts (2 or 3) * j + r SBs above the body page. The SB count is formed
  // before the shift, which keeps the carry chain of the page add alone in the next stage. A
  // compacted body is one run in its block above the pool base page.
  always_comb begin
    logic tile_elim;
    logic [SB_IDX_W+1:0] slot;
    logic [SB_IDX_W+1:0] base_index;
    logic [SB_IDX_W+1:0] next_index;
    skf_region_t region;
    skf_block_t block;
    tile_elim = desc_i[check2_q.key.surf].tile_elim;
    check2_page = sb_body_page(desc_i[check2_q.key.surf], check2_q.sb_fmt);
    region = hdr_region(check2_q.hdr);
    block = hdr_block(check2_q.hdr);
    check2_block_end = {1'b0, block.offset} + (BLOCK_OFS_W + 1)'(class_beats(block.block_class));
    slot = (SB_IDX_W + 2)'(check2_q.key.sb) << 1;
    if (tile_elim) slot += (SB_IDX_W + 2)'(check2_q.key.sb);
    base_index = slot + (SB_IDX_W + 2)'(tile_elim ? region : {1'b0, region[0]});
    next_index = slot + (SB_IDX_W + 2)'(region_next(region));
    check2_region_offset[0] = ADDR_W'(base_index) << sb_shift(check2_q.sb_fmt);
    check2_region_offset[1] = ADDR_W'(next_index) << sb_shift(check2_q.sb_fmt);
    if (desc_i[check2_q.key.surf].compact) begin
      check2_page = pool_cfg_i.base_page;
      check2_region_offset[0] = ADDR_W'(block.offset) << BEAT_SHIFT;
    end
  end

  // CHECK STAGE 3: RUN TABLE, REGION ADDRESSES, JOB BUILD
  logic check3_valid_q;
  logic check3_ready;
  check_in_t check3_q;
  logic check3_fault_q;
  logic check3_block_q;
  logic [BLOCK_OFS_W:0] check3_block_end_q;
  skf_block_t check3_block;
  logic [OffsetW-1:0] check3_class_bytes;
  logic check3_fault;
  logic [NUM_TILES-1:0] check3_raw_q;
  logic [NUM_TILES-1:0] check3_delta_q;
  logic [NUM_TILES-1:0] check3_run_start_q;
  logic [NUM_TILES-1:0] check3_run_end_q;
  logic [NUM_TILES-1:0] check3_first_q;
  logic [NUM_TILES-1:0] check3_last_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] check3_end_q;
  logic [NUM_TILES-1:0][RankW-1:0] check3_rank_q;
  logic [PAGE_W-1:0] check3_page_q;
  logic [1:0][ADDR_W-1:0] check3_region_offset_q;
  skf_dec_job_t check3_job;
  logic [NUM_TILES-1:0] check3_run_delta;
  logic [NUM_TILES-1:0][BEAT_W-1:0] check3_run_first;
  logic [NUM_TILES-1:0][BEATS_W-1:0] check3_run_beats;
  logic [1:0][ADDR_W-1:0] check3_region_addr;

  assign check2_ready = !check3_valid_q || check3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check3_valid_q <= 1'b0;
    end else if (check2_ready) begin
      check3_valid_q <= check2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check2_ready && check2_valid_q) begin
      check3_q               <= check2_q;
      check3_fault_q         <= check2_fault_q;
      check3_block_q         <= check2_block_q;
      check3_block_end_q     <= check2_block_end;
      check3_raw_q           <= check2_raw_q;
      check3_delta_q         <= check2_delta_q;
      check3_run_start_q     <= check2_run_start_q;
      check3_run_end_q       <= check2_run_end_q;
      check3_first_q         <= check2_first_q;
      check3_last_q          <= check2_last_q;
      check3_end_q           <= check2_end;
      check3_rank_q          <= check2_rank;
      check3_page_q          <= check2_page;
      check3_region_offset_q <= check2_region_offset;
    end
  end

  // The class must hold ceil(total / 32) beats, that is at least total bytes.
  assign check3_block = hdr_block(check3_q.hdr);
  assign check3_class_bytes = OffsetW'(class_beats(check3_block.block_class)) << BEAT_SHIFT;
  assign check3_fault = check3_fault_q || (check3_block_q &&
      ((check3_end_q[NUM_TILES-1] > check3_class_bytes) ||
       (check3_block_end_q > ((BLOCK_OFS_W + 1)'(pool_cfg_i.pages) << PAGE_UNIT_SHIFT))));

  // Run k opens at the start tile of rank k and closes at the end tile of the same rank. A run
  // that shares its last beat with the next run fetches that beat twice.
  always_comb begin
    logic [NUM_TILES-1:0][OffsetW-1:0] tile_start;
    logic [OffsetW-1:0] body_first;  // first byte of the first masked tile
    logic [OffsetW-1:0] body_end;  // byte after the last masked tile
    logic [BEATS_W-1:0] shared_beats;

    tile_start[0] = '0;
    for (int unsigned tile = 1; tile < NUM_TILES; tile++) tile_start[tile] = check3_end_q[tile-1];

    body_first = '0;
    body_end   = '0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      if (check3_first_q[tile]) body_first = body_first | tile_start[tile];
      if (check3_last_q[tile]) body_end = body_end | check3_end_q[tile];
    end

    shared_beats = '0;
    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      logic [OffsetW-1:0] start;
      logic [OffsetW-1:0] stop;
      logic delta;
      logic more;
      start = '0;
      stop  = '0;
      delta = 1'b0;
      more  = 1'b0;
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        if (check3_run_start_q[tile] && (check3_rank_q[tile] == RankW'(run))) begin
          start = start | tile_start[tile];
          delta = delta | check3_delta_q[tile];
        end
        if (check3_run_end_q[tile] && (check3_rank_q[tile] == RankW'(run))) begin
          stop = stop | check3_end_q[tile];
        end
        // The rank compare alone would wrap from the sixteenth run to the first.
        if ((run + 1 < NUM_TILES) && check3_run_start_q[tile] &&
            (check3_rank_q[tile] == RankW'(run + 1))) begin
          more = 1'b1;
        end
      end
      check3_run_delta[run] = delta;
      check3_run_first[run] = BEAT_W'(start >> BEAT_SHIFT);
      check3_run_beats[run] = BEATS_W'(stop >> BEAT_SHIFT) + BEATS_W'(stop[BEAT_SHIFT-1:0] != '0) -
          BEATS_W'(start >> BEAT_SHIFT);
      shared_beats += BEATS_W'(more && (stop[BEAT_SHIFT-1:0] != '0));
    end

    check3_job = '0;
    check3_job.to_ab = check3_q.to_ab;
    check3_job.dest = check3_q.dest;
    check3_job.sb_fmt = check3_q.sb_fmt;
    check3_job.err = check3_fault || check3_q.fetch_err;
    check3_job.solid = (check3_q.hdr.mode == MODE_SOLID);
    check3_job.len = check3_q.hdr.len;
    check3_job.raw = check3_raw_q;
    check3_job.run_start = check3_run_start_q;
    check3_job.colour = check3_q.hdr.colour;
    check3_job.tile_mask = Texture ? check3_q.tile_mask : '1;
    // A masked job names in run_start the masked tiles that open a fetched run, and each run ends
    // at the last masked tile before the next one opens. Its body_beats are the packed beats from
    // the first masked tile to the end of the last, so the decoder finds every masked record.
    if (!check3_job.err && !check3_job.solid) begin
      check3_job.body_beats = BEATS_W'(body_end >> BEAT_SHIFT) +
          BEATS_W'(body_end[BEAT_SHIFT-1:0] != '0) - BEATS_W'(body_first >> BEAT_SHIFT);
      // The texture path sums the run lengths in a stage of its own.
      if (!Texture) check3_job.fetch_beats = check3_job.body_beats + shared_beats;
    end

    check3_region_addr[0] = page_addr(check3_page_q) + check3_region_offset_q[0];
    check3_region_addr[1] = page_addr(check3_page_q) + check3_region_offset_q[1];
  end

  assign hdr_err_valid_o = check3_valid_q && check3_ready && check3_fault && !check3_q.fetch_err;
  assign hdr_err_o.key = check3_q.key;
  assign hdr_err_o.merge = check3_q.to_ab;
  assign hdr_err_o.texture = Texture;

  // BODY RUNS AND JOBS
  logic issue_idle;

  skf_hdr_cache_issue #(
      .Cfg    (Cfg),
      .Texture(Texture)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_lead_i      (fetch_lead_i),
      .idle_o            (issue_idle),
      .plan_job_i        (check3_job),
      .plan_run_delta_i  (check3_run_delta),
      .plan_run_first_i  (check3_run_first),
      .plan_run_beats_i  (check3_run_beats),
      .plan_last_run_i   (check3_rank_q[NUM_TILES-1]),
      .plan_region_addr_i(check3_region_addr),
      .plan_valid_i      (check3_valid_q),
      .plan_ready_o      (check3_ready),
      .body_ar_o         (body_ar_o),
      .body_ar_valid_o   (body_ar_valid_o),
      .body_ar_ready_i   (body_ar_ready_i),
      .job_o             (job_o),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .body_pop_i        (body_pop_i),
      .dec_beat_i        (dec_beat_i)
  );

  // STATUS
  assign idle_o = tags_idle && !check1_valid_q && !check2_valid_q && !check3_valid_q && issue_idle;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);

  // faults of the unstaged package functions
  logic check3_fault_reference;

  always_comb begin
    logic tile_elim;
    logic compact;
    skf_hdr_t hdr;
    tile_elim = desc_i[check3_q.key.surf].tile_elim;
    compact = desc_i[check3_q.key.surf].compact;
    hdr = check3_q.hdr;
    check3_fault_reference = (hdr.check != hdr_check_code(hdr)) ||
        hdr_field_fault(hdr, check3_q.sb_fmt, tile_elim, compact) ||
        (hdr.compact && (hdr.mode == MODE_COMP) &&
         hdr_block_fault(hdr, pool_cfg_i.base_page, pool_cfg_i.pages));
  end

  a_fault_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check3_valid_q |-> check3_fault == check3_fault_reference);
  a_block_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check3_valid_q && (check3_job.body_beats != '0) &&
                   desc_i[check3_q.key.surf].compact |->
                   check3_region_addr[0] == pool_block_addr(
      pool_cfg_i.base_page, check3_block.offset
  ) && check3_rank_q[NUM_TILES-1] == '0 &&
      (check3_job.tile_mask != '1 || check3_run_beats[0] == hdr_body_beats(
      check3_q.hdr
  )));
  a_region_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check3_valid_q && (check3_job.body_beats != '0) &&
                   !desc_i[check3_q.key.surf].compact |->
                   check3_region_addr[0] == body_addr(
      desc_i[check3_q.key.surf], check3_q.sb_fmt, check3_q.key.sb, hdr_region(check3_q.hdr)
  ) && (!check3_q.hdr.layout || check3_region_addr[1] == body_addr(
      desc_i[check3_q.key.surf],
      check3_q.sb_fmt,
      check3_q.key.sb,
      region_next(
          hdr_region(check3_q.hdr))
  )));
  // plan of a whole SB as the unmasked planner made it
  logic whole_plan_ok;

  always_comb begin
    logic [OffsetW-1:0] total;
    logic [BEATS_W-1:0] shared_beats;
    logic delta_first;
    skf_run_spans_t spans;
    total = check3_end_q[NUM_TILES-1];
    spans = run_spans(check3_end_q, check3_run_start_q, check3_rank_q);
    delta_first = check3_q.hdr.layout && check3_q.hdr.colour[CRC_W];
    whole_plan_ok = (check3_job.body_beats == BEATS_W'(total >> BEAT_SHIFT) +
        BEATS_W'(total[BEAT_SHIFT-1:0] != '0));
    shared_beats = '0;
    for (int unsigned index = 0; index < NUM_TILES; index++) begin
      skf_run_span_t span;
      logic [BEATS_W-1:0] beats;
      span = spans[index];
      beats = BEATS_W'(span.stop >> BEAT_SHIFT) + BEATS_W'(span.stop[BEAT_SHIFT-1:0] != '0) -
          BEATS_W'(span.start >> BEAT_SHIFT);
      shared_beats += BEATS_W'(span.more && (span.stop[BEAT_SHIFT-1:0] != '0));
      if ((RankW'(index) <= check3_rank_q[NUM_TILES-1]) &&
          ((check3_run_delta[index] != (delta_first ^ index[0])) ||
           (check3_run_first[index] != BEAT_W'(span.start >> BEAT_SHIFT)) ||
           (check3_run_beats[index] != beats))) begin
        whole_plan_ok = 1'b0;
      end
    end
    if (!Texture && check3_job.fetch_beats != check3_job.body_beats + shared_beats) begin
      whole_plan_ok = 1'b0;
    end
  end

  a_whole_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check3_valid_q && (check3_job.tile_mask == '1) && !check3_job.err &&
                   !check3_job.solid |-> whole_plan_ok);

  if (Texture) begin : g_texture_checks
    a_lookup_tiles :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_valid_i |-> lookup_i.tile_mask != '0);
    a_no_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_req_valid_i);
  end
`endif

endmodule
