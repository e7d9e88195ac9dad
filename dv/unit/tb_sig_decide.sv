`timescale 1ns / 1ps

module tb_sig_decide;
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int MaxRuns = cfg_field(Cfg, CfgMaxRuns);
  localparam int NumRegions = 3;
  localparam int NumSbs = 4000;  // at most, +sbs=N runs fewer
  localparam int Watchdog = 600000;
  localparam int PhaseCycles = 150;
  localparam logic [PAGE_W-1:0] PoolPage = 28'h00C_4000;
  localparam logic [POOL_PAGES_W-1:0] PoolPages = 22'd40;
  localparam int PageUnits = 128;  // 32-byte units in a 4 KB page

  // Surface kinds of the stimulus
  localparam int KindTwo = 0;
  localparam int KindThree = 1;
  localparam int KindCompact = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT PORTS
  typedef logic [NUM_TILES-1:0][LEN_W-1:0] tile_lens_t;
  typedef logic [NUM_TILES-1:0][SB_OFS_W-1:0] tile_offsets_t;
  typedef logic [SIG_BEATS-1:0][DATA_W-1:0] sig_t;

  logic hdr_beat_valid;
  logic [AB_IDX_W-1:0] hdr_beat_ab;
  skf_hdr_t hdr_beat;
  logic enc_len_valid;
  logic [AB_IDX_W-1:0] enc_len_ab;
  tile_lens_t enc_len;
  logic hdr_plan_valid;
  logic [AB_IDX_W-1:0] hdr_plan_ab;
  logic enc_plan_valid;
  logic [AB_IDX_W-1:0] enc_plan_ab;
  skf_sb_fmt_t [NumAb-1:0] slot_sb_fmt;
  logic [NumAb-1:0] slot_elim_en;
  logic [NumAb-1:0] slot_tile_elim;
  logic [NumAb-1:0] slot_compact;
  logic [NumAb-1:0][EPOCH_W-1:0] slot_epoch;
  logic [NumAb-1:0][PAGE_W-1:0] slot_body_page;
  logic [NumAb-1:0][NumRegions-1:0][ADDR_W-1:0] slot_body_addr;
  logic [NumAb-1:0] slot_merged;
  logic [NumAb-1:0] slot_prefetch_err;
  logic [NumAb-1:0] slot_hdr_err;
  logic [NumAb-1:0] slot_hdr_corrupt;
  logic [NumAb-1:0] slot_hdr_fault;
  logic [NumAb-1:0] slot_hdr_match;
  skf_hdr_t [NumAb-1:0] slot_old_hdr;
  logic [NumAb-1:0][CRC_W-1:0] slot_old_digest;
  sig_t [NumAb-1:0] slot_old_sig;
  sig_t [NumAb-1:0] slot_new_sig;
  skf_enc_result_t [NumAb-1:0] slot_enc;
  logic issue_valid;
  logic [AB_IDX_W-1:0] issue_ab;
  logic issue_ready;
  skf_alloc_req_t alloc;
  logic alloc_valid;
  logic alloc_ready;
  skf_alloc_rsp_t alloc_rsp;
  logic commit_valid;
  logic commit_ready;
  logic [AB_IDX_W-1:0] commit_ab;
  logic commit_eliminate;
  logic commit_partial;
  logic [NUM_TILES-1:0] commit_changed;
  tile_offsets_t commit_packed_offset;
  tile_offsets_t commit_tile_offset;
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

  skf_sig_decide #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .pool_pages_i          (PoolPages),
      .hdr_beat_valid_i      (hdr_beat_valid),
      .hdr_beat_ab_i         (hdr_beat_ab),
      .hdr_beat_i            (hdr_beat),
      .enc_len_valid_i       (enc_len_valid),
      .enc_len_ab_i          (enc_len_ab),
      .enc_len_i             (enc_len),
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
      .slot_body_addr_i      (slot_body_addr),
      .slot_merged_i         (slot_merged),
      .slot_prefetch_err_i   (slot_prefetch_err),
      .slot_hdr_err_i        (slot_hdr_err),
      .slot_hdr_corrupt_i    (slot_hdr_corrupt),
      .slot_hdr_fault_i      (slot_hdr_fault),
      .slot_hdr_match_i      (slot_hdr_match),
      .slot_old_hdr_i        (slot_old_hdr),
      .slot_old_digest_i     (slot_old_digest),
      .slot_old_sig_i        (slot_old_sig),
      .slot_new_sig_i        (slot_new_sig),
      .slot_enc_i            (slot_enc),
      .issue_valid_i         (issue_valid),
      .issue_ab_i            (issue_ab),
      .issue_ready_o         (issue_ready),
      .alloc_o               (alloc),
      .alloc_valid_o         (alloc_valid),
      .alloc_ready_i         (alloc_ready),
      .alloc_rsp_i           (alloc_rsp),
      .commit_valid_o        (commit_valid),
      .commit_ready_i        (commit_ready),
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

  // REFERENCE RULES
  // Written from the format and interface specifications and the pool rules, without the package
  // helper functions, so that a slip shared by the design and its helpers shows up here.
  function automatic int tile_bytes(skf_sb_fmt_t sb_fmt);
    unique case (sb_fmt.format)
      FMT_R8: return 16;
      FMT_RG8, FMT_RGB565: return 32;
      FMT_RGBA8, FMT_RGB10A2: return 64;
      FMT_RGBA16F: return 128;
      FMT_YUV420_8: return sb_fmt.plane ? 32 : 16;
      default: return sb_fmt.plane ? 64 : 32;
    endcase
  endfunction

  function automatic int block_beats(int block_class);
    int table_beats[10] = '{2, 4, 6, 8, 12, 16, 24, 32, 48, 64};
    if (block_class < 0 || block_class > 9) return 0;
    return table_beats[block_class];
  endfunction

  function automatic int smallest_class(int beats);
    for (int candidate = 0; candidate < 10; candidate++) begin
      if (block_beats(candidate) >= beats) return candidate;
    end
    return 9;
  endfunction

  function automatic logic [31:0] crc32_sig(sig_t sig);
    logic [SIG_BEATS*DATA_W-1:0] flat;
    logic [31:0] crc;
    flat = sig;
    crc  = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < SIG_BEATS * DATA_W / 8; byte_index++) begin
      crc ^= 32'(flat[8*byte_index+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] crc16_hdr(skf_hdr_t hdr);
    logic [255:0] flat;
    logic [ 15:0] crc;
    flat = hdr;
    crc  = '0;
    for (int byte_index = 0; byte_index < 30; byte_index++) begin
      crc ^= {flat[8*byte_index+:8], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic int region_of(skf_hdr_t hdr);
    return {hdr.region_hi, hdr.half};
  endfunction

  function automatic logic [15:0] delta_of(skf_hdr_t hdr);
    return hdr.colour[47:32];
  endfunction

  function automatic logic [15:0] raw_of(skf_hdr_t hdr);
    return hdr.colour[63:48];
  endfunction

  function automatic skf_block_t block_of(skf_hdr_t hdr);
    return hdr.colour[63:32];
  endfunction

  function automatic int length_sum(tile_lens_t lengths);
    int total;
    total = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) total += int'(lengths[tile]);
    return total;
  endfunction

  function automatic int runs_of(logic [15:0] mask);
    int runs;
    runs = 1;
    for (int tile = 1; tile < NUM_TILES; tile++) if (mask[tile] != mask[tile-1]) runs++;
    return runs;
  endfunction

  // Header faults 2 to 7, with the compacted bit in rule 3
  function automatic logic field_fault(skf_hdr_t hdr, skf_sb_fmt_t sb_fmt, logic tile_elim,
                                       logic compact);
    tile_lens_t lengths;
    logic [15:0] raw_mask;
    int size;
    logic fault;
    lengths = hdr.len;
    raw_mask = raw_of(hdr);
    size = tile_bytes(sb_fmt);
    fault = (hdr.mode >= 2) || (region_of(hdr) == 3) || (region_of(hdr) == 2 && !tile_elim);
    if (hdr.mode == MODE_COMP) begin
      if (hdr.format != sb_fmt.format || hdr.plane != sb_fmt.plane) fault = 1'b1;
      if (hdr.layout != tile_elim || hdr.compact != compact) fault = 1'b1;
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (lengths[tile] == 0 || int'(lengths[tile]) > size) fault = 1'b1;
        if (tile_elim && raw_mask[tile] && int'(lengths[tile]) != size) fault = 1'b1;
      end
      // a compacted header has its block in place of the masks
      if (!tile_elim && !compact && delta_of(hdr) != '0) fault = 1'b1;
    end
    return fault;
  endfunction

  // Fault 8: compacted compressed header against the pool
  function automatic logic pool_fault(skf_hdr_t hdr);
    skf_block_t block;
    int beats;
    int body;
    block = block_of(hdr);
    beats = block_beats(int'(block.block_class));
    body  = (length_sum(hdr.len) + 31) / 32;
    if (block.block_class > 9) return 1'b1;
    if (beats < body) return 1'b1;
    if (int'(block.offset % PageUnits) + beats > PageUnits) return 1'b1;
    if (longint'(block.offset) + beats > longint'(PoolPages) * PageUnits) return 1'b1;
    return (hdr.body_page != PoolPage) || (region_of(hdr) != 0);
  endfunction

  // SB RECORDS
  typedef struct packed {
    logic [AB_IDX_W-1:0] ab;
    logic [1:0] kind;
    skf_sb_fmt_t sb_fmt;
    logic elim_en;
    logic merged;
    logic prefetch_err;
    logic hdr_err;
    logic [EPOCH_W-1:0] epoch;
    logic [PAGE_W-1:0] body_page;
    logic [NumRegions-1:0][ADDR_W-1:0] body_addr;
    skf_hdr_t old_hdr;
    logic [CRC_W-1:0] old_digest;
    sig_t old_sig;
    sig_t new_sig;
    skf_enc_result_t enc;
    logic rsp_ok;  // allocation response given to the SB
    skf_block_t rsp_block;
  } sb_t;

  sb_t sbs[NumSbs];

  function automatic skf_block_t random_block(int block_class);
    skf_block_t block;
    int page;
    int start;
    page = $urandom_range(int'(PoolPages) - 1);
    start = $urandom_range(PageUnits - block_beats(block_class));
    block.block_class = CLASS_W'(block_class);
    block.offset = BLOCK_OFS_W'(page * PageUnits + start);
    return block;
  endfunction

  function automatic sb_t make_sb(int kind);
    sb_t sb;
    tile_lens_t reserved;
    tile_lens_t new_len;
    logic [NumRegions-1:0][ADDR_W-1:0] addresses;
    logic [SIG_BEATS*DATA_W-1:0] old_sig;
    logic [SIG_BEATS*DATA_W-1:0] new_sig;
    logic [15:0] changed;
    int draw;
    int size;
    int total;
    logic compact;
    logic tile_elim;
    skf_fmt_e format;
    sb = '0;
    compact = (kind == KindCompact);
    tile_elim = (kind == KindThree);
    format = skf_fmt_e'($urandom_range(7));
    sb.kind = 2'(kind);
    sb.sb_fmt.format = format;
    sb.sb_fmt.plane = (format == FMT_YUV420_8 || format == FMT_YUV420_10) ? 1'($urandom) : 1'b0;
    size = tile_bytes(sb.sb_fmt);
    sb.elim_en = ($urandom_range(99) < 85);
    sb.merged = ($urandom_range(99) < 12);
    sb.hdr_err = ($urandom_range(99) < 4);
    sb.prefetch_err = sb.hdr_err || ($urandom_range(99) < 3);
    sb.epoch = EPOCH_W'($urandom);
    sb.body_page = compact ? PoolPage : PAGE_W'($urandom);
    for (int region = 0; region < NumRegions; region++) begin
      addresses[region] = {sb.body_page, 12'h000} + ADDR_W'(region * size * NUM_TILES);
    end
    sb.body_addr = addresses;

    // new data: signatures, a changed mask and the encoder result
    for (int word = 0; word < NUM_TILES; word++) new_sig[32*word+:32] = $urandom;
    sb.new_sig = new_sig;
    draw = $urandom_range(9);
    case (draw)
      0, 1, 2, 3: changed = '0;
      4, 5, 6: changed = 16'(1) << $urandom_range(15) | 16'(1) << $urandom_range(15);
      7: changed = (16'(1) << $urandom_range(15)) | (16'(3) << $urandom_range(14));
      default: changed = 16'($urandom);
    endcase
    old_sig = new_sig;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (changed[tile]) old_sig[32*tile+:32] ^= 32'($urandom_range(255) + 1);
    end
    sb.old_sig = old_sig;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      reserved[tile] = ($urandom_range(3) == 0) ? LEN_W'(size) :
          LEN_W'($urandom_range(size - 1) + 1);
      if (changed[tile] && $urandom_range(4) == 0) begin
        new_len[tile] = LEN_W'($urandom_range(size - 1) + 1);
      end else if ($urandom_range(5) == 0) begin
        new_len[tile] = LEN_W'(size);
      end else begin
        new_len[tile] = LEN_W'($urandom_range(int'(reserved[tile]) - 1) + 1);
      end
    end
    total = length_sum(new_len);
    sb.enc.ab = '0;
    sb.enc.solid = ($urandom_range(99) < 12);
    sb.enc.len = new_len;
    sb.enc.colour = {$urandom, $urandom};
    sb.enc.body_beats = BEATS_W'((total + 31) / 32);

    // old header, good for the slot unless one fault is drawn
    sb.old_hdr.mode = ($urandom_range(99) < 78) ? MODE_COMP : MODE_SOLID;
    sb.old_hdr.format = format;
    sb.old_hdr.plane = sb.sb_fmt.plane;
    sb.old_hdr.sig_valid = 1'b1;
    sb.old_hdr.epoch = sb.epoch;
    sb.old_hdr.layout = tile_elim;
    sb.old_hdr.compact = compact;
    sb.old_hdr.body_page = sb.body_page;
    if (tile_elim) begin
      sb.old_hdr.half = 1'($urandom_range(2) % 2);
      sb.old_hdr.region_hi = !sb.old_hdr.half && ($urandom_range(1) == 1);
    end else if (!compact) begin
      sb.old_hdr.half = 1'($urandom);
    end
    if (sb.old_hdr.mode == MODE_COMP) begin
      logic [15:0] raw;
      logic [15:0] delta;
      int block_class;
      int room;
      block_class = smallest_class((length_sum(reserved) + 31) / 32);

      // a body that fills its block exactly, or a block one class too small
      if (compact && $urandom_range(2) == 0) begin
        total = length_sum(reserved);
        for (int tile = 0; tile < NUM_TILES; tile++) begin
          room = size - int'(reserved[tile]);
          if (room > 32 * block_beats(block_class) - total)
            room = 32 * block_beats(block_class) - total;
          reserved[tile] = reserved[tile] + LEN_W'(room);
          total += room;
        end
      end
      if (compact && block_class > 0 && $urandom_range(19) == 0) block_class--;
      sb.old_hdr.len = reserved;
      for (int tile = 0; tile < NUM_TILES; tile++) raw[tile] = (int'(reserved[tile]) == size);
      delta = ($urandom_range(5) == 0) ? 16'($urandom) : ($urandom_range(1) ? 16'h00F0 : 16'h0000);
      if (compact) begin
        sb.old_hdr.colour = {random_block(block_class), crc32_sig(sb.old_sig)};
      end else if (tile_elim) begin
        sb.old_hdr.colour = {raw, delta, crc32_sig(sb.old_sig)};
      end else begin
        sb.old_hdr.colour = {32'h0, crc32_sig(sb.old_sig)};
      end
    end else begin
      sb.old_hdr.len[3:0] = crc32_sig(sb.old_sig);
      sb.old_hdr.colour   = {$urandom, $urandom};
    end
    draw = $urandom_range(39);
    case (draw)
      0: sb.old_hdr.epoch++;
      1: sb.old_hdr.sig_valid = 1'b0;
      2: sb.old_hdr.compact = !sb.old_hdr.compact;
      3: sb.old_hdr.body_page++;
      4: sb.old_hdr.format = sb.old_hdr.format + 3'd1;
      5: sb.old_hdr.mode = MODE_RSVD2;
      6: {sb.old_hdr.region_hi, sb.old_hdr.half} = 2'($urandom_range(3));
      7: begin
        reserved[$urandom_range(15)] = 8'd0;
        sb.old_hdr.len = reserved;
      end
      8: sb.old_hdr.colour[63:60] = 4'($urandom_range(15, 10));
      9: sb.old_hdr.colour[59:32] = 28'(int'(PoolPages) * PageUnits - 1);
      10: sb.old_hdr.colour[38:32] = 7'h7F;
      11: sb.old_hdr.colour[63:60] = 4'd0;
      12: sb.old_hdr.layout = !sb.old_hdr.layout;
      13: sb.old_hdr = '0;
      default: ;
    endcase
    sb.old_hdr.check = crc16_hdr(sb.old_hdr);
    if ($urandom_range(39) == 0) sb.old_hdr.check ^= 16'(1) << $urandom_range(15);
    sb.old_digest = ($urandom_range(49) == 0) ? 32'($urandom) : crc32_sig(sb.old_sig);
    return sb;
  endfunction

  // The signature cache's verdicts, from the rules of "Elimination" and "Header faults"
  function automatic logic sb_corrupt(sb_t sb);
    return (sb.old_hdr.check != crc16_hdr(sb.old_hdr)) || (sb.old_hdr.mode >= 2);
  endfunction

  function automatic logic sb_fault(sb_t sb);
    return sb_corrupt(sb) ||
        field_fault(sb.old_hdr, sb.sb_fmt, sb.kind == KindThree, sb.kind == KindCompact);
  endfunction

  function automatic logic sb_match(sb_t sb);
    return !sb_fault(sb) && sb.old_hdr.sig_valid && (sb.old_hdr.format == sb.sb_fmt.format) &&
        (sb.old_hdr.plane == sb.sb_fmt.plane) && (sb.old_hdr.layout == (sb.kind == KindThree)) &&
        (sb.old_hdr.epoch == sb.epoch) && (sb.old_hdr.body_page == sb.body_page) &&
        (sb.old_hdr.compact || sb.kind != KindCompact);
  endfunction

  function automatic logic sb_pool_fault(sb_t sb);
    return (sb.kind == KindCompact) && (sb.old_hdr.mode == MODE_COMP) && pool_fault(sb.old_hdr);
  endfunction

  function automatic logic [15:0] sb_changed(sb_t sb);
    logic [15:0] changed;
    logic [SIG_BEATS*DATA_W-1:0] old_sig;
    logic [SIG_BEATS*DATA_W-1:0] new_sig;
    old_sig = sb.old_sig;
    new_sig = sb.new_sig;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      changed[tile] = (old_sig[32*tile+:32] != new_sig[32*tile+:32]);
    end
    return changed;
  endfunction

  function automatic logic sb_trust(sb_t sb);
    logic [CRC_W-1:0] digest;
    digest = (sb.old_hdr.mode == MODE_SOLID) ? sb.old_hdr.len[3:0] : sb.old_hdr.colour[31:0];
    return !sb.prefetch_err && sb_match(sb) && !sb_pool_fault(sb) && (sb.old_digest == digest);
  endfunction

  function automatic logic sb_eliminate(sb_t sb);
    return !sb.merged && sb.elim_en && sb_trust(sb) && (sb_changed(sb) == '0);
  endfunction

  function automatic logic sb_alloc(sb_t sb);
    return (sb.kind == KindCompact) && !sb_eliminate(sb) && !sb.enc.solid;
  endfunction

  // Offsets of the records: prefix sums of lengths
  function automatic tile_offsets_t offsets_of(tile_lens_t lengths);
    tile_offsets_t offsets;
    int sum;
    sum = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      offsets[tile] = SB_OFS_W'(sum);
      sum += int'(lengths[tile]);
    end
    return offsets;
  endfunction

  function automatic int partial_beats(sb_t sb);
    tile_offsets_t offsets;
    tile_lens_t reserved;
    logic [15:0] changed;
    int beats;
    reserved = sb.old_hdr.len;
    offsets = offsets_of(reserved);
    changed = sb_changed(sb);
    beats = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (changed[tile]) begin
        beats += (int'(offsets[tile]) + int'(reserved[tile]) + 31) / 32 - int'(offsets[tile]) / 32;
      end
    end
    return beats;
  endfunction

  function automatic logic sb_partial(sb_t sb);
    tile_lens_t reserved;
    tile_lens_t new_len;
    logic [15:0] changed;
    logic fit;
    logic candidate;
    logic runs_ok;
    logic beats_ok;
    reserved = sb.old_hdr.len;
    new_len = sb.enc.len;
    changed = sb_changed(sb);
    fit = 1'b1;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (changed[tile] && new_len[tile] > reserved[tile]) fit = 1'b0;
    end
    candidate = (sb.kind == KindThree) && sb.elim_en && sb_trust(sb) &&
        (sb.old_hdr.mode == MODE_COMP) && !sb.enc.solid && (changed != '0) && fit;
    runs_ok = runs_of(delta_of(sb.old_hdr) ^ changed) <= MaxRuns;
    beats_ok = partial_beats(sb) < int'(sb.enc.body_beats);
    return candidate && runs_ok && beats_ok;
  endfunction

  function automatic int sb_region(sb_t sb);
    int old_region;
    old_region = region_of(sb.old_hdr);
    if (sb_partial(sb)) return old_region;
    if (sb.kind == KindCompact || sb_corrupt(sb) || sb.hdr_err) return 0;
    if (sb.kind == KindThree) return (old_region == 3) ? 0 : (old_region + 2) % 3;
    return sb.old_hdr.half ? 0 : 1;
  endfunction

  function automatic skf_hdr_t sb_header(sb_t sb);
    skf_hdr_t hdr;
    logic [31:0] digest;
    logic [15:0] changed;
    logic [15:0] raw;
    logic [15:0] old_raw;
    tile_lens_t new_len;
    logic partial;
    int region;
    hdr = '0;
    digest = crc32_sig(sb.new_sig);
    changed = sb_changed(sb);
    old_raw = raw_of(sb.old_hdr);
    partial = sb_partial(sb);
    region = sb_region(sb);
    hdr.mode = sb.enc.solid ? MODE_SOLID : MODE_COMP;
    hdr.format = sb.sb_fmt.format;
    hdr.plane = sb.sb_fmt.plane;
    hdr.sig_valid = 1'b1;
    hdr.half = region[0];
    hdr.region_hi = region[1];
    hdr.layout = (sb.kind == KindThree);
    hdr.compact = (sb.kind == KindCompact);
    hdr.epoch = sb.epoch;
    hdr.body_page = sb.body_page;
    if (sb.enc.solid) begin
      hdr.len[3:0] = digest;
      hdr.colour   = sb.enc.colour;
    end else begin
      hdr.len = partial ? sb.old_hdr.len : sb.enc.len;
      new_len = sb.enc.len;
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        raw[tile] = (partial && !changed[tile]) ?
            old_raw[tile] : (int'(new_len[tile]) == tile_bytes(sb.sb_fmt));
      end
      if (sb.kind == KindCompact) begin
        hdr.colour = {sb.rsp_block, digest};
      end else if (sb.kind == KindThree) begin
        hdr.colour = {raw, partial ? (delta_of(sb.old_hdr) ^ changed) : 16'h0, digest};
      end else begin
        hdr.colour = {32'h0, digest};
      end
    end
    hdr.check = crc16_hdr(hdr);
    return hdr;
  endfunction

  // STIMULUS AND CHECKS
  int errors;
  int produced;
  int committed;
  int issue_queue[$];  // SBs created, in issue order
  int alloc_queue[$];  // issued SBs that take a block
  int commit_queue[$];  // issued SBs, in commit order
  int pending_hdr[$];
  int pending_enc[$];
  logic [NumAb-1:0] busy;
  logic [NumAb-1:0] hdr_planned;
  logic [NumAb-1:0] enc_planned;
  int commit_ready_pct;
  int alloc_ready_pct;

  // outcome counts
  int count_eliminated;
  int count_partial;
  int count_full;
  int count_solid;
  int count_merged_alloc;
  int count_alloc;
  int count_alloc_fail;
  int count_free_old;
  int count_leak_old;
  int count_poison;
  int count_fallback;
  int count_alloc_wait;
  int count_alloc_wait_blocked;  // request waits while the commit is back-pressured
  int count_grant_blocked;  // block taken while the decision cannot advance
  int count_compact_eliminated;
  int count_compact_solid_free;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL tb_sig_decide cycle %0t: %s", $time, text);
  endtask

  task automatic check_commit(int id);
    sb_t sb;
    logic eliminate;
    logic partial;
    logic written;
    logic fault;
    logic named;
    skf_hdr_t hdr;
    logic alloc_needed;
    tile_offsets_t packed_offsets;
    tile_offsets_t tile_offsets;
    int beats;
    sb = sbs[id];
    eliminate = sb_eliminate(sb);
    partial = sb_partial(sb);
    alloc_needed = sb_alloc(sb);
    written = !eliminate && !(alloc_needed && !sb.rsp_ok);
    fault = sb.hdr_err || sb_fault(sb) || sb_pool_fault(sb);
    named = !fault && (sb.old_hdr.mode == MODE_COMP);
    hdr = sb_header(sb);
    packed_offsets = offsets_of(sb.enc.len);
    tile_offsets = partial ? offsets_of(sb.old_hdr.len) : packed_offsets;
    beats = sb.enc.solid ? 0 : partial ? partial_beats(sb) : int'(sb.enc.body_beats);
    if (commit_ab != sb.ab)
      fail($sformatf("SB %0d: buffer %0d, expected %0d", id, commit_ab, sb.ab));
    if (commit_eliminate != eliminate || commit_partial != partial) begin
      fail($sformatf(
           "SB %0d kind %0d: eliminate, partial %b%b, expected %b%b",
           id,
           sb.kind,
           commit_eliminate,
           commit_partial,
           eliminate,
           partial
           ));
    end
    if (commit_changed != (eliminate ? 16'h0 : partial ? sb_changed(sb) : 16'hFFFF)) begin
      fail($sformatf("SB %0d: changed %h", id, commit_changed));
    end
    if (commit_poison != (sb.hdr_err && sb.kind != KindCompact)) begin
      fail($sformatf("SB %0d: poison %b", id, commit_poison));
    end
    if (commit_alloc != (alloc_needed && sb.rsp_ok) ||
        commit_alloc_fail != (alloc_needed && !sb.rsp_ok)) begin
      fail($sformatf("SB %0d: alloc %b alloc_fail %b", id, commit_alloc, commit_alloc_fail));
    end
    if (commit_alloc && commit_new_block != sb.rsp_block) begin
      fail($sformatf("SB %0d: new block %h, expected %h", id, commit_new_block, sb.rsp_block));
    end
    if (commit_free_old != (sb.kind == KindCompact && written && named) ||
        commit_leak_old != (sb.kind == KindCompact && written && fault)) begin
      fail($sformatf(
           "SB %0d: free_old %b leak_old %b, old header fault %b",
           id,
           commit_free_old,
           commit_leak_old,
           fault
           ));
    end
    if (commit_free_old && commit_old_block != block_of(sb.old_hdr)) begin
      fail($sformatf("SB %0d: old block %h", id, commit_old_block));
    end
    if (written) begin
      if (commit_hdr != hdr) begin
        fail($sformatf("SB %0d kind %0d: header %h, expected %h", id, sb.kind, commit_hdr, hdr));
      end
      if (int'(commit_body_beats) != beats) begin
        fail($sformatf("SB %0d: body beats %0d, expected %0d", id, commit_body_beats, beats));
      end
      if (commit_packed_offset != packed_offsets || commit_tile_offset != tile_offsets) begin
        fail($sformatf("SB %0d: record offsets", id));
      end
      if (beats != 0) begin
        logic [NumRegions-1:0][ADDR_W-1:0] addresses;
        logic [ADDR_W-1:0] address;
        addresses = sb.body_addr;
        address = (sb.kind == KindCompact) ?
            {PoolPage, 12'h000} + ADDR_W'(sb.rsp_block.offset) * 32 :
            addresses[partial ? 0 : sb_region(sb)];
        if (commit_body_addr != address) begin
          fail($sformatf("SB %0d: body address %h, expected %h", id, commit_body_addr, address));
        end
      end
    end

    // outcome counts
    if (eliminate) count_eliminated++;
    if (partial) count_partial++;
    if (!eliminate && !partial && !sb.enc.solid) count_full++;
    if (!eliminate && sb.enc.solid) count_solid++;
    if (sb_alloc(sb) && sb.merged) count_merged_alloc++;
    if (commit_alloc) count_alloc++;
    if (commit_alloc_fail) count_alloc_fail++;
    if (commit_free_old) count_free_old++;
    if (commit_leak_old) count_leak_old++;
    if (commit_poison) count_poison++;
    if (eliminate && sb.kind == KindCompact) count_compact_eliminated++;
    if (commit_free_old && sb.enc.solid) count_compact_solid_free++;
  endtask

  // Allocation response proposed for the oldest SB that waits for a block
  function automatic skf_alloc_rsp_t propose_rsp();
    skf_alloc_rsp_t rsp;
    sb_t sb;
    int block_class;
    rsp = {1'b0, 32'($urandom)};
    if (alloc_queue.size() == 0) return rsp;
    sb = sbs[alloc_queue[0]];
    block_class = smallest_class(int'(sb.enc.body_beats));
    if ($urandom_range(99) < 88) begin
      if ($urandom_range(3) == 0) block_class = block_class + $urandom_range(9 - block_class);
      rsp.ok = 1'b1;
      rsp.block = random_block(block_class);
    end
    return rsp;
  endfunction

  task automatic new_sb();
    int  ab;
    int  kind;
    sb_t sb;
    ab = -1;
    for (int index = 0; index < NumAb; index++) begin
      if (!busy[index] && ab < 0 && $urandom_range(1) == 0) ab = index;
    end
    if (ab < 0) return;
    kind = $urandom_range(9);
    kind = (kind < 2) ? KindTwo : (kind < 5) ? KindThree : KindCompact;
    sb = make_sb(kind);
    sb.ab = AB_IDX_W'(ab);
    sb.enc.ab = AB_IDX_W'(ab);
    sbs[produced] = sb;
    busy[ab] = 1'b1;
    hdr_planned[ab] = 1'b0;
    enc_planned[ab] = 1'b0;
    slot_sb_fmt[ab] = sb.sb_fmt;
    slot_elim_en[ab] = sb.elim_en;
    slot_tile_elim[ab] = (kind == KindThree);
    slot_compact[ab] = (kind == KindCompact);
    slot_epoch[ab] = sb.epoch;
    slot_body_page[ab] = sb.body_page;
    slot_body_addr[ab] = sb.body_addr;
    slot_merged[ab] = sb.merged;
    slot_prefetch_err[ab] = sb.prefetch_err;
    slot_hdr_err[ab] = sb.hdr_err;
    slot_hdr_corrupt[ab] = sb_corrupt(sb);
    slot_hdr_fault[ab] = sb_fault(sb);
    slot_hdr_match[ab] = sb_match(sb);
    slot_old_hdr[ab] = sb.old_hdr;
    slot_old_digest[ab] = sb.old_digest;
    slot_old_sig[ab] = sb.old_sig;
    slot_new_sig[ab] = sb.new_sig;
    slot_enc[ab] = sb.enc;
    issue_queue.push_back(produced);
    pending_hdr.push_back(produced);
    pending_enc.push_back(produced);
    produced++;
  endtask

  // Allocation request: the class asked for, and the response taken in the ready cycle
  task automatic take_alloc();
    sb_t sb;
    int  id;
    int  block_class;
    if (alloc_queue.size() == 0) begin
      fail("allocation request with no SB that needs a block");
      return;
    end
    id = alloc_queue[0];
    sb = sbs[id];
    block_class = smallest_class(int'(sb.enc.body_beats));
    if (int'(alloc.min_class) != block_class) begin
      fail($sformatf("SB %0d: min_class %0d for %0d beats", id, alloc.min_class, sb.enc.body_beats
           ));
    end
    if (!alloc_ready) count_alloc_wait++;
    if (!alloc_ready && commit_valid && !commit_ready) count_alloc_wait_blocked++;
    if (alloc_ready && commit_valid && !commit_ready) count_grant_blocked++;
    if (alloc_ready) begin
      if (alloc_rsp.ok && int'(alloc_rsp.block.block_class) > block_class) count_fallback++;
      sb.rsp_ok = alloc_rsp.ok;
      sb.rsp_block = alloc_rsp.block;
      sbs[id] = sb;
      void'(alloc_queue.pop_front());
    end
  endtask

  initial begin
    int  seed;
    int  sb_count;
    int  cycle;
    int  id;
    sb_t sb;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sbs=%d", sb_count) || sb_count > NumSbs) sb_count = NumSbs;
    void'($urandom(seed));
    errors = 0;
    produced = 0;
    committed = 0;
    busy = '0;
    hdr_planned = '0;
    enc_planned = '0;
    hdr_beat_valid = 1'b0;
    hdr_beat_ab = '0;
    hdr_beat = '0;
    enc_len_valid = 1'b0;
    enc_len_ab = '0;
    enc_len = '0;
    slot_sb_fmt = '0;
    slot_elim_en = '0;
    slot_tile_elim = '0;
    slot_compact = '0;
    slot_epoch = '0;
    slot_body_page = '0;
    slot_body_addr = '0;
    slot_merged = '0;
    slot_prefetch_err = '0;
    slot_hdr_err = '0;
    slot_hdr_corrupt = '0;
    slot_hdr_fault = '0;
    slot_hdr_match = '0;
    slot_old_hdr = '0;
    slot_old_digest = '0;
    slot_old_sig = '0;
    slot_new_sig = '0;
    slot_enc = '0;
    issue_valid = 1'b0;
    issue_ab = '0;
    alloc_ready = 1'b0;
    alloc_rsp = '0;
    commit_ready = 1'b0;
    commit_ready_pct = 100;
    alloc_ready_pct = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    while (committed < sb_count && cycle < Watchdog) begin
      @(negedge clk);
      cycle++;

      // back-pressure phases: free, light, heavy and stopped on each side
      if (cycle % PhaseCycles == 0) begin
        int pick;
        pick = $urandom_range(7);
        commit_ready_pct = (pick < 2) ? 100 : (pick < 4) ? 60 : (pick < 6) ? 15 : 0;
        pick = $urandom_range(7);
        alloc_ready_pct = (pick < 2) ? 100 : (pick < 4) ? 50 : (pick < 6) ? 10 : 0;
      end
      commit_ready = ($urandom_range(99) < commit_ready_pct);
      alloc_ready = ($urandom_range(99) < alloc_ready_pct);
      alloc_rsp = propose_rsp();

      // old header beats and encoder results of new SBs, one of each a cycle at most
      hdr_beat_valid = 1'b0;
      enc_len_valid = 1'b0;
      if (produced < sb_count && $urandom_range(2) == 0) new_sb();
      if (pending_hdr.size() != 0 && $urandom_range(1) == 0) begin
        sb = sbs[pending_hdr.pop_front()];
        hdr_beat_valid = 1'b1;
        hdr_beat_ab = sb.ab;
        hdr_beat = sb.old_hdr;
      end
      if (pending_enc.size() != 0 && $urandom_range(1) == 0) begin
        sb = sbs[pending_enc.pop_front()];
        enc_len_valid = 1'b1;
        enc_len_ab = sb.ab;
        enc_len = sb.enc.len;
      end

      // issue the oldest SB once both of its plans are written
      issue_valid = 1'b0;
      if (issue_queue.size() != 0) begin
        sb = sbs[issue_queue[0]];
        issue_valid = hdr_planned[sb.ab] && enc_planned[sb.ab];
        issue_ab = sb.ab;
      end
      #0.1;

      // handshakes at the coming edge
      if (hdr_plan_valid) hdr_planned[hdr_plan_ab] = 1'b1;
      if (enc_plan_valid) enc_planned[enc_plan_ab] = 1'b1;
      if (alloc_valid) take_alloc();
      if (commit_valid && commit_ready) begin
        if (commit_queue.size() == 0) begin
          fail("commit with no SB issued");
        end else begin
          id = commit_queue.pop_front();
          check_commit(id);
          sb = sbs[id];
          busy[sb.ab] = 1'b0;
          committed++;
        end
      end
      if (issue_valid && issue_ready) begin
        id = issue_queue.pop_front();
        commit_queue.push_back(id);
        if (sb_alloc(sbs[id])) alloc_queue.push_back(id);
      end
    end

    // every path of the pipeline must have been taken
    if (committed < sb_count)
      fail($sformatf("time-out: %0d of %0d SBs committed", committed, sb_count));
    if (count_eliminated == 0 || count_partial == 0 || count_full == 0 || count_solid == 0 ||
        count_alloc == 0 || count_alloc_fail == 0 || count_free_old == 0 || count_leak_old == 0 ||
        count_poison == 0 || count_fallback == 0 || count_merged_alloc == 0 ||
        count_alloc_wait == 0 || count_alloc_wait_blocked == 0 || count_grant_blocked == 0 ||
        count_compact_eliminated == 0 || count_compact_solid_free == 0) begin
      fail("a commit kind or a stall was never reached");
    end
    $display("tb_sig_decide: %0d SBs, %0d eliminated (%0d compacted), %0d partial, %0d full",
             committed, count_eliminated, count_compact_eliminated, count_partial, count_full);
    $display("tb_sig_decide: %0d solid, %0d blocks taken (%0d merged, %0d of a larger class)",
             count_solid, count_alloc, count_merged_alloc, count_fallback);
    $display("tb_sig_decide: %0d failed, %0d free_old (%0d solid), %0d leak_old, %0d poison",
             count_alloc_fail, count_free_old, count_compact_solid_free, count_leak_old,
             count_poison);
    $display("tb_sig_decide: %0d allocation waits, %0d under commit back-pressure, %0d grants held",
             count_alloc_wait, count_alloc_wait_blocked, count_grant_blocked);
    if (errors != 0) $fatal(1, "FAIL tb_sig_decide: %0d errors", errors);
    $display("PASS tb_sig_decide (%0d SBs, %0d cycles)", committed, cycle);
    $finish;
  end

endmodule
