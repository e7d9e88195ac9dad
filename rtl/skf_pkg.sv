// Shared parameters, types and helper functions of Skimmia-FBC.
package skf_pkg;

  // BUS WIDTHS
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned SLV_ID_W = 4;
  localparam int unsigned MST_ID_W = 6;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // AXI CONSTANTS
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // SURFACE GEOMETRY
  localparam int unsigned NUM_SURF = 16;
  localparam int unsigned SURF_W = 4;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned SIZE_W = 16;  // surface size in 4 KB pages
  localparam int unsigned SB_IDX_W = 20;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned NUM_TILES = 16;
  localparam int unsigned TILE_PIX = 16;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = 5;
  localparam int unsigned SB_BYTES_MAX = 2048;
  localparam int unsigned SB_OFS_W = 11;  // byte offset inside the largest SB
  localparam int unsigned SB_BEATS_MAX = SB_BYTES_MAX / BEAT_BYTES;
  localparam int unsigned BEAT_W = 6;  // beat index inside an SB
  localparam int unsigned BEATS_W = 7;  // beat count 0 to 64
  localparam int unsigned TILE_BYTES_MAX = SB_BYTES_MAX / NUM_TILES;
  localparam int unsigned PIX_BYTES_MAX = 8;
  localparam int unsigned CH_MAX = 4;
  localparam int unsigned SAMPLE_W = 17;  // widest coded channel (RGBA16F chroma)
  localparam int unsigned WCODE_W = 5;
  localparam int unsigned COLOUR_W = 64;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned SIG_BEATS = 2;

  // INDEX WIDTHS (upper bounds for the configuration below)
  localparam int unsigned AB_IDX_W = 2;
  localparam int unsigned SLOT_IDX_W = 5;  // 8 display slots, 32 texture slots
  localparam int unsigned CE_IDX_W = 3;
  localparam int unsigned MSHR_IDX_W = 4;
  localparam int unsigned DEST_IDX_W = SLOT_IDX_W;  // decoder destination: slot or assembly buffer
  localparam int unsigned WINDOW_BYTES = 256;  // texture piece window, 8 beats
  localparam int unsigned WINDOW_SHIFT = 8;
  localparam int unsigned WINDOW_BEATS = WINDOW_BYTES / BEAT_BYTES;
  localparam int unsigned WINDOW_IDX_W = SB_OFS_W - WINDOW_SHIFT;  // window inside the largest SB

  // MASTER ID MAP
  localparam int unsigned ID_CLASS_W = 2;
  localparam int unsigned ID_INDEX_W = MST_ID_W - ID_CLASS_W;
  typedef enum logic [ID_CLASS_W-1:0] {
    ID_HDR  = 2'd0,  // header fetch, index = MSHR
    ID_BODY = 2'd1,  // body stream reads (index 0) and commit writes (index = commit entry)
    ID_WRP  = 2'd2,  // write-side prefetch, index = {1'b0, kind, buffer}
    ID_PT   = 2'd3   // pass-through, index 0 for reads, slave ID for writes
  } skf_id_class_e;

  // All pass-through reads share one ID, so memory returns them in issue order.
  localparam logic [ID_INDEX_W-1:0] PT_READ_INDEX = '0;

  // Ring entry writes of frees (class ID_BODY) and ring refill reads (class ID_WRP), above the
  // commit entry and assembly buffer indices
  localparam logic [ID_INDEX_W-1:0] FREE_WRITE_INDEX = 4'd8;
  localparam logic [ID_INDEX_W-1:0] REFILL_READ_INDEX = 4'd8;

  // Texture path reads: header fetches above the display MSHRs, its own body stream and
  // pass-through ID
  localparam logic [ID_INDEX_W-1:0] BODY_READ_INDEX = 4'd0;
  localparam logic [ID_INDEX_W-1:0] TEX_HDR_INDEX_BASE = 4'd8;
  localparam logic [ID_INDEX_W-1:0] TEX_BODY_READ_INDEX = 4'd1;
  localparam logic [ID_INDEX_W-1:0] TEX_PT_READ_INDEX = 4'd1;

  localparam logic PREFETCH_SIG = 1'b0;
  localparam logic PREFETCH_HDR = 1'b1;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_surf;
    int unsigned num_ab;
    int unsigned num_slot;
    int unsigned hc_sets;
    int unsigned hc_ways;
    int unsigned num_mshr;
    int unsigned num_commit;
    int unsigned rd_credits;
    int unsigned wr_credits;
    int unsigned rd_pool_read;
    int unsigned rd_pool_write;
    int unsigned rd_pool_pt;
    int unsigned body_fifo_beats;
    int unsigned piece_queue;
    int unsigned pt_ret_beats;
    int unsigned pt_part_beats;
    int unsigned max_runs;
    int unsigned rd_pool_refill;
    int unsigned pool_queue;
    int unsigned pool_frees;
    int unsigned tex_hc_sets;
    int unsigned tex_hc_ways;
    int unsigned tex_num_mshr;
    int unsigned tex_num_slot;
    int unsigned tex_rd_credits;
    int unsigned tex_body_fifo_beats;
    int unsigned tex_piece_queue;
    int unsigned tex_pt_ret_beats;
  } skf_cfg_t;

  typedef enum int unsigned {
    CfgNumSurf,
    CfgNumAb,
    CfgNumSlot,
    CfgHcSets,
    CfgHcWays,
    CfgNumMshr,
    CfgNumCommit,
    CfgRdCredits,
    CfgWrCredits,
    CfgRdPoolRead,
    CfgRdPoolWrite,
    CfgRdPoolPt,
    CfgBodyFifoBeats,
    CfgPieceQueue,
    CfgPtRetBeats,
    CfgPtPartBeats,
    CfgMaxRuns,
    CfgRdPoolRefill,
    CfgPoolQueue,
    CfgPoolFrees,
    CfgTexHcSets,
    CfgTexHcWays,
    CfgTexNumMshr,
    CfgTexNumSlot,
    CfgTexRdCredits,
    CfgTexBodyFifoBeats,
    CfgTexPieceQueue,
    CfgTexPtRetBeats,
    CfgFieldCount
  } skf_cfg_field_e;

  localparam skf_cfg_t SKF_CFG_DEFAULT = '{
      32'd16,  // num_surf
      32'd4,  // num_ab
      32'd8,  // num_slot
      32'd16,  // hc_sets
      32'd4,  // hc_ways
      32'd8,  // num_mshr
      32'd8,  // num_commit
      32'd32,  // rd_credits
      32'd16,  // wr_credits
      32'd16,  // rd_pool_read
      32'd8,  // rd_pool_write
      32'd4,  // rd_pool_pt
      32'd128,  // body_fifo_beats
      32'd16,  // piece_queue
      32'd128,  // pt_ret_beats
      32'd16,  // pt_part_beats
      32'd4,  // max_runs: body runs of a partially rewritten SB
      32'd1,  // rd_pool_refill: read credits reserved for ring refills
      32'd16,  // pool_queue: prefetched ring entries per block class
      32'd8,  // pool_frees: ring entry writes in flight
      32'd8,  // tex_hc_sets
      32'd4,  // tex_hc_ways
      32'd8,  // tex_num_mshr
      32'd32,  // tex_num_slot: texture return slots of one window each
      32'd16,  // tex_rd_credits: master reads of the texture path
      32'd64,  // tex_body_fifo_beats
      32'd32,  // tex_piece_queue: at least tex_num_slot
      32'd64  // tex_pt_ret_beats
  };

  // Icarus Verilog 13 refuses Cfg.num_ab and the like in constant expressions, so fields are read
  // by index.
  function automatic int unsigned cfg_field(skf_cfg_t cfg, skf_cfg_field_e field);
    logic [$bits(skf_cfg_t)-1:0] flat;
    flat = cfg;
    return flat[$bits(skf_cfg_t)-32*(int'(field)+1)+:32];
  endfunction

  function automatic skf_cfg_t cfg_set(skf_cfg_t cfg, skf_cfg_field_e field, int unsigned value);
    logic [$bits(skf_cfg_t)-1:0] flat;
    flat = cfg;
    flat[$bits(skf_cfg_t)-32*(int'(field)+1)+:32] = value;
    return flat;
  endfunction

  // Configuration of the texture read path: the read units take it in place of Cfg, with the
  // texture sizes in the fields they read.
  function automatic skf_cfg_t tex_cfg(skf_cfg_t cfg);
    skf_cfg_t tex;
    tex = cfg;
    tex = cfg_set(tex, CfgHcSets, cfg_field(cfg, CfgTexHcSets));
    tex = cfg_set(tex, CfgHcWays, cfg_field(cfg, CfgTexHcWays));
    tex = cfg_set(tex, CfgNumMshr, cfg_field(cfg, CfgTexNumMshr));
    tex = cfg_set(tex, CfgNumSlot, cfg_field(cfg, CfgTexNumSlot));
    tex = cfg_set(tex, CfgRdCredits, cfg_field(cfg, CfgTexRdCredits));
    tex = cfg_set(tex, CfgBodyFifoBeats, cfg_field(cfg, CfgTexBodyFifoBeats));
    tex = cfg_set(tex, CfgPieceQueue, cfg_field(cfg, CfgTexPieceQueue));
    tex = cfg_set(tex, CfgPtRetBeats, cfg_field(cfg, CfgTexPtRetBeats));
    return tex;
  endfunction

  // SURFACE FORMATS
  // Codes of SURF_CFG and of the header's format field
  typedef enum logic [2:0] {
    FMT_R8        = 3'd0,
    FMT_RG8       = 3'd1,
    FMT_RGB565    = 3'd2,
    FMT_RGBA8     = 3'd3,
    FMT_RGB10A2   = 3'd4,
    FMT_RGBA16F   = 3'd5,
    FMT_YUV420_8  = 3'd6,
    FMT_YUV420_10 = 3'd7
  } skf_fmt_e;

  // SB format: surface format and plane (1 for the UV plane of a video surface)
  typedef struct packed {
    logic plane;
    skf_fmt_e format;
  } skf_sb_fmt_t;

  localparam int unsigned SB_FMT_W = $bits(skf_sb_fmt_t);

  // Coding formats, used inside the encoder and decoder only
  typedef enum logic [2:0] {
    CODE_R8      = 3'd0,
    CODE_RG8     = 3'd1,
    CODE_RGB565  = 3'd2,
    CODE_RGBA8   = 3'd3,
    CODE_RGB10A2 = 3'd4,
    CODE_RGBA16F = 3'd5,
    CODE_Y10     = 3'd6,
    CODE_UV10    = 3'd7
  } skf_code_e;

  function automatic logic fmt_video(skf_fmt_e format);
    return format == FMT_YUV420_8 || format == FMT_YUV420_10;
  endfunction

  // Coding format of an SB. S, T and the solid pixel bytes all follow from it.
  function automatic skf_code_e sb_code(skf_sb_fmt_t sb_fmt);
    unique case (sb_fmt.format)
      FMT_YUV420_8: return skf_code_e'(sb_fmt.plane ? CODE_RG8 : CODE_R8);
      FMT_YUV420_10: return skf_code_e'(sb_fmt.plane ? CODE_UV10 : CODE_Y10);
      default: return skf_code_e'(sb_fmt.format);
    endcase
  endfunction

  // log2 of the SB size in bytes
  function automatic logic [3:0] code_sb_shift(skf_code_e code);
    unique case (code)
      CODE_R8: return 4'd8;
      CODE_RG8, CODE_RGB565, CODE_Y10: return 4'd9;
      CODE_RGBA16F: return 4'd11;
      default: return 4'd10;
    endcase
  endfunction

  // log2 of the pixel size in bytes, which is also the solid colour size
  function automatic logic [1:0] code_pix_shift(skf_code_e code);
    return 2'(code_sb_shift(code) - 4'd8);
  endfunction

  // tile size T in bytes
  function automatic logic [LEN_W:0] code_tile_bytes(skf_code_e code);
    return (LEN_W + 1)'(1) << (code_sb_shift(code) - 4'd4);
  endfunction

  // SB size in beats
  function automatic logic [BEATS_W-1:0] code_sb_beats(skf_code_e code);
    return BEATS_W'(1) << (code_sb_shift(code) - 4'd5);
  endfunction

  // Coded width n of channel c, zero for a channel that the coding format does not have
  function automatic logic [4:0] code_channel_bits(skf_code_e code, int unsigned channel);
    logic [CH_MAX-1:0][4:0] bits;
    unique case (code)
      CODE_R8:      bits = {5'd0, 5'd0, 5'd0, 5'd8};
      CODE_RG8:     bits = {5'd0, 5'd0, 5'd8, 5'd8};
      CODE_RGB565:  bits = {5'd0, 5'd7, 5'd7, 5'd6};
      CODE_RGBA8:   bits = {5'd8, 5'd9, 5'd9, 5'd8};
      CODE_RGB10A2: bits = {5'd2, 5'd11, 5'd11, 5'd10};
      CODE_RGBA16F: bits = {5'd16, 5'd17, 5'd17, 5'd16};
      CODE_Y10:     bits = {5'd0, 5'd0, 5'd0, 5'd10};
      CODE_UV10:    bits = {5'd0, 5'd0, 5'd10, 5'd10};
      default:      bits = '0;
    endcase
    return bits[channel];
  endfunction

  // Client beats of one decoded tile group (two R8 tiles, or one tile of any other format)
  function automatic logic [2:0] code_group_beats(skf_code_e code);
    unique case (code)
      CODE_RGBA8, CODE_RGB10A2, CODE_UV10: return 3'd2;
      CODE_RGBA16F: return 3'd4;
      default: return 3'd1;
    endcase
  endfunction

  function automatic logic [3:0] sb_shift(skf_sb_fmt_t sb_fmt);
    return code_sb_shift(sb_code(sb_fmt));
  endfunction

  function automatic logic [LEN_W:0] sb_tile_bytes(skf_sb_fmt_t sb_fmt);
    return code_tile_bytes(sb_code(sb_fmt));
  endfunction

  function automatic logic [BEATS_W-1:0] sb_beats(skf_sb_fmt_t sb_fmt);
    return code_sb_beats(sb_code(sb_fmt));
  endfunction

  // DESCRIPTORS
  typedef struct packed {
    logic enable;
    logic elim_en;
    logic tile_elim;  // three-region body slots; the active copy holds tile_elim && !compact
    logic compact;  // bodies in blocks of the page pool
    skf_fmt_e format;
    logic [PAGE_W-1:0] base_page;
    logic [SIZE_W-1:0] size_pages;
    logic [PAGE_W-1:0] hdr_page;
    logic [PAGE_W-1:0] body_page;
    logic [PAGE_W-1:0] sig_page;
    logic [SIZE_W-1:0] plane_pages;  // chroma plane start, video surfaces only
    logic [EPOCH_W-1:0] epoch;
    // derived at FRAME from the fields above, active copies only
    logic [PAGE_W:0] split_page;  // first UV page, or the end page of a single-plane surface
    logic [PAGE_W-1:0] uv_base_page;  // base less the plane offset, with UV SB j at j*S above it
    logic [PAGE_W-1:0] uv_body_page;  // body base less two (three with tile_elim) plane offsets
  } skf_desc_t;

  typedef struct packed {
    logic [SURF_W-1:0]   surf;
    logic [SB_IDX_W-1:0] sb;
  } skf_key_t;

  // HEADER
  typedef enum logic [1:0] {
    MODE_SOLID = 2'd0,
    MODE_COMP  = 2'd1,
    MODE_RSVD2 = 2'd2,
    MODE_RSVD3 = 2'd3
  } skf_mode_e;

  typedef struct packed {
    logic [15:0] check;
    logic rsvd;
    logic compact;  // compacted layout, body in a pool block
    logic layout;  // three-region layout
    logic region_hi;  // region bit 1
    logic [PAGE_W-1:0] body_page;
    logic [COLOUR_W-1:0] colour;  // solid colour; compressed: digest, then masks or block
    logic [NUM_TILES-1:0][LEN_W-1:0] len;  // tile lengths or reservations; digest in len[3:0] when solid
    logic [EPOCH_W-1:0] epoch;
    logic plane;
    logic half;  // region bit 0, the live half of a two-region header
    logic sig_valid;
    logic [2:0] format;
    logic [1:0] mode;
  } skf_hdr_t;

  // All zero with the check code inverted, so it fails its check and names no live half
  localparam skf_hdr_t HDR_POISON = skf_hdr_t'({16'hFFFF, 240'h0});

  function automatic skf_sb_fmt_t hdr_sb_fmt(skf_hdr_t hdr);
    skf_sb_fmt_t sb_fmt;
    sb_fmt.plane  = hdr.plane;
    sb_fmt.format = skf_fmt_e'(hdr.format);
    return sb_fmt;
  endfunction

  // BODY REGIONS
  // A two-region slot has halves 0 and 1. A three-region slot has regions 0 to 2: tile t is live in
  // the base region b, or in region_next(b) when its delta mask bit is set.
  localparam int unsigned REGION_W = 2;
  typedef logic [REGION_W-1:0] skf_region_t;

  function automatic skf_region_t hdr_region(skf_hdr_t hdr);
    return {hdr.region_hi, hdr.half};
  endfunction

  function automatic logic [NUM_TILES-1:0] hdr_delta(skf_hdr_t hdr);
    return hdr.colour[CRC_W+:NUM_TILES];
  endfunction

  function automatic logic [NUM_TILES-1:0] hdr_raw(skf_hdr_t hdr);
    return hdr.colour[CRC_W+NUM_TILES+:NUM_TILES];
  endfunction

  // (r + 1) mod 3 and (r + 2) mod 3
  function automatic skf_region_t region_next(skf_region_t region);
    return (region == 2'd2) ? 2'd0 : region + 2'd1;
  endfunction

  function automatic skf_region_t region_free(skf_region_t region);
    return (region == 2'd0) ? 2'd2 : region - 2'd1;
  endfunction

  // Runs of equal bits in tile order
  function automatic logic [4:0] mask_runs(logic [NUM_TILES-1:0] mask);
    logic [4:0] runs;
    runs = 5'd1;
    for (int tile = 1; tile < NUM_TILES; tile++) begin
      runs += 5'(mask[tile] != mask[tile-1]);
    end
    return runs;
  endfunction

  // Raw tiles: the raw mask of a three-region header, length T in a two-region one
  function automatic logic [NUM_TILES-1:0] hdr_tile_raw(skf_hdr_t hdr, logic [LEN_W:0] tile_bytes);
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    logic [NUM_TILES-1:0] raw;
    lengths = hdr.len;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      raw[tile] = ({1'b0, lengths[tile]} == tile_bytes);
    end
    return hdr.layout ? hdr_raw(hdr) : raw;
  endfunction

  // Header faults 2 to 7 of the format specification. Fault 1, the check code, is tested apart.
  function automatic logic hdr_field_fault(skf_hdr_t hdr, skf_sb_fmt_t sb_fmt, logic tile_elim,
                                           logic compact);
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    logic [NUM_TILES-1:0] raw_mask;
    logic [LEN_W:0] tile_bytes;
    logic len_fault;
    logic raw_fault;
    logic comp_fault;
    lengths    = hdr.len;
    raw_mask   = hdr_raw(hdr);
    tile_bytes = sb_tile_bytes(sb_fmt);
    len_fault  = 1'b0;
    raw_fault  = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      len_fault |= (lengths[tile] == '0) || ({1'b0, lengths[tile]} > tile_bytes);
      raw_fault |= raw_mask[tile] && ({1'b0, lengths[tile]} != tile_bytes);
    end
    comp_fault = (hdr_sb_fmt(hdr) != sb_fmt) || (hdr.layout != tile_elim) ||
        (hdr.compact != compact) || len_fault ||
        (tile_elim ? raw_fault : (!compact && hdr_delta(hdr) != '0));
    return hdr.mode[1] || (hdr_region(hdr) == 2'd3) || (!tile_elim && hdr_region(hdr) == 2'd2) ||
        ((hdr.mode == MODE_COMP) && comp_fault);
  endfunction

  // BODY POOL
  // Blocks of ten classes carved from 4 KB pages, each class with a free ring of 4-byte entries
  localparam int unsigned NUM_CLASSES = 10;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned BLOCK_OFS_W = 28;  // block offset from POOL_BASE in 32-byte units
  localparam int unsigned POOL_PAGES_W = 22;  // up to 2^21 pages, the reach of a block offset
  localparam int unsigned PAGE_UNIT_SHIFT = PAGE_SHIFT - BEAT_SHIFT;  // 32-byte units per page, log2
  localparam int unsigned RING_LOG_W = 5;
  localparam int unsigned RING_LOG_MIN = 3;
  localparam int unsigned RING_LOG_MAX = 20;
  localparam int unsigned RING_PTR_W = RING_LOG_MAX + 1;  // entry index and lap bit
  localparam int unsigned RING_ENTRY_BYTES = 4;
  localparam int unsigned RING_BEAT_ENTRIES = BEAT_BYTES / RING_ENTRY_BYTES;
  localparam int unsigned LEAK_INC_W = 4;

  typedef logic [CLASS_W-1:0] skf_class_t;

  // Bytes 22 to 25 of a compacted compressed header: class in the top four bits
  typedef struct packed {
    skf_class_t block_class;
    logic [BLOCK_OFS_W-1:0] offset;
  } skf_block_t;

  function automatic logic [BEATS_W-1:0] class_beats(skf_class_t block_class);
    unique case (block_class)
      4'd0: return BEATS_W'(2);
      4'd1: return BEATS_W'(4);
      4'd2: return BEATS_W'(6);
      4'd3: return BEATS_W'(8);
      4'd4: return BEATS_W'(12);
      4'd5: return BEATS_W'(16);
      4'd6: return BEATS_W'(24);
      4'd7: return BEATS_W'(32);
      4'd8: return BEATS_W'(48);
      4'd9: return BEATS_W'(64);
      default: return '0;
    endcase
  endfunction

  // Smallest class of at least the given beats (1 to 64)
  function automatic skf_class_t beats_class(logic [BEATS_W-1:0] beats);
    skf_class_t block_class;
    block_class = skf_class_t'(NUM_CLASSES - 1);
    for (int candidate = NUM_CLASSES - 2; candidate >= 0; candidate--) begin
      if (beats <= class_beats(skf_class_t'(candidate))) block_class = skf_class_t'(candidate);
    end
    return block_class;
  endfunction

  // Class above 9, block past the end of the pool, or block across a 4 KB boundary
  function automatic logic block_fault(skf_block_t block, logic [POOL_PAGES_W-1:0] pool_pages);
    logic [BLOCK_OFS_W:0] block_end;
    logic [PAGE_UNIT_SHIFT:0] page_end;
    block_end = {1'b0, block.offset} + (BLOCK_OFS_W + 1)'(class_beats(block.block_class));
    page_end = {1'b0, block.offset[PAGE_UNIT_SHIFT-1:0]} +
        (PAGE_UNIT_SHIFT + 1)'(class_beats(block.block_class));
    return (block.block_class >= CLASS_W'(NUM_CLASSES)) ||
        (page_end > (PAGE_UNIT_SHIFT + 1)'(1 << PAGE_UNIT_SHIFT)) ||
        (block_end > ((BLOCK_OFS_W + 1)'(pool_pages) << PAGE_UNIT_SHIFT));
  endfunction

  function automatic skf_block_t hdr_block(skf_hdr_t hdr);
    return skf_block_t'(hdr.colour[CRC_W+:CLASS_W+BLOCK_OFS_W]);
  endfunction

  // ceil(sum(len) / 32) of a compressed header
  function automatic logic [BEATS_W-1:0] hdr_body_beats(skf_hdr_t hdr);
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    logic [SB_OFS_W:0] total;
    lengths = hdr.len;
    total = '0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      total += (SB_OFS_W + 1)'(lengths[tile]);
    end
    return BEATS_W'((total + (SB_OFS_W + 1)'(BEAT_BYTES - 1)) >> BEAT_SHIFT);
  endfunction

  // Faults of a compacted compressed header beyond those of hdr_field_fault: class, block
  // range, body page and region
  function automatic logic hdr_block_fault(skf_hdr_t hdr, logic [PAGE_W-1:0] pool_page,
                                           logic [POOL_PAGES_W-1:0] pool_pages);
    skf_block_t block;
    block = hdr_block(hdr);
    return block_fault(block, pool_pages) ||
        (class_beats(block.block_class) < hdr_body_beats(hdr)) || (hdr.body_page != pool_page) ||
        (hdr_region(hdr) != '0);
  endfunction

  // Active pool registers
  typedef struct packed {
    logic [ADDR_W-1:BEAT_SHIFT] base;  // ring base, 32-byte aligned
    logic [RING_LOG_W-1:0] size_log;  // 2^size_log entries; 3 to 20, else the class is off
  } skf_ring_cfg_t;

  typedef struct packed {
    logic [PAGE_W-1:0] base_page;
    logic [POOL_PAGES_W-1:0] pages;
    skf_ring_cfg_t [NUM_CLASSES-1:0] ring;
  } skf_pool_cfg_t;

  // Ring pointers applied by a FRAME, with the classes whose registers were written since the last
  // one. Pointers count modulo 2^(size_log + 1).
  typedef struct packed {
    logic pool;  // POOL_BASE or POOL_PAGES written: every prefetched entry is dropped
    logic [NUM_CLASSES-1:0] ring;  // any ring register of the class written
    logic [NUM_CLASSES-1:0] head;
    logic [NUM_CLASSES-1:0] tail;
    logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] head_value;
    logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] tail_value;
  } skf_pool_load_t;

  // Pointer mask of a ring: size_log index bits and the lap bit
  function automatic logic [RING_PTR_W-1:0] ring_ptr_mask(logic [RING_LOG_W-1:0] size_log);
    logic [RING_PTR_W-1:0] mask;
    for (int position = 0; position < RING_PTR_W; position++) begin
      mask[position] = (RING_LOG_W'(position) <= size_log);
    end
    return mask;
  endfunction

  function automatic logic [CRC_W-1:0] hdr_digest(skf_hdr_t hdr);
    if (hdr.mode == MODE_SOLID) return hdr.len[3:0];
    return hdr.colour[CRC_W-1:0];
  endfunction

  // CRC-32 (zlib, reflected) of whole bytes, data least significant byte first
  function automatic logic [CRC_W-1:0] crc32_byte(logic [CRC_W-1:0] crc, logic [7:0] data);
    logic [CRC_W-1:0] next;
    next = crc ^ CRC_W'(data);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
    end
    return next;
  endfunction

  // CRC-16/XMODEM step of one byte, most significant bit first
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] next;
    next = crc ^ {data, 8'h00};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[15] ? (next << 1) ^ 16'h1021 : next << 1;
    end
    return next;
  endfunction

  // Header check code over bytes 0 to 29. Each code bit is the parity of a constant set of header
  // bits (the code is linear with a zero start), which synthesizes as balanced XOR trees.
  localparam int unsigned CHECK_IN_W = 240;

  function automatic logic [16*CHECK_IN_W-1:0] hdr_check_masks();
    logic [16*CHECK_IN_W-1:0] masks;
    logic [CHECK_IN_W-1:0] unit;
    logic [15:0] response;
    for (int in_bit = 0; in_bit < CHECK_IN_W; in_bit++) begin
      unit = '0;
      unit[in_bit] = 1'b1;
      response = '0;
      for (int byte_index = 0; byte_index < 30; byte_index++) begin
        response = crc16_byte(response, unit[8*byte_index+:8]);
      end
      for (int out_bit = 0; out_bit < 16; out_bit++) begin
        masks[out_bit*CHECK_IN_W+in_bit] = response[out_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [16*CHECK_IN_W-1:0] HDR_CHECK_MASKS = hdr_check_masks();

  function automatic logic [15:0] hdr_check_code(skf_hdr_t hdr);
    logic [255:0] flat;
    logic [ 15:0] code;
    flat = hdr;
    for (int out_bit = 0; out_bit < 16; out_bit++) begin
      code[out_bit] = ^(flat[CHECK_IN_W-1:0] & HDR_CHECK_MASKS[out_bit*CHECK_IN_W+:CHECK_IN_W]);
    end
    return code;
  endfunction

  // AXI4 CHANNELS, SLAVE PORT
  typedef struct packed {
    logic [SLV_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } skf_axi_slv_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } skf_axi_w_t;

  typedef struct packed {
    logic [SLV_ID_W-1:0] id;
    logic [1:0] resp;
  } skf_axi_slv_b_t;

  typedef struct packed {
    logic [SLV_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } skf_axi_slv_r_t;

  typedef struct packed {
    skf_axi_slv_ax_t aw;
    logic aw_valid;
    skf_axi_w_t w;
    logic w_valid;
    logic b_ready;
    skf_axi_slv_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } skf_axi_slv_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    skf_axi_slv_b_t b;
    logic b_valid;
    logic ar_ready;
    skf_axi_slv_r_t r;
    logic r_valid;
  } skf_axi_slv_rsp_t;

  // AXI4 CHANNELS, MASTER PORT
  typedef struct packed {
    logic [MST_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } skf_axi_mst_ax_t;

  typedef struct packed {
    logic [MST_ID_W-1:0] id;
    logic [1:0] resp;
  } skf_axi_mst_b_t;

  typedef struct packed {
    logic [MST_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } skf_axi_mst_r_t;

  typedef struct packed {
    skf_axi_mst_ax_t aw;
    logic aw_valid;
    skf_axi_w_t w;
    logic w_valid;
    logic b_ready;
    skf_axi_mst_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } skf_axi_mst_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    skf_axi_mst_b_t b;
    logic b_valid;
    logic ar_ready;
    skf_axi_mst_r_t r;
    logic r_valid;
  } skf_axi_mst_rsp_t;

  // APB4
  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_STRB_W-1:0] pstrb;
  } skf_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_W-1:0] prdata;
    logic pslverr;
  } skf_apb_rsp_t;

  // WRITE PATH BOUNDARIES

  // Assembly buffer beat streamed to the signature and encoder pipelines
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_sb_fmt_t sb_fmt;
    logic [BEAT_W-1:0] beat;
    logic first;
    logic last;
    logic [DATA_W-1:0] data;
  } skf_enc_beat_t;

  // Tile CRCs of one SB
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic [NUM_TILES-1:0][CRC_W-1:0] crc;
  } skf_sig_result_t;

  // Transformed tile group (two tiles in R8) with the base in sample 0 and zigzag codes after it
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_sb_fmt_t sb_fmt;
    skf_code_e code;
    logic [3:0] tile;  // first tile of the group
    logic pair;
    logic sb_last;
    logic low_bits;  // Y10 or UV10 tile with a nonzero bit in 5:0 of a word, stored raw
    logic [1:0][CH_MAX-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] sample;
    logic [TILE_BYTES_MAX*8-1:0] raw;  // client bytes of the group, first byte lowest
  } skf_enc_tile_t;

  // In-place write of packed body bytes into an assembly buffer
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic [BEAT_W-1:0]   beat;
    logic [STRB_W-1:0]   strb;
    logic [DATA_W-1:0]   data;
  } skf_ab_write_t;

  // Encoder result of one SB, issued after its last body write
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic solid;
    logic [NUM_TILES-1:0][LEN_W-1:0] len;
    logic [COLOUR_W-1:0] colour;
    logic [BEATS_W-1:0] body_beats;
  } skf_enc_result_t;

  // Tile group after width selection, with the SB summary on the last group
  localparam int unsigned ENC_FIELD_W = (TILE_PIX - 1) * SAMPLE_W;  // residuals of one channel
  localparam int unsigned ENC_PAIR_FIELD_W = (TILE_PIX - 1) * 8;  // residuals of an R8 tile
  localparam int unsigned ENC_HEAD_W = 86;  // width codes and bases of RGBA16F
  localparam int unsigned ENC_PAIR_HEAD_W = 12;  // width code and base of an R8 tile
  localparam int unsigned ENC_STEP_W = 6;  // widths of the channels ahead, up to 50
  localparam int unsigned ENC_GROUP_LEN_W = 8;  // group bytes, up to 128

  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_code_e code;
    logic pair;
    logic last;
    logic [CH_MAX-1:0][ENC_STEP_W-1:0] steps;
    logic raw0;
    logic raw1;
    logic [ENC_GROUP_LEN_W-1:0] len0;
    logic [ENC_GROUP_LEN_W-1:0] len1;
    logic [CH_MAX-1:0][ENC_FIELD_W-1:0] field0;
    logic [ENC_PAIR_FIELD_W-1:0] field1;
    logic [ENC_HEAD_W-1:0] head0;
    logic [ENC_PAIR_HEAD_W-1:0] head1;
    logic [TILE_BYTES_MAX*8-1:0] raw;
    logic solid;
    logic [NUM_TILES-1:0][LEN_W-1:0] len;
    logic [COLOUR_W-1:0] colour;
  } skf_enc_group_t;

  // Buffer events from the write front
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
  } skf_ab_event_t;

  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic partial;
  } skf_ab_close_t;

  // Commit request from the signature cache to the write engine
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_key_t key;
    logic eliminate;
    logic merged;
    logic poison;  // old header read failed twice: poisoned header before the body
    logic partial;  // rewrite the changed tiles only
    logic [NUM_TILES-1:0] changed;  // tiles whose signature differs from the stored one
    logic [NUM_TILES-1:0][LEN_W-1:0] new_len;  // record lengths as packed in the buffer
    logic [NUM_TILES-1:0][SB_OFS_W-1:0] packed_offset;  // record starts in the buffer
    logic [NUM_TILES-1:0][SB_OFS_W-1:0] tile_offset;  // reservation starts in a region
    logic [ADDR_W-1:0] hdr_addr;
    logic [ADDR_W-1:0] body_addr;  // full: the half or region written; partial: region 0
    logic [ADDR_W-1:0] sig_addr;
    logic [BEATS_W-1:0] body_beats;  // partial: summed over the tile bursts
    logic [SB_OFS_W:0] sb_bytes;
    skf_hdr_t hdr;
    logic [SIG_BEATS-1:0][DATA_W-1:0] sig;
    logic compact;  // compacted surface
    logic alloc_fail;  // no class could serve: nothing is written, POOL_EMPTY
    logic alloc;  // new_block was taken for the body at body_addr
    skf_block_t new_block;
    logic free_old;  // old header was a good compacted compressed header under the current pool
    logic leak_old;  // old header faulty or unreadable: its block is counted as leaked
    skf_block_t old_block;
  } skf_commit_req_t;

  // Commit write kinds, in the order an entry issues them
  typedef enum logic [1:0] {
    WR_POISON = 2'd0,
    WR_BODY   = 2'd1,
    WR_SIG    = 2'd2,
    WR_HDR    = 2'd3
  } skf_wr_kind_e;

  // Commit burst whose AW was accepted and whose W beats are still to be sent
  typedef struct packed {
    logic [CE_IDX_W-1:0] entry;
    logic [AB_IDX_W-1:0] ab;
    skf_wr_kind_e kind;
    logic [BEATS_W-1:0] beats;
  } skf_wr_burst_t;

  // W beat being generated, for the entry's signature or header data
  typedef struct packed {
    logic [CE_IDX_W-1:0] entry;
    skf_wr_kind_e kind;
    logic [BEAT_W-1:0] beat;
  } skf_wr_beat_t;

  // Body beat read from an assembly buffer, data one cycle after the request
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic [BEAT_W-1:0]   beat;
  } skf_ab_read_t;

  // Commit entry allocated for an assembly buffer
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic [CE_IDX_W-1:0] entry;
  } skf_ce_alloc_t;

  // Header written at retirement, for the header cache
  typedef struct packed {
    skf_key_t key;
    logic drop;  // write error: drop the entry instead of updating it
    skf_hdr_t hdr;
  } skf_hdr_update_t;

  // Merge request: old header of a partial buffer
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic hdr_err;  // old header read failed, and so did its retry
    skf_hdr_t hdr;
  } skf_merge_req_t;

  // Counter event per SB
  typedef struct packed {
    logic [SURF_W-1:0] surf;
    logic eliminated;
    logic [SB_OFS_W:0] bytes_saved;
    logic [4:0] tiles_kept;  // tiles a partial commit left unwritten
  } skf_count_event_t;

  // POOL BOUNDARIES

  // Allocation for a compacted full commit. The response is valid in the cycle of ready.
  typedef struct packed {
    skf_class_t min_class;  // class of the body's beats
  } skf_alloc_req_t;

  typedef struct packed {
    logic ok;  // no class could serve when clear
    skf_block_t block;
  } skf_alloc_rsp_t;

  typedef enum logic [1:0] {
    FREE_OLD    = 2'd0,  // old block after the header's OKAY
    FREE_RETURN = 2'd1,  // new block after a body or signature write error
    FREE_LEAK   = 2'd2   // count one leaked block, write nothing
  } skf_free_kind_e;

  typedef struct packed {
    skf_free_kind_e kind;
    skf_block_t block;
  } skf_free_req_t;

  // Ring entry write, one beat with a 4-byte strobe on the write engine's bus
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BLOCK_OFS_W-1:0] offset;
  } skf_free_write_t;

  typedef struct packed {
    logic err;  // POOL_ERR
    logic [LEAK_INC_W-1:0] leak;  // blocks added to POOL_LEAK
  } skf_pool_event_t;

  typedef enum logic [1:0] {
    POOL_CAUSE_EMPTY = 2'd0,  // allocation failed
    POOL_CAUSE_OLD   = 2'd1   // old header faulty or unreadable, its block not freed
  } skf_pool_cause_e;

  typedef struct packed {
    skf_key_t key;
    skf_pool_cause_e cause;
  } skf_pool_log_t;

  // READ PATH BOUNDARIES

  // SB piece of a read burst
  typedef struct packed {
    logic [SLV_ID_W-1:0] id;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic pt;  // pass-through burst, returned from the pass-through queue
    logic err;  // return SLVERR with zero data, no lookup
    logic [SB_OFS_W-1:0] offset;  // byte offset of the first beat in the SB
    logic [2:0] size;
    logic [SB_OFS_W-1:0] wrap_mask;  // offset bits that wrap; all ones for INCR
    logic [8:0] beats;
    logic burst_first;
    logic burst_last;
    logic [NUM_TILES-1:0] tile_mask;  // tiles the piece reads, whole beats; all ones on the display port
  } skf_piece_t;

  // Header lookup from a newly allocated slot
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic [NUM_TILES-1:0] tile_mask;  // tiles to fetch and decode
  } skf_lookup_t;

  // Slot chosen for a surface piece in the read buffers
  typedef struct packed {
    logic hit;  // a live slot holds the key
    logic free;  // a slot can be allocated
    logic [SLOT_IDX_W-1:0] slot;  // the hit slot, else the least recently used free one
  } skf_rd_slot_pick_t;

  // Decoder progress of one slot
  typedef struct packed {
    logic [BEATS_W-1:0] written;  // beats written so far
    logic err;  // the job met an error, beats from here on are zero with SLVERR
  } skf_rd_slot_status_t;

  // Beat read from a slot, data one cycle later
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic [BEAT_W-1:0] row;
  } skf_rd_slot_read_t;

  // Head of the pass-through return queue and of the pass-through burst order
  typedef struct packed {
    logic beat_valid;  // a returned beat waits
    logic [1:0] resp;  // RRESP of that beat
    logic next_valid;  // a pass-through burst waits to be selected
    logic [SLV_ID_W-1:0] next_id;  // slave ID of that burst
  } skf_rd_pt_head_t;

  // Decoder job, pushed in body fetch order
  typedef struct packed {
    logic to_ab;  // merge into an assembly buffer instead of a slot
    logic [DEST_IDX_W-1:0] dest;
    skf_sb_fmt_t sb_fmt;
    logic solid;
    logic err;  // corrupt header or read error: zero data, flagged
    logic [NUM_TILES-1:0][LEN_W-1:0] len;  // lengths, or reservations in the three-region layout
    logic [NUM_TILES-1:0] raw;  // tiles stored raw
    logic [NUM_TILES-1:0] run_start;  // tiles that open a body run (tile 0 of a one-run body)
    logic [COLOUR_W-1:0] colour;
    logic [BEATS_W-1:0] body_beats;  // beats of the gathered body, ceil(sum(len) / 32)
    logic [BEATS_W-1:0] fetch_beats;  // beats fetched over all runs
    logic [NUM_TILES-1:0] tile_mask;  // tiles decoded and written; all ones but on the texture path
  } skf_dec_job_t;

  // Body beat from the master to the decoder
  typedef struct packed {
    logic err;
    logic last;
    logic [DATA_W-1:0] data;
  } skf_body_beat_t;

  // Decoded beat written into a slot or an assembly buffer
  typedef struct packed {
    logic to_ab;
    logic [DEST_IDX_W-1:0] dest;
    logic [BEAT_W-1:0] beat;
    logic last;
    logic err;
    logic [DATA_W-1:0] data;
  } skf_dec_write_t;

  // Header error event for the error log
  typedef struct packed {
    skf_key_t key;
    logic merge;
    logic texture;  // found on the texture port
  } skf_hdr_error_t;

  // REGISTER SETTINGS FOR THE MASTER PORT
  // Field order matches the QOS and WFLOOR registers.
  typedef struct packed {
    logic [7:0]  tex_ar_age;  // TEX_AR_AGE
    logic [3:0]  ar_texture;  // QOS[19:16]
    logic [15:0] floor_beats;
    logic [15:0] floor_window;
    logic [3:0]  ar_write;
    logic [3:0]  aw_urgent;
    logic [3:0]  aw_commit;
    logic [3:0]  ar_display;
  } skf_qos_t;

  // ADDRESS HELPERS
  function automatic logic [ADDR_W-1:0] page_addr(logic [PAGE_W-1:0] page);
    return {page, {PAGE_SHIFT{1'b0}}};
  endfunction

  function automatic logic [ADDR_W-1:0] hdr_addr(skf_desc_t desc, logic [SB_IDX_W-1:0] sb);
    return page_addr(desc.hdr_page) + (ADDR_W'(sb) << 5);
  endfunction

  function automatic logic [ADDR_W-1:0] sig_addr(skf_desc_t desc, logic [SB_IDX_W-1:0] sb);
    return page_addr(desc.sig_page) + (ADDR_W'(sb) << 6);
  endfunction

  // Body page of the SB's plane. The UV page folds the plane offset in, so the slot of any SB is
  // found from its header index alone.
  function automatic logic [PAGE_W-1:0] sb_body_page(skf_desc_t desc, skf_sb_fmt_t sb_fmt);
    return sb_fmt.plane ? desc.uv_body_page : desc.body_page;
  endfunction

  // Body slot at two (three with tile_elim) times the client offset of the SB, and the half or
  // region inside it
  function automatic logic [ADDR_W-1:0] body_addr(skf_desc_t desc, skf_sb_fmt_t sb_fmt,
                                                  logic [SB_IDX_W-1:0] sb, skf_region_t region);
    logic [3:0] shift;
    logic [ADDR_W-1:0] offset;
    shift  = sb_shift(sb_fmt);
    offset = ADDR_W'(sb) << shift;
    if (desc.tile_elim) begin
      return page_addr(sb_body_page(desc, sb_fmt)) + (offset << 1) + offset +
          (ADDR_W'(region) << shift);
    end
    return page_addr(sb_body_page(desc, sb_fmt)) + ((offset << 1) | (ADDR_W'(region[0]) << shift));
  endfunction

  // Body address of a pool block
  function automatic logic [ADDR_W-1:0] pool_block_addr(logic [PAGE_W-1:0] pool_page,
                                                        logic [BLOCK_OFS_W-1:0] offset);
    return page_addr(pool_page) + (ADDR_W'(offset) << BEAT_SHIFT);
  endfunction

  function automatic logic [MST_ID_W-1:0] mst_id(skf_id_class_e id_class,
                                                 logic [ID_INDEX_W-1:0] index);
    return {id_class, index};
  endfunction

  // BODY RUN SPANS
  localparam int unsigned RUN_IDX_W = $clog2(NUM_TILES);

  typedef struct packed {
    logic more;  // a later run follows
    logic [SB_OFS_W:0] start;  // first packed byte
    logic [SB_OFS_W:0] stop;  // first byte of the next run, or the body end
  } skf_run_span_t;

  typedef skf_run_span_t [NUM_TILES-1:0] skf_run_spans_t;

  // Packed byte range of each run of a body, from the tile ends, the tiles that open a run and the
  // run index of each tile
  function automatic skf_run_spans_t run_spans(logic [NUM_TILES-1:0][SB_OFS_W:0] tile_end,
                                               logic [NUM_TILES-1:0] run_start,
                                               logic [NUM_TILES-1:0][RUN_IDX_W-1:0] rank);
    logic [NUM_TILES-1:0][SB_OFS_W:0] tile_start;
    logic [NUM_TILES:0][SB_OFS_W:0] first;
    logic [NUM_TILES:0] exists;
    skf_run_spans_t spans;
    tile_start[0] = '0;
    for (int unsigned tile = 1; tile < NUM_TILES; tile++) begin
      tile_start[tile] = tile_end[tile-1];
    end

    // run k opens at the tile of rank k that starts a run
    first  = '0;
    exists = '0;
    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        if (run_start[tile] && (rank[tile] == RUN_IDX_W'(run))) begin
          first[run]  = first[run] | tile_start[tile];
          exists[run] = 1'b1;
        end
      end
    end

    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      skf_run_span_t span;
      span.more = exists[run+1];
      span.start = first[run];
      span.stop = exists[run+1] ? first[run+1] : tile_end[NUM_TILES-1];
      spans[run] = span;
    end
    return spans;
  endfunction

endpackage
