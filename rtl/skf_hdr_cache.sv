// Header cache with MSHRs, header checks, body fetch in job order and decoder job issue.
module skf_hdr_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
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

  localparam int unsigned BodyFifoBeats = cfg_field(Cfg, CfgBodyFifoBeats);
  localparam int unsigned CreditW = $clog2(BodyFifoBeats + 1);
  localparam int unsigned WorkW = 10;
  localparam int unsigned PrefixW = LEN_W + 2;
  localparam int unsigned OffsetW = SB_OFS_W + 1;
  localparam int unsigned RankW = $clog2(NUM_TILES);
  localparam int unsigned JobQueueDepth = 4;
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);

  // header under check: from a cache hit, an MSHR fill or a merge
  typedef struct packed {
    skf_hdr_t hdr;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic to_ab;
    logic [DEST_IDX_W-1:0] dest;
    logic fetch_err;
  } check_in_t;

  // body read of one run: beats first_beat to first_beat + beats - 1 of its region
  typedef struct packed {
    logic [BEAT_W-1:0]  first_beat;
    logic [BEATS_W-1:0] beats;
  } run_t;

  // decoder job with its body runs
  typedef struct packed {
    skf_dec_job_t job;
    run_t [NUM_TILES-1:0] run;
    logic [RankW-1:0] last_run;
    logic delta_first;  // run 0 lies in the delta region
    logic [1:0][ADDR_W-1:0] region_addr;  // base region, delta region
  } issue_t;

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
      .Cfg(Cfg)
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
    hit_check        = '0;
    hit_check.hdr    = hit_hdr;
    hit_check.key    = hit.key;
    hit_check.sb_fmt = hit.sb_fmt;
    hit_check.dest   = DEST_IDX_W'(hit.slot);
  end

  always_comb begin
    fill_check           = '0;
    fill_check.hdr       = fill_hdr;
    fill_check.key       = fill.key;
    fill_check.sb_fmt    = fill.sb_fmt;
    fill_check.dest      = DEST_IDX_W'(fill.slot);
    fill_check.fetch_err = fill_err;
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
  end

  assign merge_req_ready_o = merge_grant;

  // CHECK INPUT ARBITRATION
  logic [2:0] check_request;
  logic [2:0] check_grant;
  logic check_grant_valid;
  logic check_in_ready;
  check_in_t check_pick;

  assign check_request = {merge_req_valid_i, fill_valid, hit_valid};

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

  // CHECK STAGE 1: CHECK CODE, FIELD TESTS, BLOCK FIELDS, RUN STARTS, OFFSET SUMS IN GROUPS OF FOUR
  logic check1_valid_q;
  check_in_t check1_q;
  logic check1_ready;
  logic check1_fault;
  logic check1_block;  // compacted compressed header
  logic [NUM_TILES-1:0] check1_raw;
  logic [NUM_TILES-1:0] check1_run_start;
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
    check1_run_start = {delta[NUM_TILES-1:1] ^ delta[NUM_TILES-2:0], 1'b1};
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
  logic [NUM_TILES-1:0] check2_run_start_q;
  logic [NUM_TILES-1:0][PrefixW-1:0] check2_prefix_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] check2_end;  // packed byte after each reservation
  logic [NUM_TILES-1:0][RankW-1:0] check2_rank;  // run of each tile that opens one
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
      check2_run_start_q <= check1_run_start;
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
  logic [NUM_TILES-1:0] check3_run_start_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] check3_end_q;
  logic [NUM_TILES-1:0][RankW-1:0] check3_rank_q;
  logic [PAGE_W-1:0] check3_page_q;
  logic [1:0][ADDR_W-1:0] check3_region_offset_q;
  issue_t check3_issue;
  logic job_queue_ready;

  assign check2_ready = !check3_valid_q || check3_ready;
  assign check3_ready = job_queue_ready;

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
      check3_run_start_q     <= check2_run_start_q;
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

  always_comb begin
    logic [NUM_TILES-1:0][OffsetW-1:0] start;
    logic [NUM_TILES:0][OffsetW-1:0] run_first;
    logic [NUM_TILES:0] run_exists;
    logic [OffsetW-1:0] run_end;
    logic [OffsetW-1:0] total;
    logic [BEATS_W-1:0] shared_beats;
    run_t [NUM_TILES-1:0] runs;

    total = check3_end_q[NUM_TILES-1];
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      start[tile] = (tile == 0) ? '0 : check3_end_q[tile-1];
    end

    // run k starts at the tile of rank k that opens a run
    run_first  = '0;
    run_exists = '0;
    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        if (check3_run_start_q[tile] && (check3_rank_q[tile] == RankW'(run))) begin
          run_first[run]  = run_first[run] | start[tile];
          run_exists[run] = 1'b1;
        end
      end
    end

    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      run_t entry;
      run_end = run_exists[run+1] ? run_first[run+1] : total;
      entry.first_beat = BEAT_W'(run_first[run] >> BEAT_SHIFT);
      entry.beats = BEATS_W'(run_end >> BEAT_SHIFT) + BEATS_W'(run_end[BEAT_SHIFT-1:0] != '0) -
          BEATS_W'(run_first[run] >> BEAT_SHIFT);
      runs[run] = entry;
    end

    // A run boundary inside a beat fetches that beat twice.
    shared_beats = '0;
    for (int unsigned tile = 1; tile < NUM_TILES; tile++) begin
      shared_beats += BEATS_W'(check3_run_start_q[tile] &&
                               ((start[tile] & OffsetW'(BEAT_BYTES - 1)) != '0));
    end

    check3_issue = '0;
    check3_issue.run = runs;
    check3_issue.last_run = check3_rank_q[NUM_TILES-1];

    check3_issue.job.to_ab = check3_q.to_ab;
    check3_issue.job.dest = check3_q.dest;
    check3_issue.job.sb_fmt = check3_q.sb_fmt;
    check3_issue.job.err = check3_fault || check3_q.fetch_err;
    check3_issue.job.solid = (check3_q.hdr.mode == MODE_SOLID);
    check3_issue.job.len = check3_q.hdr.len;
    check3_issue.job.raw = check3_raw_q;
    check3_issue.job.run_start = check3_run_start_q;
    check3_issue.job.colour = check3_q.hdr.colour;
    if (!check3_issue.job.err && !check3_issue.job.solid) begin
      check3_issue.job.body_beats = BEATS_W'(total >> BEAT_SHIFT) +
          BEATS_W'(total[BEAT_SHIFT-1:0] != '0);
      check3_issue.job.fetch_beats = check3_issue.job.body_beats + shared_beats;
    end

    // Run k lies in the delta region when its delta bit, that of tile 0 (colour bit 32) flipped k
    // times, is set.
    check3_issue.delta_first = check3_q.hdr.layout && check3_q.hdr.colour[CRC_W];
    check3_issue.region_addr[0] = page_addr(check3_page_q) + check3_region_offset_q[0];
    check3_issue.region_addr[1] = page_addr(check3_page_q) + check3_region_offset_q[1];
  end

  assign hdr_err_valid_o = check3_valid_q && check3_ready && check3_fault && !check3_q.fetch_err;
  assign hdr_err_o.key   = check3_q.key;
  assign hdr_err_o.merge = check3_q.to_ab;

  // JOB QUEUE AND BODY ISSUE
  // Each run of a body is read by its own AR, in tile order, once the body FIFO has room for that
  // run's beats. The job goes to the decoder with the first AR, and only when the decode work
  // already queued is within the fetch lead, so bodies arrive just in time.
  issue_t head;
  logic head_valid;
  logic head_ready;
  logic head_needs_body;
  logic body_ar_push_ready;
  logic job_push_ready;
  logic [CreditW-1:0] body_credit_q;
  logic [WorkW-1:0] queued_work_q;
  logic [RankW-1:0] run_q;  // next run of the head job to issue
  run_t [NUM_TILES-1:0] head_runs;
  logic [1:0][ADDR_W-1:0] head_region_addr;
  run_t run;
  logic run_first;
  logic run_last;
  logic room_ok;
  logic lead_ok;
  logic job_issue;
  logic run_issue;
  skf_axi_mst_ax_t body_ar;

  skf_fifo #(
      .data_t(issue_t),
      .Depth (JobQueueDepth)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (check3_issue),
      .in_valid_i (check3_valid_q),
      .in_ready_o (job_queue_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .count_o    ()
  );

  assign head_runs = head.run;
  assign head_region_addr = head.region_addr;
  assign run = head_runs[run_q];
  assign run_first = (run_q == '0);
  assign run_last = (run_q == head.last_run);
  assign head_needs_body = (head.job.fetch_beats != '0);
  assign room_ok = (body_credit_q >= CreditW'(run.beats));
  assign lead_ok = (queued_work_q <= WorkW'(fetch_lead_i));
  assign job_issue = head_valid && run_first && job_push_ready &&
      (!head_needs_body || (room_ok && lead_ok && body_ar_push_ready));
  assign run_issue = head_valid && head_needs_body && room_ok && body_ar_push_ready &&
      (!run_first || (job_push_ready && lead_ok));
  assign head_ready = head_needs_body ? (run_issue && run_last) : job_issue;

  // The region base is aligned to S and the run's first byte lies below S, so the OR is the sum.
  always_comb begin
    body_ar = '0;
    body_ar.id = mst_id(ID_BODY, '0);
    body_ar.addr  = head_region_addr[head.delta_first^run_q[0]] |
        ADDR_W'({run.first_beat, {BEAT_SHIFT{1'b0}}});
    body_ar.len = 8'(run.beats - 1'b1);
    body_ar.size = AxSizeBeat;
    body_ar.burst = BURST_INCR;
    body_ar.cache = AxCache;
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_body_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (body_ar),
      .in_valid_i (run_issue),
      .in_ready_o (body_ar_push_ready),
      .out_data_o (body_ar_o),
      .out_valid_o(body_ar_valid_o),
      .out_ready_i(body_ar_ready_i),
      .count_o    ()
  );

  skf_fifo #(
      .data_t(skf_dec_job_t),
      .Depth (2)
  ) u_job_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head.job),
      .in_valid_i (job_issue),
      .in_ready_o (job_push_ready),
      .out_data_o (job_o),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_credit_q <= CreditW'(BodyFifoBeats);
      queued_work_q <= '0;
      run_q <= '0;
    end else begin
      body_credit_q <= body_credit_q - (run_issue ? CreditW'(run.beats) : '0) +
          CreditW'(body_pop_i);
      queued_work_q <= queued_work_q + (job_issue ? WorkW'(sb_beats(
          head.job.sb_fmt
      )) : '0) - WorkW'(dec_beat_i);
      if (head_ready) run_q <= '0;
      else if (run_issue) run_q <= run_q + 1'b1;
    end
  end

  // STATUS
  assign idle_o = tags_idle && !check1_valid_q && !check2_valid_q && !check3_valid_q &&
      !head_valid && !job_valid_o && !body_ar_valid_o && (queued_work_q == '0) &&
      (body_credit_q == CreditW'(BodyFifoBeats));

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_body_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_credit_q <= CreditW'(BodyFifoBeats));
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  // beats issued for the head job so far, and the end of its last run
  logic [BEATS_W-1:0] issued_q;
  logic [BEATS_W-1:0] issued_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      issued_end_q <= '0;
    end else if (head_ready) begin
      issued_q <= '0;
      issued_end_q <= '0;
    end else if (run_issue) begin
      issued_q <= issued_q + run.beats;
      issued_end_q <= BEATS_W'(run.first_beat) + run.beats;
    end
  end

  a_credit_covers_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue |-> body_credit_q >= CreditW'(run.beats));
  a_run_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue |-> run.beats != '0 && run.beats <= BEATS_W'(SB_BEATS_MAX));
  a_run_first_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue && run_first |->
                   run.first_beat == '0);
  a_run_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue && !run_first |->
                   (BEATS_W'(run.first_beat) == issued_end_q) ||
                   (BEATS_W'(run.first_beat) + 1'b1 == issued_end_q));
  a_run_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> run_q <= head.last_run);
  a_run_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue && run_last |->
                   issued_q + run.beats == head.job.fetch_beats);
  a_job_with_first_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_issue && head_needs_body |-> run_issue && run_first);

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
                   check3_valid_q && (check3_issue.job.fetch_beats != '0) &&
                   desc_i[check3_q.key.surf].compact |->
                   check3_issue.region_addr[0] == pool_block_addr(
      pool_cfg_i.base_page, check3_block.offset
  ) && check3_issue.last_run == '0 && check3_issue.run[0].beats == hdr_body_beats(
      check3_q.hdr
  ));
  a_region_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check3_valid_q && (check3_issue.job.fetch_beats != '0) &&
                   !desc_i[check3_q.key.surf].compact |->
                   check3_issue.region_addr[0] == body_addr(
      desc_i[check3_q.key.surf], check3_q.sb_fmt, check3_q.key.sb, hdr_region(check3_q.hdr)
  ) && (!check3_q.hdr.layout || check3_issue.region_addr[1] == body_addr(
      desc_i[check3_q.key.surf],
      check3_q.sb_fmt,
      check3_q.key.sb,
      region_next(
          hdr_region(check3_q.hdr))
  )));
  a_body_beats_gathered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid && head_needs_body |->
                   head.job.body_beats != '0 && head.job.body_beats <= head.job.fetch_beats);
`endif

endmodule
