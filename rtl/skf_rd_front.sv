// AXI4 read slave with surface decode, SB split and the hazard check against the write path.
module skf_rd_front #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    parameter bit Texture = 1'b0,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // slave read address
    input  skf_pkg::skf_axi_slv_ax_t                         ar_i,
    input  logic                                             ar_valid_i,
    output logic                                             ar_ready_o,
    // registers
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                                             hold_i,
    output logic                                             illegal_o,
    output logic                                             idle_o,
    // pieces towards the return buffers
    output skf_pkg::skf_piece_t                              piece_o,
    output logic                                             piece_valid_o,
    input  logic                                             piece_ready_i,
    input  logic                     [skf_pkg::SLV_ID_W-1:0] burst_done_id_i,
    input  logic                                             burst_done_valid_i,
    // pass-through reads (class PT)
    output skf_pkg::skf_axi_mst_ax_t                         pt_ar_o,
    output logic                                             pt_ar_valid_o,
    input  logic                                             pt_ar_ready_i,
    input  logic                                             pt_pop_i,
    // write path state
    input  logic                     [            NumAb-1:0] ab_busy_i,
    input  skf_pkg::skf_key_t        [            NumAb-1:0] ab_key_i,
    input  logic                     [            NumAb-1:0] ab_free_i,
    input  logic                     [        NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t        [        NumCommit-1:0] ce_key_i,
    input  skf_pkg::skf_ce_alloc_t                           ce_alloc_i,
    input  logic                                             ce_alloc_valid_i,
    input  logic                     [        NumCommit-1:0] ce_retire_i,
    output skf_pkg::skf_key_t                                close_req_o,
    output logic                                             close_req_valid_o,
    // write after read
    input  skf_pkg::skf_key_t                                war_key_i,
    input  logic                                             war_key_valid_i,
    output logic                                             war_busy_o
);

  import skf_pkg::*;

  localparam int unsigned NumId = 1 << SLV_ID_W;
  localparam int unsigned PtDepth = cfg_field(Cfg, CfgPtRetBeats);
  localparam int unsigned PartBeats = cfg_field(Cfg, CfgPtPartBeats);
  localparam int unsigned CreditW = $clog2(PtDepth + 1);
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned PartQueue = 4;
  localparam logic [2:0] SizeMax = 3'(BEAT_SHIFT);
  localparam logic [ID_INDEX_W-1:0] PtIndex = Texture ? TEX_PT_READ_INDEX : PT_READ_INDEX;

  typedef enum logic [1:0] {
    KindSurface = 2'd0,
    KindPt      = 2'd1,
    KindErr     = 2'd2
  } kind_e;

  // SURFACE DECODE
  skf_axi_slv_ax_t dec_ar;
  logic dec_in_valid;
  logic dec_in_ready;
  logic dec_out_valid;
  logic dec_out_ready;
  logic [ADDR_W-1:0] dec_addr;
  logic dec_hit;
  logic [SURF_W-1:0] dec_surf;
  skf_sb_fmt_t dec_sb_fmt;
  logic [SB_IDX_W-1:0] dec_sb;
  logic [SB_OFS_W-1:0] dec_offset;
  logic [1:0] dec_count_q;  // requests inside the decoder

  logic live_q;  // low in reset and until the first edge after it

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign dec_in_valid = live_q && ar_valid_i && !hold_i;
  assign ar_ready_o   = live_q && dec_in_ready && !hold_i;

  skf_surf_dec #(
      .payload_t(skf_axi_slv_ax_t)
  ) u_surf_dec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_i      (desc_i),
      .in_valid_i  (dec_in_valid),
      .in_ready_o  (dec_in_ready),
      .in_addr_i   (ar_i.addr),
      .in_data_i   (ar_i),
      .out_valid_o (dec_out_valid),
      .out_ready_i (dec_out_ready),
      .out_data_o  (dec_ar),
      .out_addr_o  (dec_addr),
      .out_hit_o   (dec_hit),
      .out_surf_o  (dec_surf),
      .out_sb_fmt_o(dec_sb_fmt),
      .out_sb_o    (dec_sb),
      .out_offset_o(dec_offset)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_count_q <= '0;
    end else if ((ar_valid_i && ar_ready_o) && !(dec_out_valid && dec_out_ready)) begin
      dec_count_q <= dec_count_q + 1'b1;
    end else if (!(ar_valid_i && ar_ready_o) && (dec_out_valid && dec_out_ready)) begin
      dec_count_q <= dec_count_q - 1'b1;
    end
  end

  // BURST CLASS AND ORDER PER ID
  // Surface and pass-through reads of one ID travel different paths, so a burst of the other
  // class waits until the ID has no burst outstanding.
  kind_e dec_kind;
  logic [8:0] dec_beats;
  logic [2:0] dec_size;
  logic [SB_OFS_W:0] wrap_bytes;
  logic wrap_len_ok;
  logic class_ok;
  logic accept;
  logic walk_ready;
  logic part_room;
  logic [NumId-1:0][OutstandingW-1:0] outstanding_q;
  logic [NumId-1:0] id_pt_q;
  logic illegal_q;

  assign dec_beats = 9'(dec_ar.len) + 9'd1;
  assign dec_size = (dec_ar.size > SizeMax) ? SizeMax : dec_ar.size;
  assign wrap_bytes = (SB_OFS_W + 1)'(dec_beats) << dec_size;
  assign wrap_len_ok = (dec_ar.len == 8'd1) || (dec_ar.len == 8'd3) || (dec_ar.len == 8'd7) ||
      (dec_ar.len == 8'd15);

  always_comb begin
    if (!dec_hit) dec_kind = KindPt;
    else if (dec_ar.burst == BURST_FIXED) dec_kind = KindErr;
    else if (dec_ar.burst == BURST_WRAP && !wrap_len_ok) dec_kind = KindErr;
    else dec_kind = KindSurface;
  end

  assign class_ok = ((outstanding_q[dec_ar.id] == '0) ||
                     (id_pt_q[dec_ar.id] == (dec_kind == KindPt))) &&
      (outstanding_q[dec_ar.id] != '1);
  assign accept = dec_out_valid && class_ok && walk_ready && ((dec_kind != KindPt) || part_room);
  assign dec_out_ready = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      id_pt_q       <= '0;
      illegal_q     <= 1'b0;
    end else begin
      for (int k = 0; k < NumId; k++) begin
        if (accept && (dec_ar.id == SLV_ID_W'(k))) begin
          id_pt_q[k] <= (dec_kind == KindPt);
          if (!(burst_done_valid_i && (burst_done_id_i == SLV_ID_W'(k)))) begin
            outstanding_q[k] <= outstanding_q[k] + 1'b1;
          end
        end else if (burst_done_valid_i && (burst_done_id_i == SLV_ID_W'(k))) begin
          outstanding_q[k] <= outstanding_q[k] - 1'b1;
        end
      end
      illegal_q <= accept && (dec_kind == KindErr);
    end
  end

  assign illegal_o = illegal_q;

  // SB SPLIT
  // One piece leaves per cycle. A WRAP whose container fits in the SB is one piece with a wrap
  // mask, and a larger one (256-byte SBs only) walks the two SBs of its container as plain runs.
  // The texture port also ends a piece at every window, so there a WRAP is one piece only when its
  // container fits in a window, and a larger container inside the SB is walked window by window,
  // going back to the container start at its end.
  logic walk_valid_q;
  kind_e walk_kind_q;
  logic [SLV_ID_W-1:0] walk_id_q;
  skf_key_t walk_key_q;
  skf_sb_fmt_t walk_sb_fmt_q;
  logic [SB_OFS_W-1:0] walk_offset_q;
  logic [2:0] walk_size_q;
  logic [8:0] walk_left_q;
  logic walk_single_q;  // whole burst in one piece
  logic walk_toggle_q;  // WRAP across two SBs
  logic walk_contained_q;  // WRAP walked inside one SB, texture port only
  logic [SB_OFS_W-1:0] walk_mask_q;
  logic walk_first_q;
  logic [SB_OFS_W:0] sb_bytes;
  logic [SB_OFS_W:0] dec_sb_bytes;
  logic [SB_OFS_W:0] piece_limit;  // largest container that stays one piece
  logic wrap_in_sb;  // WRAP container inside one SB of the plane
  logic wrap_single;
  logic [SB_OFS_W:0] span_end;  // SB end, or the window end on the texture port
  logic [SB_OFS_W:0] bytes_to_end;
  logic [SB_OFS_W:0] beats_to_end;
  logic [8:0] piece_beats;
  logic piece_last;
  logic walk_emit;
  logic hazard_ready;
  skf_piece_t walk_piece;

  assign sb_bytes = (SB_OFS_W + 1)'(1) << sb_shift(walk_sb_fmt_q);
  assign dec_sb_bytes = (SB_OFS_W + 1)'(1) << sb_shift(dec_sb_fmt);
  assign piece_limit = Texture ? (SB_OFS_W + 1)'(WINDOW_BYTES) : dec_sb_bytes;
  assign wrap_in_sb = (dec_ar.burst == BURST_WRAP) && (wrap_bytes <= dec_sb_bytes);
  assign wrap_single = wrap_in_sb && (wrap_bytes <= piece_limit);

  // Windows are aligned and no SB is smaller than one, so a window never crosses an SB end.
  if (Texture) begin : g_window_end
    assign span_end = {walk_offset_q[SB_OFS_W-1:WINDOW_SHIFT], {WINDOW_SHIFT{1'b0}}} +
        (SB_OFS_W + 1)'(WINDOW_BYTES);
  end else begin : g_sb_end
    assign span_end = sb_bytes;
  end

  assign bytes_to_end = span_end - (SB_OFS_W + 1)'(walk_offset_q);
  assign beats_to_end = bytes_to_end >> walk_size_q;
  assign piece_beats = (walk_single_q || ((SB_OFS_W + 1)'(walk_left_q) <= beats_to_end)) ?
      walk_left_q : 9'(beats_to_end);
  assign piece_last = (piece_beats == walk_left_q);
  assign walk_emit = walk_valid_q && hazard_ready;
  assign walk_ready = !walk_valid_q || (walk_emit && piece_last);

  always_comb begin
    walk_piece             = '0;
    walk_piece.id          = walk_id_q;
    walk_piece.key         = walk_key_q;
    walk_piece.sb_fmt      = walk_sb_fmt_q;
    walk_piece.pt          = (walk_kind_q == KindPt);
    walk_piece.err         = (walk_kind_q == KindErr);
    walk_piece.offset      = walk_offset_q;
    walk_piece.size        = walk_size_q;
    walk_piece.wrap_mask   = walk_single_q ? walk_mask_q : '1;
    walk_piece.beats       = piece_beats;
    walk_piece.burst_first = walk_first_q;
    walk_piece.burst_last  = piece_last;
    walk_piece.tile_mask   = '1;
    if (walk_kind_q != KindSurface) walk_piece.offset = '0;
    if (walk_kind_q == KindPt) begin
      walk_piece.key    = '0;
      walk_piece.sb_fmt = '0;
    end
  end

  // next piece of a walked burst
  logic [SB_OFS_W-1:0] next_offset;
  logic [SB_IDX_W-1:0] next_sb;

  always_comb begin
    logic [SB_OFS_W-1:0] span_offset;
    span_offset = SB_OFS_W'(span_end);
    next_offset = '0;
    next_sb = walk_toggle_q ? (walk_key_q.sb ^ SB_IDX_W'(1)) : (walk_key_q.sb + 1'b1);
    if (Texture && walk_contained_q) begin
      next_offset = (walk_offset_q & ~walk_mask_q) | (span_offset & walk_mask_q);
      next_sb = walk_key_q.sb;
    end else if (Texture && (span_end != sb_bytes)) begin
      next_offset = span_offset;
      next_sb = walk_key_q.sb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_kind_q  <= KindSurface;
      walk_id_q    <= '0;
      walk_key_q   <= '0;
      walk_sb_fmt_q <= '0;
      walk_offset_q <= '0;
      walk_size_q  <= '0;
      walk_left_q  <= '0;
      walk_single_q <= 1'b0;
      walk_toggle_q <= 1'b0;
      walk_contained_q <= 1'b0;
      walk_mask_q  <= '0;
      walk_first_q <= 1'b0;
    end else if (accept) begin
      walk_valid_q <= 1'b1;
      walk_kind_q <= dec_kind;
      walk_id_q <= dec_ar.id;
      walk_key_q.surf <= dec_surf;
      walk_key_q.sb <= dec_sb;
      walk_sb_fmt_q <= dec_sb_fmt;
      walk_offset_q <= dec_offset & ~((SB_OFS_W'(1) << dec_size) - 1'b1);
      walk_size_q <= dec_size;
      walk_left_q <= dec_beats;
      walk_single_q <= (dec_kind != KindSurface) || wrap_single;
      walk_toggle_q <= (dec_ar.burst == BURST_WRAP);
      walk_contained_q <= (dec_kind == KindSurface) && wrap_in_sb && !wrap_single;
      walk_mask_q <= ((dec_kind == KindSurface) && wrap_in_sb) ? SB_OFS_W'(wrap_bytes - 1'b1) : '1;
      walk_first_q <= 1'b1;
    end else if (walk_emit) begin
      if (piece_last) begin
        walk_valid_q <= 1'b0;
      end else begin
        walk_left_q   <= walk_left_q - piece_beats;
        walk_offset_q <= next_offset;
        walk_key_q.sb <= next_sb;
        walk_first_q  <= 1'b0;
      end
    end
  end

  // HAZARD CHECK
  // The first cycle in this stage takes a snapshot of the buffers and commit entries that hold
  // the key. The piece waits for those only, and later writes of the key do not extend the wait.
  logic hazard_valid_q;
  skf_piece_t hazard_piece_q;
  logic hazard_checked_q;
  logic [NumAb-1:0] hazard_ab_mask_q;
  logic [NumCommit-1:0] hazard_ce_mask_q;
  logic hazard_surface;
  logic [NumAb-1:0] ab_match;
  logic [NumCommit-1:0] ce_match;
  logic [NumAb-1:0] ab_wait;
  logic [NumCommit-1:0] ce_wait;
  logic [NumAb-1:0] ab_next;
  logic [NumCommit-1:0] ce_next;
  logic hazard_clear;
  logic hazard_pass;
  logic out_ready;
  logic close_valid_q;
  skf_key_t close_key_q;

  assign hazard_surface = !hazard_piece_q.pt && !hazard_piece_q.err;

  always_comb begin
    for (int a = 0; a < NumAb; a++) begin
      ab_match[a] = hazard_surface && ab_busy_i[a] && (ab_key_i[a] == hazard_piece_q.key);
    end
    for (int c = 0; c < NumCommit; c++) begin
      ce_match[c] = hazard_surface && ce_valid_i[c] && (ce_key_i[c] == hazard_piece_q.key);
    end
    ab_wait = hazard_checked_q ? hazard_ab_mask_q : ab_match;
    ce_wait = hazard_checked_q ? hazard_ce_mask_q : ce_match;
    ab_next = ab_wait & ~ab_free_i;
    ce_next = ce_wait;
    if (ce_alloc_valid_i && ab_wait[ce_alloc_i.ab]) begin
      ce_next[ce_alloc_i.entry] = 1'b1;
    end
    ce_next = ce_next & ~ce_retire_i;
  end

  assign hazard_clear = (ab_next == '0) && (ce_next == '0);
  assign hazard_pass  = hazard_valid_q && hazard_clear && out_ready;
  assign hazard_ready = !hazard_valid_q || hazard_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_valid_q   <= 1'b0;
      hazard_checked_q <= 1'b0;
      hazard_ab_mask_q <= '0;
      hazard_ce_mask_q <= '0;
      close_valid_q    <= 1'b0;
      close_key_q      <= '0;
    end else begin
      close_valid_q <= hazard_valid_q && !hazard_checked_q && ((ab_match & ~ab_free_i) != '0);
      if (hazard_valid_q && !hazard_checked_q) close_key_q <= hazard_piece_q.key;
      if (hazard_ready) begin
        hazard_valid_q   <= walk_emit;
        hazard_checked_q <= 1'b0;
      end else begin
        hazard_checked_q <= 1'b1;
        hazard_ab_mask_q <= ab_next;
        hazard_ce_mask_q <= ce_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hazard_ready && walk_emit) hazard_piece_q <= walk_piece;
  end

  assign close_req_valid_o = close_valid_q;
  assign close_req_o = close_key_q;

  // TILE MASK
  // The piece's bytes are widened to whole beats before they are mapped onto tiles, so an R8 or Y8
  // piece always names both tiles of a beat. The display port reads whole SBs.
  skf_piece_t out_piece;

  if (Texture) begin : g_tile_mask
    logic [SB_OFS_W:0] first_byte;
    logic [SB_OFS_W:0] last_byte;
    logic [3:0] tile_shift;
    logic [RUN_IDX_W-1:0] first_tile;
    logic [RUN_IDX_W-1:0] last_tile;
    logic [NUM_TILES-1:0] tiles;

    always_comb begin
      first_byte = (SB_OFS_W + 1)'(hazard_piece_q.offset);
      last_byte = first_byte + ((SB_OFS_W + 1)'(hazard_piece_q.beats) << hazard_piece_q.size) -
          1'b1;
      if (hazard_piece_q.wrap_mask != '1) begin
        first_byte = {1'b0, hazard_piece_q.offset & ~hazard_piece_q.wrap_mask};
        last_byte  = first_byte | (SB_OFS_W + 1)'(hazard_piece_q.wrap_mask);
      end
      tile_shift = sb_shift(hazard_piece_q.sb_fmt) - 4'd4;
      first_tile = RUN_IDX_W'((first_byte >> BEAT_SHIFT) << BEAT_SHIFT >> tile_shift);
      last_tile  = RUN_IDX_W'((last_byte | (SB_OFS_W + 1)'(BEAT_BYTES - 1)) >> tile_shift);
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        tiles[tile] = (RUN_IDX_W'(tile) >= first_tile) && (RUN_IDX_W'(tile) <= last_tile);
      end
      out_piece = hazard_piece_q;
      out_piece.tile_mask = hazard_surface ? tiles : '0;
    end
  end else begin : g_whole_sb
    always_comb begin
      out_piece = hazard_piece_q;
      out_piece.tile_mask = '1;
    end
  end

  // PIECE OUTPUT
  logic out_valid_q;
  skf_piece_t out_piece_q;

  assign out_ready = !out_valid_q || piece_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= hazard_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready && hazard_pass) out_piece_q <= out_piece;
  end

  assign piece_o = out_piece_q;
  assign piece_valid_o = out_valid_q;

  // WRITE AFTER READ
  // A piece counts as a reader once its wait is over and until the return buffers take it.
  logic war_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_busy_q <= 1'b0;
    end else begin
      war_busy_q <= war_key_valid_i &&
          ((out_valid_q && !out_piece_q.pt && !out_piece_q.err && (out_piece_q.key == war_key_i)) ||
           (hazard_valid_q && hazard_surface && hazard_clear && (hazard_piece_q.key == war_key_i)));
    end
  end

  assign war_busy_o = war_busy_q;

  // PASS-THROUGH PARTS
  // Every part goes out on one master ID, so memory returns the parts of all slave IDs in issue
  // order and the return queue holds their beats in burst order.
  skf_axi_slv_ax_t part_head;
  logic part_head_valid;
  logic part_pop;
  logic part_active_q;
  // The client's lock bit is dropped because exclusive accesses are not passed on, and its ID is
  // dropped because all parts share one master ID.
  // verilator lint_off UNUSEDSIGNAL
  skf_axi_slv_ax_t part_q;  // address and beats left of the burst being split
  // verilator lint_on UNUSEDSIGNAL
  logic [8:0] part_left_q;
  logic [8:0] part_beats;
  logic [CreditW-1:0] credit_q;
  logic part_issue;
  logic pt_ar_valid_q;
  skf_axi_mst_ax_t pt_ar_q;
  logic [ADDR_W-1:0] part_aligned;
  logic [$clog2(PartQueue+1)-1:0] part_count;

  skf_fifo #(
      .data_t(skf_axi_slv_ax_t),
      .Depth (PartQueue)
  ) u_part_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (dec_ar),
      .in_valid_i (accept && (dec_kind == KindPt)),
      .in_ready_o (part_room),
      .out_data_o (part_head),
      .out_valid_o(part_head_valid),
      .out_ready_i(part_pop),
      .count_o    (part_count)
  );

  assign part_pop = part_head_valid && !part_active_q;
  assign part_beats = (part_left_q > 9'(PartBeats)) ? 9'(PartBeats) : part_left_q;
  assign part_issue = part_active_q && (!pt_ar_valid_q || pt_ar_ready_i) &&
      (credit_q >= CreditW'(part_beats));
  assign part_aligned = part_q.addr & ~((ADDR_W'(1) << part_q.size) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_active_q <= 1'b0;
      part_q        <= '0;
      part_left_q   <= '0;
      credit_q      <= CreditW'(PtDepth);
      pt_ar_valid_q <= 1'b0;
      pt_ar_q       <= '0;
    end else begin
      if (part_pop) begin
        part_active_q <= 1'b1;
        part_q        <= part_head;
        part_left_q   <= 9'(part_head.len) + 9'd1;
      end

      if (pt_ar_valid_q && pt_ar_ready_i) pt_ar_valid_q <= 1'b0;
      if (part_issue) begin
        pt_ar_valid_q <= 1'b1;
        pt_ar_q.id    <= mst_id(ID_PT, PtIndex);
        pt_ar_q.addr  <= part_q.addr;
        pt_ar_q.len   <= 8'(part_beats - 9'd1);
        pt_ar_q.size  <= part_q.size;
        pt_ar_q.burst <= part_q.burst;
        pt_ar_q.lock  <= 1'b0;
        pt_ar_q.cache <= part_q.cache;
        pt_ar_q.prot  <= part_q.prot;
        pt_ar_q.qos   <= part_q.qos;
        part_left_q   <= part_left_q - part_beats;
        if (part_q.burst != BURST_FIXED) begin
          part_q.addr <= part_aligned + (ADDR_W'(part_beats) << part_q.size);
        end
        if (part_left_q == part_beats) part_active_q <= 1'b0;
      end

      if (part_issue && !pt_pop_i) credit_q <= credit_q - CreditW'(part_beats);
      else if (part_issue && pt_pop_i) credit_q <= credit_q - CreditW'(part_beats) + 1'b1;
      else if (pt_pop_i) credit_q <= credit_q + 1'b1;
    end
  end

  assign pt_ar_o = pt_ar_q;
  assign pt_ar_valid_o = pt_ar_valid_q;

  // IDLE
  assign idle_o = (dec_count_q == '0) && !walk_valid_q && !hazard_valid_q && !out_valid_q &&
      !part_head_valid && !part_active_q && !pt_ar_valid_q && (credit_q == CreditW'(PtDepth)) &&
      (outstanding_q == '0) && !close_valid_q;

  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{dec_addr, part_count, part_q.len};  // the request carries the address
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !ar_ready_o);
  a_piece_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   piece_valid_o && !piece_ready_i |=> piece_valid_o && $stable(
      piece_o
  ));
  a_pt_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_ar_valid_o && !pt_ar_ready_i |=> pt_ar_valid_o && $stable(
      pt_ar_o
  ));
  a_piece_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_emit |-> piece_beats != '0);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(PtDepth));
  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_pop_i |-> credit_q != CreditW'(PtDepth));
  a_part_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   part_issue |-> part_beats <= 9'(PartBeats));
  a_done_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_done_valid_i |-> outstanding_q[burst_done_id_i] != '0);
  a_class_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && (outstanding_q[dec_ar.id] != '0) |->
                   id_pt_q[dec_ar.id] == (dec_kind == KindPt));
  a_close_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(close_req_valid_o));
  if (Texture) begin : g_texture_checks
    a_piece_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     walk_emit && (walk_kind_q == KindSurface) && !walk_single_q |->
                     (SB_OFS_W + 1)'(walk_offset_q) +
                     ((SB_OFS_W + 1)'(piece_beats) << walk_size_q) <= span_end);
    a_tile_mask_surface :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     piece_valid_o && !piece_o.pt && !piece_o.err |-> piece_o.tile_mask != '0);
  end else begin : g_display_checks
    a_tile_mask_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     piece_valid_o |-> piece_o.tile_mask == '1);
  end
  a_uv_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   piece_valid_o && piece_o.sb_fmt.plane |->
                   !piece_o.pt && fmt_video(
      piece_o.sb_fmt.format
  ));
`endif

endmodule
