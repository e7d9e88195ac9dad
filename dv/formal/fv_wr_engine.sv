module fv_wr_engine (
`ifdef FORMAL
    input logic        clk_i,
    input logic [26:0] choice_bits
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  function automatic skf_cfg_t small_cfg();
    skf_cfg_t cfg;
    cfg = SKF_CFG_DEFAULT;
    cfg.num_ab = 2;
    cfg.num_commit = 2;
    return cfg;
  endfunction

  localparam skf_cfg_t Cfg = small_cfg();
  localparam int unsigned NumCommit = 2;
  localparam int unsigned NumAb = 2;
  localparam int unsigned Kinds = 4;
  localparam int unsigned TagW = 4;  // write kind and buffer, in address bits 15:12 and in data
  localparam int unsigned TagShift = 12;
  localparam int unsigned OfsW = 12;  // byte offset inside the body slot or the signature slot
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned BurstsW = 5;  // body bursts of one entry, up to 16
  localparam int unsigned SbBytes = 256;
  localparam logic [1:0] KindBody = 2'd0;
  localparam logic [1:0] KindSig = 2'd1;
  localparam logic [1:0] KindHdr = 2'd2;
  localparam logic [1:0] KindPoison = 2'd3;  // written to the header address, told apart by order
  localparam logic [1:0] KindFree = 2'd3;  // address tag of ring entry writes
  localparam int unsigned FreeDepth = 4;  // free requests owed by retired entries
  localparam int unsigned SeqW = 3;  // commit number in a block offset
  localparam logic [MST_ID_W-1:0] FreeId = mst_id(ID_BODY, FREE_WRITE_INDEX);
  localparam logic [BLOCK_OFS_W-1:0] FreeOffset = BLOCK_OFS_W'(28'h00A_5C3);
  localparam logic [NUM_TILES-1:0] NewDelta = 16'h0FF0;  // delta mask of every new header
`ifdef FV_EARLY_B
  // Any B may return once its AW has gone out. Real responses are a subset of these, so proofs of
  // the AW order carry over, and the W path drops out of them.
  localparam logic EarlyB = 1'b1;
`else
  localparam logic EarlyB = 1'b0;
`endif
`ifdef FORMAL
`ifdef FV_PARTIAL
  localparam logic PartialOn = 1'b1;
`else
  // Without partial requests the tile fields drop out of the proof, which keeps the unbounded
  // proof of the full and solid commits small.
  localparam logic PartialOn = 1'b0;
`endif
`else
  localparam logic PartialOn = 1'b1;
`endif
`ifdef FORMAL
`ifdef FV_COMPACT
  localparam logic CompactOn = 1'b1;
`else
  // Compacted requests and ring entry writes stay off in the proofs of release 1.2.
  localparam logic CompactOn = 1'b0;
`endif
`else
  localparam logic CompactOn = 1'b1;
`endif

  typedef logic [NUM_TILES-1:0] tile_mask_t;
  typedef logic [3:0] tile_t;

  typedef struct packed {
    logic req_valid;
    logic req_ab;
    logic req_elim;
    logic req_poison;
    logic [1:0] req_beats;
    logic req_partial;
    logic [2:0] req_pattern;
    logic [1:0] req_region;
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic b_entry;
    logic [1:0] b_resp;
    logic war_busy;
    logic req_compact;
    logic [1:0] req_old;  // compacted old header: 1 good, 2 faulty or unread
    logic free_ready;
    logic free_wr_valid;
    logic b_free;
  } choice_t;

  typedef struct packed {
    logic free;  // ring entry write
    logic entry;
    logic [1:0] kind;
    logic [TagW-1:0] tag;
    logic [2:0] beats;
    logic partial;
    tile_t tile;
    logic [OfsW-1:0] offset;
  } burst_t;

  // Changed masks of partial requests: one tile at either end, tiles on both sides of the
  // signature beat boundary, spread and contiguous groups, a wrapping tile after another, and
  // every tile
  function automatic tile_mask_t changed_pattern(logic [2:0] pattern);
    unique case (pattern)
      3'd0: return 16'h0001;
      3'd1: return 16'h8000;
      3'd2: return 16'h0180;
      3'd3: return 16'hC003;
      3'd4: return 16'h0F0F;
      3'd5: return 16'h00F0;
      3'd6: return 16'h0018;
      default: return 16'hFFFF;
    endcase
  endfunction

  function automatic logic [TagW-1:0] tag(logic [1:0] kind, logic ab);
    return {kind, 1'b0, ab};
  endfunction

  function automatic logic [ADDR_W-1:0] tag_addr(logic [1:0] kind, logic ab);
    return ADDR_W'(tag(kind, ab)) << TagShift;
  endfunction

  // Blocks carry the commit number and whether they are the new or the old block. Class 1 holds
  // the longest body of these requests (three beats).
  function automatic skf_block_t block_tag(logic [SeqW-1:0] seq, logic new_block);
    skf_block_t block;
    block = '0;
    block.block_class = CLASS_W'(1);
    block.offset = BLOCK_OFS_W'({seq, new_block});
    return block;
  endfunction

  // TILE GEOMETRY
  // Reservations repeat 21, 7, 24 and 12 bytes, so tile bursts start inside a beat, end inside one
  // and cross beat boundaries. Every new record is a few bytes shorter than its reservation.
  function automatic logic [LEN_W-1:0] reserve_len(int tile);
    unique case (tile % 4)
      0: return LEN_W'(21);
      1: return LEN_W'(7);
      2: return LEN_W'(24);
      default: return LEN_W'(12);
    endcase
  endfunction

  function automatic logic [LEN_W-1:0] record_len(int tile);
    return reserve_len(tile) - LEN_W'(tile % 3);
  endfunction

  function automatic logic [SB_OFS_W-1:0] reserve_offset(int tile);
    logic [SB_OFS_W-1:0] offset;
    offset = '0;
    for (int lower = 0; lower < tile; lower++) offset += SB_OFS_W'(reserve_len(lower));
    return offset;
  endfunction

  function automatic logic [SB_OFS_W-1:0] record_offset(int tile);
    logic [SB_OFS_W-1:0] offset;
    offset = '0;
    for (int lower = 0; lower < tile; lower++) offset += SB_OFS_W'(record_len(lower));
    return offset;
  endfunction

  function automatic logic [1:0] region_base(logic [1:0] choice);
    return (choice == 2'd3) ? 2'd0 : choice;
  endfunction

  // Region that a partial commit writes tile t into
  function automatic logic [1:0] tile_region(logic [1:0] base, tile_t tile);
    return NewDelta[tile] ? region_next(base) : base;
  endfunction

  function automatic logic [OfsW-1:0] tile_burst_offset(logic [1:0] base, tile_t tile);
    return OfsW'(tile_region(base, tile)) * OfsW'(SbBytes) +
        OfsW'(reserve_offset(int'(tile)) / BEAT_BYTES * BEAT_BYTES);
  endfunction

  function automatic logic [2:0] tile_burst_beats(tile_t tile);
    int first;
    int last;
    first = int'(reserve_offset(int'(tile))) / BEAT_BYTES;
    last  = (int'(reserve_offset(int'(tile))) + int'(reserve_len(int'(tile))) - 1) / BEAT_BYTES;
    return 3'(last - first + 1);
  endfunction

  function automatic tile_mask_t lowest(tile_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic tile_t tile_index(tile_mask_t onehot);
    tile_t index;
    index = '0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (onehot[tile]) index = tile_t'(tile);
    end
    return index;
  endfunction

  // RESET AND FREE CHOICES
`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;
  choice_t choice;

  assign choice = choice_t'(choice_bits);
`else
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 40000;
  choice_t choice;
  int unsigned cycle = 0;
  int unsigned headers = 0;
  int unsigned partial_headers = 0;
  int unsigned drops = 0;

  always @(negedge clk_i) begin
    choice <= choice_t'($urandom);
    if ($urandom % 8 != 0) choice.b_resp <= RESP_OKAY;  // mostly good responses
    cycle <= cycle + 1;
    if (cycle == RunCycles) begin
      $display(
          "PASS fv_wr_engine %0d cycles, %0d headers written (%0d partial), %0d entries dropped",
          cycle, headers, partial_headers, drops);
      $finish;
    end
  end

`endif

  logic [2:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 3'(ResetCycles)) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_ni = (reset_count_q == 3'(ResetCycles));

  // DESIGN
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
  skf_axi_mst_ax_t aw;
  logic aw_valid;
  skf_axi_w_t w;
  logic w_valid;
  skf_axi_mst_b_t b;
  logic b_valid;
  skf_hdr_update_t hdr_update;
  logic hdr_update_valid;
  skf_count_event_t count;
  logic count_valid;
  logic wr_err;
  logic idle;
  skf_free_req_t free_req;
  logic free_valid;
  skf_free_write_t free_wr;
  logic free_wr_valid;
  logic free_wr_ready;
  logic [1:0] free_b_resp;
  logic free_b_valid;
  skf_pool_log_t pool_log;
  logic pool_log_valid;

  skf_wr_engine #(
      .Cfg(Cfg)
  ) u_dut (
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
      .war_busy_i        (choice.war_busy),
      .aw_o              (aw),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (choice.aw_ready),
      .w_o               (w),
      .w_valid_o         (w_valid),
      .w_ready_i         (choice.w_ready),
      .b_i               (b),
      .b_valid_i         (b_valid),
      .hdr_update_o      (hdr_update),
      .hdr_update_valid_o(hdr_update_valid),
      .count_o           (count),
      .count_valid_o     (count_valid),
      .wr_err_o          (wr_err),
      .free_o            (free_req),
      .free_valid_o      (free_valid),
      .free_ready_i      (choice.free_ready),
      .free_wr_i         (free_wr),
      .free_wr_valid_i   (free_wr_valid),
      .free_wr_ready_o   (free_wr_ready),
      .free_b_resp_o     (free_b_resp),
      .free_b_valid_o    (free_b_valid),
      .pool_log_o        (pool_log),
      .pool_log_valid_o  (pool_log_valid),
      .idle_o            (idle)
  );

  // COMMIT REQUESTS
  // A request is held until it is taken, and names only a buffer the engine does not own. A
  // partial request changes at least one tile, has a body and is never poisoned. A compacted
  // request is full, never poisoned, and takes a block when it has a body.
  logic hold_q;
  choice_t held_q;
  logic [NumAb-1:0] owned_q;
  logic [SeqW-1:0] seq_q;
  choice_t req;
  logic req_partial;
  logic req_compact;
  tile_mask_t req_changed;
  logic accept;

  assign req = hold_q ? held_q : choice;
  assign req_compact = CompactOn && req.req_compact && !req.req_elim && !req.req_poison;
  assign req_partial = PartialOn && req.req_partial && !req.req_elim && !req.req_poison &&
      !req_compact;
  assign req_changed = req_partial ? changed_pattern(req.req_pattern) : '1;
  assign commit_req_valid = hold_q || (choice.req_valid && !owned_q[choice.req_ab]);
  assign accept = commit_req_valid && commit_req_ready;

  always_comb begin
    commit_req = '0;
    commit_req.ab = AB_IDX_W'(req.req_ab);
    commit_req.eliminate = req.req_elim;
    commit_req.poison = req.req_poison;
    commit_req.partial = req_partial;
    commit_req.changed = req_changed;
    commit_req.body_beats = req_partial ? BEATS_W'(1) : BEATS_W'(req.req_beats);
    commit_req.sb_bytes = (SB_OFS_W + 1)'(SbBytes);
    commit_req.body_addr = tag_addr(KindBody, req.req_ab);
    commit_req.sig_addr = tag_addr(KindSig, req.req_ab);
    commit_req.hdr_addr = tag_addr(KindHdr, req.req_ab);
    commit_req.hdr = skf_hdr_t'(DATA_W'(tag(KindHdr, req.req_ab)));
    {commit_req.hdr.region_hi, commit_req.hdr.half} = region_base(req.req_region);
    commit_req.hdr.colour[CRC_W+:NUM_TILES] = NewDelta;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      commit_req.hdr.len[tile] = reserve_len(tile);
      commit_req.new_len[tile] = record_len(tile);
      commit_req.tile_offset[tile] = reserve_offset(tile);
      commit_req.packed_offset[tile] = record_offset(tile);
    end
    commit_req.sig = {SIG_BEATS{DATA_W'(tag(KindSig, req.req_ab))}};
    commit_req.compact = req_compact;
    commit_req.alloc = req_compact && req.req_beats != '0;
    commit_req.new_block = block_tag(seq_q, 1'b1);
    commit_req.free_old = req_compact && req.req_old == 2'd1;
    commit_req.leak_old = req_compact && req.req_old == 2'd2;
    commit_req.old_block = block_tag(seq_q, 1'b0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= 1'b0;
      held_q  <= '0;
      owned_q <= '0;
      seq_q   <= '0;
    end else begin
      hold_q <= commit_req_valid && !commit_req_ready;
      held_q <= req;
      if (accept) seq_q <= seq_q + 1'b1;
      for (int ab = 0; ab < NumAb; ab++) begin
        if (accept && req.req_ab == ab[0]) owned_q[ab] <= 1'b1;
        else if (ab_release_valid && ab_release == AB_IDX_W'(ab)) owned_q[ab] <= 1'b0;
      end
    end
  end

  // Buffer data arrives a cycle after the read and carries the buffer's tag in every byte, so a
  // rotated beat carries it too.
  logic [TagW-1:0] body_tag_q;

  always_ff @(posedge clk_i) begin
    body_tag_q <= tag(KindBody, ab_read.ab[0]);
  end

  assign ab_read_data = {BEAT_BYTES{8'(body_tag_q)}};

  // ENTRY SCOREBOARD
  // Allocation is seen on ce_alloc a cycle after the request was taken.
  logic alloc_pend_q;
  choice_t alloc_req_q;
  logic alloc_partial_q;
  tile_mask_t alloc_changed_q;
  logic alloc_entry;
  logic [NumCommit-1:0] live_q;
  logic [NumCommit-1:0] has_body_q;
  logic [NumCommit-1:0] poison_q;
  logic [NumCommit-1:0] partial_q;
  logic [NumCommit-1:0] entry_ab_q;
  logic [NumCommit-1:0][1:0] entry_beats_q;
  logic [NumCommit-1:0][1:0] entry_region_q;
  tile_mask_t [NumCommit-1:0] changed_q;
  tile_mask_t [NumCommit-1:0] unsent_q;  // changed tiles without a burst yet
  logic [NumCommit-1:0][Kinds-1:0] issued_q;  // body: the first body burst
  logic [NumCommit-1:0][Kinds-1:0] w_done_q;
  logic [NumCommit-1:0][Kinds-1:0] returned_q;
  logic [NumCommit-1:0][Kinds-1:0] okay_q;
  logic [NumCommit-1:0][BurstsW-1:0] body_issued_q;
  logic [NumCommit-1:0][BurstsW-1:0] body_w_done_q;
  logic [NumCommit-1:0][BurstsW-1:0] body_returned_q;
  logic [NumCommit-1:0] body_err_q;
  logic [NumCommit-1:0] body_sent;  // every body burst of the entry issued
  logic alloc_compact_q;
  logic [SeqW-1:0] alloc_seq_q;
  logic [NumCommit-1:0] compact_q;
  logic [NumCommit-1:0] block_q;  // a new block was taken
  logic [NumCommit-1:0] free_old_q;
  logic [NumCommit-1:0] leak_old_q;
  logic [NumCommit-1:0][SeqW-1:0] seq_entry_q;

  assign alloc_entry = ce_alloc.entry[0];

  for (genvar entry = 0; entry < NumCommit; entry++) begin : g_body_sent
    assign body_sent[entry] = !has_body_q[entry] ||
        (partial_q[entry] ? (unsent_q[entry] == '0) : (body_issued_q[entry] != '0));
  end

  // AW SIDE
  logic aw_take;
  logic aw_entry;
  logic [1:0] aw_kind;
  logic aw_ab;
  logic [2:0] aw_beats;
  logic [OfsW-1:0] aw_offset;
  tile_mask_t aw_tile_mask;
  tile_t aw_tile;
  logic aw_partial_body;
  logic sig_skip;
  logic [2:0] sig_beats;

  logic aw_is_free;

  assign aw_take = aw_valid && choice.aw_ready;
  assign aw_is_free = aw.id == FreeId;
  assign aw_entry = aw.id[0];
  assign aw_kind = (aw.addr[TagShift+2+:2] == KindHdr && poison_q[aw_entry] &&
                    !issued_q[aw_entry][KindPoison]) ? KindPoison : aw.addr[TagShift+2+:2];
  assign aw_ab = aw.addr[TagShift];
  assign aw_beats = 3'(aw.len + 8'd1);
  assign aw_offset = aw.addr[OfsW-1:0];
  assign aw_tile_mask = lowest(unsent_q[aw_entry]);
  assign aw_tile = tile_index(aw_tile_mask);
  assign aw_partial_body = (aw_kind == KindBody) && partial_q[aw_entry];
  assign sig_skip = partial_q[aw_entry] && (changed_q[aw_entry][NUM_TILES/2-1:0] == '0);
  assign sig_beats = partial_q[aw_entry] ?
      3'(changed_q[aw_entry][NUM_TILES/2-1:0] != '0) +
      3'(changed_q[aw_entry][NUM_TILES-1:NUM_TILES/2] != '0) : 3'd2;

  // W SIDE
  // Accepted AWs queue here, and each W beat must carry the tag of the oldest open burst.
  burst_t burst_q[QueueDepth];
  logic [QueuePtrW-1:0] burst_head_q;
  logic [QueuePtrW-1:0] burst_tail_q;
  logic [QueuePtrW:0] burst_count_q;
  logic [2:0] beat_q;
  burst_t burst_head;
  logic w_take;
  logic w_burst_end;
  logic [OfsW-1:0] w_offset;  // slot offset of the W beat

  assign burst_head = burst_q[burst_head_q];
  assign w_take = w_valid && choice.w_ready;
  assign w_burst_end = w_take && burst_count_q != '0 && beat_q == burst_head.beats - 3'd1;
  assign w_offset = burst_head.offset + (OfsW'(beat_q) << BEAT_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_head_q  <= '0;
      burst_tail_q  <= '0;
      burst_count_q <= '0;
      beat_q        <= '0;
    end else begin
      if (aw_take) burst_tail_q <= burst_tail_q + 1'b1;
      if (w_burst_end) burst_head_q <= burst_head_q + 1'b1;
      burst_count_q <= burst_count_q + (QueuePtrW + 1)'(aw_take) - (QueuePtrW + 1)'(w_burst_end);
      if (w_take) beat_q <= w_burst_end ? 3'd0 : beat_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      burst_q[burst_tail_q].free    <= aw_is_free;
      burst_q[burst_tail_q].entry   <= aw_entry;
      burst_q[burst_tail_q].kind    <= aw_kind;
      burst_q[burst_tail_q].tag     <= aw.addr[TagShift+:TagW];
      burst_q[burst_tail_q].beats   <= aw_beats;
      burst_q[burst_tail_q].partial <= partial_q[aw_entry];
      burst_q[burst_tail_q].tile    <= aw_tile;
      burst_q[burst_tail_q].offset  <= aw_offset;
    end
  end

  // B SIDE
  // Responses per ID come in AW order, and only after the burst's last W beat.
  logic [NumCommit-1:0][1:0] b_kind;
  logic [NumCommit-1:0] b_allowed;
  logic b_entry;
  logic b_okay;
  logic b_is_free;
  logic free_b_allowed;
  logic [3:0] free_accepted_q;  // ring entry writes taken, their AWs, last W beats and Bs
  logic [3:0] free_aw_q;
  logic [3:0] free_w_q;
  logic [3:0] free_b_q;

  always_comb begin
    for (int entry = 0; entry < NumCommit; entry++) begin
      if (issued_q[entry][KindPoison] && !returned_q[entry][KindPoison]) begin
        b_kind[entry] = KindPoison;
      end else if (body_returned_q[entry] != body_issued_q[entry]) begin
        b_kind[entry] = KindBody;
      end else if (issued_q[entry][KindSig] && !returned_q[entry][KindSig]) begin
        b_kind[entry] = KindSig;
      end else begin
        b_kind[entry] = KindHdr;
      end
      if (b_kind[entry] == KindBody) begin
        b_allowed[entry] = EarlyB || (body_w_done_q[entry] != body_returned_q[entry]);
      end else begin
        b_allowed[entry] = issued_q[entry][b_kind[entry]] && !returned_q[entry][b_kind[entry]] &&
            (EarlyB || w_done_q[entry][b_kind[entry]]);
      end
    end
  end

  assign b_entry = choice.b_entry;
  assign free_b_allowed = EarlyB ? (free_aw_q != free_b_q) : (free_w_q != free_b_q);
  assign b_is_free = CompactOn && choice.b_free && free_b_allowed;
  assign b_valid = choice.b_valid && (b_is_free || b_allowed[b_entry]);
  assign b.id = b_is_free ? FreeId : mst_id(ID_BODY, ID_INDEX_W'(b_entry));
  assign b.resp = choice.b_resp[1] ? choice.b_resp : RESP_OKAY;  // no EXOKAY without exclusives
  assign b_okay = (b.resp == RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pend_q    <= 1'b0;
      alloc_req_q     <= '0;
      alloc_partial_q <= 1'b0;
      alloc_changed_q <= '0;
      live_q          <= '0;
      has_body_q      <= '0;
      poison_q        <= '0;
      partial_q       <= '0;
      entry_ab_q      <= '0;
      entry_beats_q   <= '0;
      entry_region_q  <= '0;
      changed_q       <= '0;
      unsent_q        <= '0;
      issued_q        <= '0;
      w_done_q        <= '0;
      returned_q      <= '0;
      okay_q          <= '0;
      body_issued_q   <= '0;
      body_w_done_q   <= '0;
      body_returned_q <= '0;
      body_err_q      <= '0;
      alloc_compact_q <= 1'b0;
      alloc_seq_q     <= '0;
      compact_q       <= '0;
      block_q         <= '0;
      free_old_q      <= '0;
      leak_old_q      <= '0;
      seq_entry_q     <= '0;
    end else begin
      alloc_compact_q <= req_compact;
      alloc_seq_q     <= seq_q;
      alloc_pend_q    <= accept && !req.req_elim;
      alloc_req_q     <= req;
      alloc_partial_q <= req_partial;
      alloc_changed_q <= req_changed;
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (ce_alloc_valid && alloc_entry == entry[0]) begin
          live_q[entry]          <= 1'b1;
          has_body_q[entry]      <= alloc_partial_q || (alloc_req_q.req_beats != '0);
          poison_q[entry]        <= alloc_req_q.req_poison;
          partial_q[entry]       <= alloc_partial_q;
          entry_ab_q[entry]      <= alloc_req_q.req_ab;
          entry_beats_q[entry]   <= alloc_req_q.req_beats;
          entry_region_q[entry]  <= region_base(alloc_req_q.req_region);
          changed_q[entry]       <= alloc_changed_q;
          unsent_q[entry]        <= alloc_partial_q ? alloc_changed_q : '0;
          issued_q[entry]        <= '0;
          w_done_q[entry]        <= '0;
          returned_q[entry]      <= '0;
          okay_q[entry]          <= '0;
          body_issued_q[entry]   <= '0;
          body_w_done_q[entry]   <= '0;
          body_returned_q[entry] <= '0;
          body_err_q[entry]      <= 1'b0;
          compact_q[entry]       <= alloc_compact_q;
          block_q[entry]         <= alloc_compact_q && alloc_req_q.req_beats != '0;
          free_old_q[entry]      <= alloc_compact_q && alloc_req_q.req_old == 2'd1;
          leak_old_q[entry]      <= alloc_compact_q && alloc_req_q.req_old == 2'd2;
          seq_entry_q[entry]     <= alloc_seq_q;
        end else begin
          if (ce_retire[entry]) live_q[entry] <= 1'b0;
          if (aw_take && !aw_is_free && aw_entry == entry[0]) begin
            issued_q[entry][aw_kind] <= 1'b1;
            if (aw_kind == KindBody) begin
              body_issued_q[entry] <= body_issued_q[entry] + 1'b1;
              unsent_q[entry] <= unsent_q[entry] & ~aw_tile_mask;
            end
          end
          if (w_burst_end && !burst_head.free && burst_head.entry == entry[0]) begin
            w_done_q[entry][burst_head.kind] <= 1'b1;
            if (burst_head.kind == KindBody) body_w_done_q[entry] <= body_w_done_q[entry] + 1'b1;
          end
          if (b_valid && !b_is_free && b_entry == entry[0]) begin
            if (b_kind[entry] == KindBody) begin
              body_returned_q[entry] <= body_returned_q[entry] + 1'b1;
              body_err_q[entry] <= body_err_q[entry] || !b_okay;
            end else begin
              returned_q[entry][b_kind[entry]] <= 1'b1;
              okay_q[entry][b_kind[entry]] <= b_okay;
            end
          end
        end
      end
    end
  end

  // RING ENTRY WRITES
  // The pool's write is held until taken, and the pool has at most two frees in flight. It always
  // names lane 3 of a beat at the free tag.
  localparam int unsigned PoolFrees = 2;
  logic free_wr_hold_q;

  assign free_wr_valid = CompactOn &&
      (free_wr_hold_q || (choice.free_wr_valid && free_accepted_q - free_b_q < 4'(PoolFrees)));
  assign free_wr.addr = tag_addr(KindFree, 1'b0) | ADDR_W'(12);
  assign free_wr.offset = FreeOffset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wr_hold_q  <= 1'b0;
      free_accepted_q <= '0;
      free_aw_q       <= '0;
      free_w_q        <= '0;
      free_b_q        <= '0;
    end else begin
      free_wr_hold_q <= free_wr_valid && !free_wr_ready;
      if (free_wr_valid && free_wr_ready) free_accepted_q <= free_accepted_q + 1'b1;
      if (aw_take && aw_is_free) free_aw_q <= free_aw_q + 1'b1;
      if (w_burst_end && burst_head.free) free_w_q <= free_w_q + 1'b1;
      if (b_valid && b_is_free) free_b_q <= free_b_q + 1'b1;
    end
  end

  // FREE REQUESTS OWED
  // A retired compacted entry owes at most one request, in retirement order: the old block after
  // a header OKAY, a leak for an old header that was faulty or unread, the new block back after a
  // body or signature error, or a leak after a header error when the commit took a block or its
  // old header named one or was faulty.
  skf_free_req_t owed_q[FreeDepth];
  logic [1:0] owed_head_q;
  logic [1:0] owed_tail_q;
  logic [2:0] owed_count_q;
  skf_free_req_t owed_new;
  logic owed_push;
  logic owed_pop;
  skf_free_req_t owed_front;
  logic hdr_back;
  logic hdr_okay;
  logic retire_entry;

  assign hdr_back = returned_q[retire_entry][KindHdr];
  assign hdr_okay = hdr_back && okay_q[retire_entry][KindHdr];

  always_comb begin
    owed_new = '0;
    owed_push = 1'b0;
    if (ce_retire != '0 && compact_q[retire_entry]) begin
      if (!hdr_back) begin
        owed_new.kind = FREE_RETURN;
        owed_new.block = block_tag(seq_entry_q[retire_entry], 1'b1);
        owed_push = block_q[retire_entry];
      end else if (!hdr_okay) begin
        owed_new.kind = FREE_LEAK;
        owed_push = block_q[retire_entry] || free_old_q[retire_entry] || leak_old_q[retire_entry];
      end else if (free_old_q[retire_entry]) begin
        owed_new.kind = FREE_OLD;
        owed_new.block = block_tag(seq_entry_q[retire_entry], 1'b0);
        owed_push = 1'b1;
      end else begin
        owed_new.kind = FREE_LEAK;
        owed_push = leak_old_q[retire_entry];
      end
    end
  end

  assign owed_pop = free_valid && choice.free_ready;
  assign owed_front = (owed_count_q != '0) ? owed_q[owed_head_q] : owed_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_head_q  <= '0;
      owed_tail_q  <= '0;
      owed_count_q <= '0;
    end else begin
      if (owed_push) owed_tail_q <= owed_tail_q + 1'b1;
      if (owed_pop) owed_head_q <= owed_head_q + 1'b1;
      owed_count_q <= owed_count_q + 3'(owed_push) - 3'(owed_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (owed_push) owed_q[owed_tail_q] <= owed_new;
  end

  // PROPERTY TERMS
  logic free_matches;
  logic free_aw_ok;
  logic free_b_ok;
  logic hdr_issue;
  logic hdr_ready_to_go;
  logic aw_fresh;
  logic aw_in_order;
  logic aw_matches_entry;
  logic [OfsW-1:0] aw_expect_offset;
  logic [2:0] aw_expect_beats;
  logic data_allowed;
  logic retire_failed;
  logic retire_clean;
  logic w_in_order;
  logic w_tile_beat;
  logic [SB_OFS_W-1:0] w_tile_first;
  logic [SB_OFS_W-1:0] w_tile_end;
  logic [1:0] w_tile_region;
  logic [OfsW-1:0] w_lane_offset;
  logic [STRB_W-1:0] w_expect_strb;
  logic w_tile_data_ok;

  assign hdr_issue = aw_valid && !aw_is_free && aw_kind == KindHdr;

  // The pool sees a request only when one is owed, and the block of a free or return is the one
  // owed. A leak names no block the pool uses.
  assign free_matches = (owed_count_q != '0 || owed_push) && free_req.kind == owed_front.kind &&
      (free_req.kind == FREE_LEAK || free_req.block == owed_front.block);
  // The burst is one beat at the beat's address, with the entry's lane in its strobe.
  assign free_aw_ok = free_accepted_q != free_aw_q && aw.len == '0 &&
      aw.addr == tag_addr(KindFree, 1'b0);
  assign free_b_ok = free_b_valid == (b_valid && b_is_free) &&
      (!free_b_valid || free_b_resp == b.resp);
  // every earlier burst of the entry, all tile bursts included, answered OKAY
  assign hdr_ready_to_go = okay_q[aw_entry][KindSig] && body_sent[aw_entry] &&
      body_returned_q[aw_entry] == body_issued_q[aw_entry] && !body_err_q[aw_entry] &&
      (!poison_q[aw_entry] || okay_q[aw_entry][KindPoison]);

  // Body and signatures of a poisoned entry go out only after its poisoned header's OKAY.
  assign data_allowed = !poison_q[aw_entry] || okay_q[aw_entry][KindPoison];
  assign aw_fresh = aw_is_free ? free_aw_ok : live_q[aw_entry] &&
      ((aw_kind == KindBody) ? !body_sent[aw_entry] : !issued_q[aw_entry][aw_kind]);
  assign aw_in_order = aw_is_free ? 1'b1 : (aw_kind == KindPoison) ? (issued_q[aw_entry] == '0) :
      (aw_kind == KindBody) ? (has_body_q[aw_entry] && data_allowed) :
      (aw_kind == KindSig) ? (body_sent[aw_entry] && data_allowed) : 1'b1;

  // A tile burst goes to its reservation's beats in the region that the new delta bit names, the
  // lowest unsent changed tile first. The signature burst covers the beats with a changed word.
  always_comb begin
    aw_expect_offset = '0;
    aw_expect_beats  = 3'd1;
    if (aw_kind == KindBody) begin
      aw_expect_offset = partial_q[aw_entry] ?
          tile_burst_offset(entry_region_q[aw_entry], aw_tile) : '0;
      aw_expect_beats = partial_q[aw_entry] ? tile_burst_beats(aw_tile) :
          3'(entry_beats_q[aw_entry]);
    end else if (aw_kind == KindSig) begin
      aw_expect_offset = sig_skip ? OfsW'(BEAT_BYTES) : '0;
      aw_expect_beats  = sig_beats;
    end
  end

  assign aw_matches_entry = aw_is_free || aw.id == mst_id(
      ID_BODY, ID_INDEX_W'(aw_entry)
  ) && aw_ab == entry_ab_q[aw_entry] && aw.addr[TagShift+1] == 1'b0 &&
      aw.addr[ADDR_W-1:TagShift+TagW] == '0 && aw_offset == aw_expect_offset &&
      aw_beats == aw_expect_beats && aw.len[7:3] == '0 && (!aw_partial_body || aw_tile_mask != '0);

  assign retire_entry = ce_retire[0] ? 1'b0 : 1'b1;
  // An entry retires at its header B, at a failed poisoned header, or after an error once its
  // signature B is back.
  assign retire_failed = ((returned_q[retire_entry] & ~okay_q[retire_entry]) != '0) ||
      body_err_q[retire_entry];
  assign retire_clean = live_q[retire_entry] &&
      (returned_q[retire_entry] | (Kinds'(1) << KindBody)) ==
      (issued_q[retire_entry] | (Kinds'(1) << KindBody)) &&
      body_returned_q[retire_entry] == body_issued_q[retire_entry] &&
      (returned_q[retire_entry][KindHdr] ||
       (retire_failed && (returned_q[retire_entry][KindSig] ||
                          (returned_q[retire_entry][KindPoison] &&
                           !okay_q[retire_entry][KindPoison]))));

  // Strobes: a tile beat covers exactly its reservation in its target region, a signature beat
  // the words of the changed tiles, any other beat every byte.
  assign w_tile_beat = burst_head.kind == KindBody && burst_head.partial;

  always_comb begin
    w_tile_first = reserve_offset(int'(burst_head.tile));
    w_tile_end = w_tile_first + SB_OFS_W'(reserve_len(int'(burst_head.tile)));
    w_tile_region = tile_region(entry_region_q[burst_head.entry], burst_head.tile);
    for (int lane = 0; lane < STRB_W; lane++) begin
      w_lane_offset = {w_offset[OfsW-1:BEAT_SHIFT], BEAT_SHIFT'(lane)};
      if (burst_head.free) begin
        w_expect_strb[lane] = lane / 4 == 3;
      end else if (w_tile_beat) begin
        w_expect_strb[lane] = w_lane_offset[OfsW-1:8] == OfsW'(w_tile_region) &&
            SB_OFS_W'(w_lane_offset[7:0]) >= w_tile_first && SB_OFS_W'(w_lane_offset[7:0]) < w_tile_end;
      end else if (burst_head.kind == KindSig && burst_head.partial) begin
        w_expect_strb[lane] =
            changed_q[burst_head.entry][NUM_TILES/SIG_BEATS*w_offset[BEAT_SHIFT]+lane/4];
      end else begin
        w_expect_strb[lane] = 1'b1;
      end
    end
  end

  // Data is checked in byte 0, and in byte 31 for the poisoned header. Every buffer byte carries
  // the same tag, and the other byte lanes of the rotation would only slow the proof.
  assign w_tile_data_ok = (w.data[7:0] == '0) || (w.strb[0] && w.data[7:0] == 8'(burst_head.tag));

  assign w_in_order = burst_count_q != '0 &&
      (burst_head.free ? (w.data[3*32+:BLOCK_OFS_W] == FreeOffset) :
       (burst_head.kind == KindPoison) ? (w.data[7:0] == '0 && w.data[DATA_W-1-:8] == 8'hFF) :
       w_tile_beat ? w_tile_data_ok : (w.data[TagW-1:0] == (w.strb[0] ? burst_head.tag : '0))) &&
      w.last == (beat_q == burst_head.beats - 3'd1);

  // PROOF PROPERTIES
  // Written as single expressions, which is what the proof front end takes.
  f_hdr_after_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hdr_issue || hdr_ready_to_go);
  f_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_fresh);
  f_aw_kind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_in_order);
  f_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_matches_entry);
  f_alloc_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ce_alloc_valid == alloc_pend_q &&
                   (!ce_alloc_valid ||
                    (!live_q[alloc_entry] && ce_alloc.entry[CE_IDX_W-1:1] == '0 &&
                     ce_alloc.ab == AB_IDX_W'(alloc_req_q.req_ab))));
  f_retire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ce_retire & (ce_retire - 1'b1)) == '0 &&
                   (ce_retire == '0 || retire_clean));
  f_retire_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_update_valid == (ce_retire != '0));
  f_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_take || w_in_order);
  // Tile beats strobe exactly their reservation in the target region, so a partial commit
  // writes no byte outside the changed tiles' reservations.
  f_w_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_take || w.strb == w_expect_strb);
  f_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_take || burst_count_q != (QueuePtrW + 1)'(QueueDepth));
  f_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ab_release_valid || (ab_release[AB_IDX_W-1:1] == '0 && owned_q[ab_release[0]]));
  // A freed old block follows its header's OKAY, a returned block a data error, in retirement
  // order, and nothing else reaches the pool.
  f_free_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_valid || free_matches);
  f_free_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_b_ok);

`ifdef FV_PARTIAL
`ifdef FV_EARLY_B
  // The bounded proof of the AW order reaches a partial header after two tile bursts.
  f_partial_header_reach :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  hdr_issue && choice.aw_ready && partial_q[aw_entry] &&
                  body_issued_q[aw_entry] > BurstsW'(1));
`else
  // The bounded proof of the W beats reaches tile 4, whose rotation wraps (O_t mod 32 below
  // P_t mod 32), as the second tile burst of its commit.
  f_wrapped_tile_reach :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  w_take && w_tile_beat && burst_head.tile == 4'd4 &&
                  body_w_done_q[burst_head.entry] != '0);
`endif
`endif
`ifdef FV_COMPACT
  // The bounded proof of compacted commits reaches the free of an old block.
  f_free_old_reach :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  free_valid && choice.free_ready && free_req.kind == FREE_OLD);
`endif

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_hdr_after_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_issue |-> hdr_ready_to_go);
  a_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_fresh);
  a_aw_kind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_in_order);
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_matches_entry);
  a_alloc_follows_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && accept && !req.req_elim |=> ce_alloc_valid && !live_q[alloc_entry] &&
                   ce_alloc.ab == $past(
      commit_req.ab
  ));
  a_retire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_retire != '0 |-> $onehot(
      ce_retire
  ) && retire_clean);
  a_retire_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_retire != '0 |-> hdr_update_valid);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> w_in_order);
  a_w_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> w.strb == w_expect_strb);
  a_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_take |-> burst_count_q != (QueuePtrW + 1)'(QueueDepth));
  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_release_valid |-> owned_q[ab_release[0]]);
  a_free_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> free_matches);
  a_free_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid && b_is_free |-> free_b_valid &&
                   free_b_resp == b.resp);
  a_free_b_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_b_valid |-> b_valid && b_is_free);

  // stimulus reaches the interesting cases
  c_hdr_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hdr_issue && choice.aw_ready);
  c_error_retire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hdr_update_valid && hdr_update.drop);
  c_poison_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_take && aw_kind == KindPoison);
  c_partial_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  hdr_issue && choice.aw_ready && partial_q[aw_entry] &&
                  body_issued_q[aw_entry] > BurstsW'(1));
  c_free_old :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  free_valid && choice.free_ready && free_req.kind == FREE_OLD);
`endif

`ifndef FORMAL
  // STIMULUS REACH
  always @(posedge clk_i) begin
    if (rst_ni && hdr_issue && choice.aw_ready) headers <= headers + 1;
    if (rst_ni && hdr_issue && choice.aw_ready && partial_q[aw_entry])
      partial_headers <= partial_headers + 1;
    if (rst_ni && hdr_update_valid && hdr_update.drop) drops <= drops + 1;
  end
`endif

endmodule
