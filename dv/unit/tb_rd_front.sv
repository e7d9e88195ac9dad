// Unit testbench of skf_rd_front: SB split on both planes, pass-through parts, class order and hazards.
`timescale 1ns / 1ps
module tb_rd_front #(
    parameter bit Texture = 1'b0
);
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam skf_cfg_t PortCfg = Texture ? tex_cfg(Cfg) : Cfg;
  localparam int PtDepth = cfg_field(PortCfg, CfgPtRetBeats);
  localparam logic [ID_INDEX_W-1:0] PtIndex = Texture ? TEX_PT_READ_INDEX : PT_READ_INDEX;
  localparam int WindowBytes = 256;
  localparam int PartBeats = cfg_field(Cfg, CfgPtPartBeats);
  localparam int MaxPieces = 65536;
  localparam int MaxParts = 16384;
  localparam int NumBursts = 3000;
  localparam int NumVideoBursts = 2000;
  localparam int Watchdog = 3000;

  logic clk;
  logic rst_n;

  // DUT PORTS
  skf_axi_slv_ax_t ar;
  logic ar_valid;
  logic ar_ready;
  skf_desc_t [NUM_SURF-1:0] desc;
  logic hold;
  logic illegal;
  logic idle;
  skf_piece_t piece;
  logic piece_valid;
  logic piece_ready;
  logic [SLV_ID_W-1:0] burst_done_id;
  logic burst_done_valid;
  skf_axi_mst_ax_t pt_ar;
  logic pt_ar_valid;
  logic pt_ar_ready;
  logic pt_pop;
  logic [NumAb-1:0] ab_busy;
  skf_key_t [NumAb-1:0] ab_key;
  logic [NumAb-1:0] ab_free;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_ce_alloc_t ce_alloc;
  logic ce_alloc_valid;
  logic [NumCommit-1:0] ce_retire;
  skf_key_t close_req;
  logic close_req_valid;
  skf_key_t war_key;
  logic war_key_valid;
  logic war_busy;

  skf_rd_front #(
      .Cfg    (PortCfg),
      .Texture(Texture)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ar_i              (ar),
      .ar_valid_i        (ar_valid),
      .ar_ready_o        (ar_ready),
      .desc_i            (desc),
      .hold_i            (hold),
      .illegal_o         (illegal),
      .idle_o            (idle),
      .piece_o           (piece),
      .piece_valid_o     (piece_valid),
      .piece_ready_i     (piece_ready),
      .burst_done_id_i   (burst_done_id),
      .burst_done_valid_i(burst_done_valid),
      .pt_ar_o           (pt_ar),
      .pt_ar_valid_o     (pt_ar_valid),
      .pt_ar_ready_i     (pt_ar_ready),
      .pt_pop_i          (pt_pop),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_free_i         (ab_free),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .ce_alloc_i        (ce_alloc),
      .ce_alloc_valid_i  (ce_alloc_valid),
      .ce_retire_i       (ce_retire),
      .close_req_o       (close_req),
      .close_req_valid_o (close_req_valid),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  integer seed = 32'h5eed_0002;
  `include "dv/unit/tb_random.svh"

  // SURFACE MAP
  // Surface s sits at page 0x100 * (s + 1), 16 pages each. Surfaces 4 to 7 are video surfaces: two
  // planes, UV plane only, and Y plane only (plane offset equal to the size).
  localparam int NumSurfUsed = 8;
  localparam int SurfPages = 16;

  bit video_on;  // random bursts go to the video surfaces

  function automatic skf_fmt_e surf_format(input int surf);
    case (surf)
      0: return FMT_R8;
      1: return FMT_RG8;
      2: return FMT_RGBA8;
      3: return FMT_RGBA16F;
      4, 6: return FMT_YUV420_8;
      default: return FMT_YUV420_10;
    endcase
  endfunction

  function automatic int surf_plane(input int surf);
    case (surf)
      4: return 5;
      5: return 7;
      6: return 0;
      7: return SurfPages;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_video(input int surf);
    return (surf_format(surf) == FMT_YUV420_8) || (surf_format(surf) == FMT_YUV420_10);
  endfunction

  // SB size of a plane, from the format table of the specification
  function automatic int plane_sb_bytes(input skf_fmt_e format, input bit uv);
    case (format)
      FMT_R8: return 256;
      FMT_RG8, FMT_RGB565: return 512;
      FMT_RGBA8, FMT_RGB10A2: return 1024;
      FMT_RGBA16F: return 2048;
      FMT_YUV420_8: return uv ? 512 : 256;
      default: return uv ? 1024 : 512;
    endcase
  endfunction

  function automatic int surf_base(input int surf);
    return (surf + 1) << 20;
  endfunction

  // Y plane below the plane offset, UV plane from it; UV SB k has header index N0 + k
  function automatic bit offset_uv(input int surf, input int offset);
    return is_video(surf) && (offset >= surf_plane(surf) * 4096);
  endfunction

  function automatic int offset_sb_bytes(input int surf, input int offset);
    return plane_sb_bytes(surf_format(surf), offset_uv(surf, offset));
  endfunction

  function automatic int offset_sb(input int surf, input int offset);
    int y_sbs;
    if (!offset_uv(surf, offset)) return offset / plane_sb_bytes(surf_format(surf), 1'b0);
    y_sbs = surf_plane(surf) * 4096 / plane_sb_bytes(surf_format(surf), 1'b0);
    return y_sbs + (offset - surf_plane(surf) * 4096) / plane_sb_bytes(surf_format(surf), 1'b1);
  endfunction

  function automatic int offset_in_sb(input int surf, input int offset);
    int start;
    start = offset_uv(surf, offset) ? surf_plane(surf) * 4096 : 0;
    return (offset - start) % offset_sb_bytes(surf, offset);
  endfunction

  function automatic skf_sb_fmt_t offset_sb_fmt(input int surf, input int offset);
    skf_sb_fmt_t value;
    value.plane  = offset_uv(surf, offset);
    value.format = surf_format(surf);
    return value;
  endfunction

  // Derived fields as the registers set them at FRAME
  function automatic skf_desc_t make_desc(input int surf);
    skf_desc_t value;
    value = '0;
    value.enable = 1'b1;
    value.format = surf_format(surf);
    value.base_page = PAGE_W'(surf_base(surf) >> PAGE_SHIFT);
    value.size_pages = SIZE_W'(SurfPages);
    value.plane_pages = SIZE_W'(surf_plane(surf));
    value.split_page = (PAGE_W + 1)'(value.base_page) +
        (PAGE_W + 1)'(is_video(surf) ? surf_plane(surf) : SurfPages);
    value.uv_base_page = value.base_page - PAGE_W'(surf_plane(surf));
    value.uv_body_page = PAGE_W'(0) - PAGE_W'(2 * surf_plane(surf));
    return value;
  endfunction

  // EXPECTED PIECES AND PARTS
  int exp_pieces;
  int got_pieces;
  skf_piece_t exp_piece[MaxPieces];
  int exp_parts;
  int got_parts;
  logic [ADDR_W-1:0] exp_part_addr[MaxParts];
  int exp_part_len[MaxParts];
  int pt_outstanding;
  bit pop_on;
  int pending_done[$];
  int done_delay;
  int illegal_expected;
  int illegal_seen;
  int failures;
  int cycle;
  int quiet;

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
    if (failures > 10) $fatal(1, "FAIL tb_rd_front too many errors");
  endtask

  // The SB format is the single-plane one, or that of the plane when uv is given (0 or 1).
  task automatic expect_piece(input int id, input int surf, input int sb, input int offset,
                              input int size, input int wrap_mask, input bit pt, input bit err,
                              input bit first, input int uv = -1);
    skf_piece_t fields;
    fields                = '0;
    fields.id             = SLV_ID_W'(id);
    fields.key.surf       = pt ? '0 : SURF_W'(surf);
    fields.key.sb         = pt ? '0 : SB_IDX_W'(sb);
    fields.sb_fmt.format  = pt ? FMT_R8 : surf_format(surf);
    fields.sb_fmt.plane   = !pt && (uv == 1);
    fields.pt             = pt;
    fields.err            = err;
    fields.offset         = pt ? '0 : SB_OFS_W'(offset);
    fields.size           = 3'(size);
    fields.wrap_mask      = SB_OFS_W'(wrap_mask);
    fields.burst_first    = first;
    fields.tile_mask      = Texture ? '0 : '1;
    exp_piece[exp_pieces] = fields;
    exp_pieces++;
  endtask

  task automatic count_beat();
    skf_piece_t fields;
    fields = exp_piece[exp_pieces-1];
    fields.beats = fields.beats + 1'b1;
    exp_piece[exp_pieces-1] = fields;
  endtask

  // One beat of a surface piece at an SB offset. The texture port names the tiles that overlap the
  // 32 bytes of the beat, with T = S / 16.
  task automatic add_beat(input int offset, input int sb_bytes);
    skf_piece_t fields;
    logic [NUM_TILES-1:0] tiles;
    int tile_bytes;
    int low;
    count_beat();
    if (!Texture) return;
    fields = exp_piece[exp_pieces-1];
    tiles = fields.tile_mask;
    tile_bytes = sb_bytes / 16;
    low = offset & ~(BEAT_BYTES - 1);
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (tile * tile_bytes < low + BEAT_BYTES && (tile + 1) * tile_bytes > low) tiles[tile] = 1'b1;
    end
    fields.tile_mask = tiles;
    exp_piece[exp_pieces-1] = fields;
  endtask

  task automatic close_burst();
    skf_piece_t fields;
    fields = exp_piece[exp_pieces-1];
    fields.burst_last = 1'b1;
    exp_piece[exp_pieces-1] = fields;
  endtask

  // One read burst: drive it and record what the front must produce from it.
  task automatic make_burst(output skf_axi_slv_ax_t request);
    int id;
    int kind;
    int surf;
    int size;
    int step;
    int beats;
    int addr;
    int base;
    int container;
    int beat_addr;
    int offset;
    int last_sb;
    int last_window;
    int left;
    bit one_piece;
    int sb;
    request = '0;
    id = chance(50) ? rnd(4) : rnd(16);
    kind = rnd(100);
    surf = video_on ? 4 + rnd(4) : rnd(4);
    size = chance(60) ? 5 : rnd(6);
    step = 1 << size;
    request.id = SLV_ID_W'(id);
    request.size = 3'(size);
    request.cache = 4'h3;
    if (kind < 8) begin
      // FIXED to a surface
      beats = 1 + rnd(8);
      addr = rnd(65536);
      request.addr = ADDR_W'(surf_base(surf) + addr);
      request.burst = BURST_FIXED;
      request.len = 8'(beats - 1);
      expect_piece(id, surf, offset_sb(surf, addr), 0, size, (1 << SB_OFS_W) - 1, 1'b0, 1'b1, 1'b1,
                   offset_uv(surf, addr));
      for (int index = 0; index < beats; index++) count_beat();
      illegal_expected++;
    end else if (kind < 25) begin
      // pass-through INCR, FIXED or WRAP, split into parts
      beats = 1 + rnd(64);
      addr = (1 << 16) + rnd(4096);
      request.burst = chance(80) ? BURST_INCR : BURST_FIXED;
      if (chance(15)) begin
        request.burst = BURST_WRAP;
        beats = 2 << rnd(4);
      end
      addr = addr & ~(step - 1);
      if (request.burst == BURST_INCR && (addr % 4096) + beats * step > 4096) begin
        beats = (4096 - (addr % 4096)) / step;
      end
      if (beats < 1) beats = 1;
      request.addr = ADDR_W'(addr);
      request.len  = 8'(beats - 1);
      expect_piece(id, 0, 0, 0, size, (1 << SB_OFS_W) - 1, 1'b1, 1'b0, 1'b1);
      for (int index = 0; index < beats; index++) count_beat();
      left = beats;
      while (left > 0) begin
        exp_part_addr[exp_parts] = ADDR_W'(addr);
        exp_part_len[exp_parts]  = (left > PartBeats) ? PartBeats - 1 : left - 1;
        if (request.burst == BURST_INCR) addr = (addr & ~(step - 1)) + PartBeats * step;
        left -= exp_part_len[exp_parts] + 1;
        exp_parts++;
      end
    end else begin
      // surface INCR or WRAP: beats follow the AXI address rules
      one_piece = 1'b0;
      if (chance(25)) begin
        request.burst = BURST_WRAP;
        beats = 2 << rnd(4);
        container = beats * step;
        addr = rnd(65536) & ~(step - 1);
        base = addr & ~(container - 1);
        one_piece = (container <= offset_sb_bytes(surf, addr)) &&
            (!Texture || container <= WindowBytes);
      end else begin
        request.burst = BURST_INCR;
        beats = 1 + rnd(96);
        addr = rnd(65536);
        if ((addr % 4096) + beats * step - (addr % step) > 4096) begin
          beats = (4096 - (addr % 4096) + (addr % step)) / step;
        end
        if (beats < 1) beats = 1;
      end
      request.addr = ADDR_W'(surf_base(surf) + addr);
      request.len = 8'(beats - 1);
      last_sb = -1;
      for (int index = 0; index < beats; index++) begin
        if (request.burst == BURST_WRAP)
          beat_addr = base + ((addr - base + index * step) % container);
        else beat_addr = (index == 0) ? addr : (addr & ~(step - 1)) + index * step;
        offset = offset_in_sb(surf, beat_addr) & ~(step - 1);
        sb = offset_sb(surf, beat_addr);
        if (index == 0 || (!one_piece && (sb != last_sb)) ||
            (!one_piece && Texture && (offset / WindowBytes != last_window))) begin
          expect_piece(id, surf, sb, offset, size, one_piece ? container - 1 : (1 << SB_OFS_W) - 1,
                       1'b0, 1'b0, index == 0, offset_uv(surf, beat_addr));
        end
        last_sb = sb;
        last_window = offset / WindowBytes;
        add_beat(offset, offset_sb_bytes(surf, beat_addr));
      end
    end
    close_burst();
  endtask

  // CYCLE PROCESS
  int bursts_sent;
  int burst_limit;
  bit random_on;
  skf_axi_slv_ax_t next_request;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      quiet++;

      if (ar_valid && ar_ready) begin
        bursts_sent++;
        ar_valid <= 1'b0;
      end
      if (hold && ar_ready) fail("AR accepted under hold");

      if (piece_valid && piece_ready) begin
        quiet = 0;
        if (got_pieces >= exp_pieces) begin
          fail("unexpected piece");
        end else if (piece !== exp_piece[got_pieces]) begin
          fail($sformatf("piece %0d: got %h want %h", got_pieces, piece, exp_piece[got_pieces]));
        end
        if (piece.burst_last) pending_done.push_back(int'(piece.id));
        got_pieces++;
      end

      if (pt_ar_valid && pt_ar_ready) begin
        quiet = 0;
        if (got_parts >= exp_parts) fail("unexpected pass-through AR");
        else if (pt_ar.addr !== exp_part_addr[got_parts] ||
                 int'(pt_ar.len) != exp_part_len[got_parts] ||
                 pt_ar.id !== mst_id(
                ID_PT, PtIndex
            )) begin
          fail($sformatf(
               "part %0d: addr %h len %0d id %h", got_parts, pt_ar.addr, pt_ar.len, pt_ar.id));
        end
        pt_outstanding += int'(pt_ar.len) + 1;
        if (pt_outstanding > PtDepth) fail("pass-through credit exceeded");
        got_parts++;
      end
      if (pt_pop) pt_outstanding--;
      if (illegal) illegal_seen++;

      // return side: bursts finish some cycles after their last piece
      burst_done_valid <= 1'b0;
      if (pending_done.size() > 0 && chance(30)) begin
        burst_done_valid <= 1'b1;
        burst_done_id <= SLV_ID_W'(pending_done.pop_front());
      end
      pt_pop <= pop_on && (pt_outstanding - int'(pt_pop) > 0) && chance(50);

      if (random_on) begin
        if (!ar_valid || ar_ready) begin
          if (bursts_sent + int'(ar_valid && ar_ready) < burst_limit && chance(70)) begin
            make_burst(next_request);
            ar <= next_request;
            ar_valid <= 1'b1;
          end
        end
        piece_ready <= chance(75);
        pt_ar_ready <= chance(60);
        hold <= chance(3);
      end
      if (quiet > Watchdog && got_pieces < exp_pieces) begin
        $fatal(1, "FAIL tb_rd_front watchdog at cycle %0d", cycle);
      end
    end
  end

  // HAZARD SCENARIO
  task automatic hazard_test();
    skf_axi_slv_ax_t request;
    skf_key_t key;
    int closes;
    int waited;
    key.surf = SURF_W'(2);
    key.sb = SB_IDX_W'(3);
    random_on = 1'b0;
    piece_ready <= 1'b1;
    @(posedge clk);
    ab_busy[0] <= 1'b1;
    ab_key[0]  <= key;
    @(posedge clk);
    request = '0;
    request.id = 4'd5;
    request.addr = ADDR_W'(surf_base(2) + 3 * 1024 + 64);
    request.len = 8'd1;
    request.size = 3'd5;
    request.burst = BURST_INCR;
    expect_piece(5, 2, 3, 64, 5, (1 << SB_OFS_W) - 1, 1'b0, 1'b0, 1'b1);
    add_beat(64, 1024);
    add_beat(96, 1024);
    close_burst();
    ar <= request;
    ar_valid <= 1'b1;
    closes = 0;
    repeat (40) begin
      @(posedge clk);
      if (close_req_valid) begin
        closes++;
        if (close_req !== key) fail("close request key");
      end
    end
    if (closes != 1) fail($sformatf("%0d close requests instead of one", closes));
    if (got_pieces != exp_pieces - 1) fail("piece passed a busy buffer");

    // buffer 0 moves into commit entry 5 and is freed
    ce_alloc_valid <= 1'b1;
    ce_alloc.ab <= '0;
    ce_alloc.entry <= CE_IDX_W'(5);
    ce_valid[5] <= 1'b1;
    ce_key[5] <= key;
    @(posedge clk);
    ce_alloc_valid <= 1'b0;
    ab_busy[0] <= 1'b0;
    ab_free[0] <= 1'b1;
    @(posedge clk);
    ab_free[0] <= 1'b0;

    // a younger write of the key must not extend the wait
    ab_busy[1] <= 1'b1;
    ab_key[1]  <= key;
    repeat (20) @(posedge clk);
    if (got_pieces != exp_pieces - 1) fail("piece passed before its commit retired");

    // buffer 1 moves into the younger commit entry 6 and is freed
    ce_alloc_valid <= 1'b1;
    ce_alloc.ab <= AB_IDX_W'(1);
    ce_alloc.entry <= CE_IDX_W'(6);
    ce_valid[6] <= 1'b1;
    ce_key[6] <= key;
    @(posedge clk);
    ce_alloc_valid <= 1'b0;
    ab_busy[1] <= 1'b0;
    ab_free[1] <= 1'b1;
    @(posedge clk);
    ab_free[1] <= 1'b0;
    repeat (4) @(posedge clk);

    // hold the piece in the output, where it counts as a reader
    piece_ready  <= 1'b0;
    ce_retire[5] <= 1'b1;
    ce_valid[5]  <= 1'b0;
    @(posedge clk);
    ce_retire[5] <= 1'b0;
    war_key <= key;
    war_key_valid <= 1'b1;
    waited = 0;
    while (!piece_valid && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    if (!piece_valid) fail("piece did not pass after its commit retired");
    repeat (3) @(posedge clk);
    if (!war_busy) fail("held piece not reported as a reader");
    piece_ready <= 1'b1;
    repeat (4) @(posedge clk);
    if (war_busy) fail("reader reported after the piece left");
    if (got_pieces != exp_pieces) fail("hazard piece missing");
    war_key_valid <= 1'b0;

    // a read that finds only commit entry 6 of its key waits for it to retire
    request.id   = 4'd6;
    request.addr = ADDR_W'(surf_base(2) + 3 * 1024 + 256);
    request.len  = 8'd0;
    expect_piece(6, 2, 3, 256, 5, (1 << SB_OFS_W) - 1, 1'b0, 1'b0, 1'b1);
    add_beat(256, 1024);
    close_burst();
    ar <= request;
    ar_valid <= 1'b1;
    repeat (20) @(posedge clk);
    if (got_pieces != exp_pieces - 1) fail("piece passed a pending commit entry");

    // retire entry 6
    ce_retire[6] <= 1'b1;
    ce_valid[6]  <= 1'b0;
    @(posedge clk);
    ce_retire[6] <= 1'b0;
    waited = 0;
    while (got_pieces != exp_pieces && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    if (got_pieces != exp_pieces) fail("piece did not pass after commit entry 6 retired");
    repeat (20) @(posedge clk);
  endtask

  // PASS-THROUGH ID SWITCH
  // Parts of different slave IDs are issued back to back while the return queue has room, and
  // only the part that does not fit waits for beats to leave.
  task automatic pt_burst(input int id, input int addr);
    skf_axi_slv_ax_t request;
    request       = '0;
    request.id    = SLV_ID_W'(id);
    request.addr  = ADDR_W'(addr);
    request.len   = 8'(PartBeats - 1);
    request.size  = 3'd5;
    request.burst = BURST_INCR;
    request.cache = 4'h3;
    expect_piece(id, 0, 0, 0, 5, (1 << SB_OFS_W) - 1, 1'b1, 1'b0, 1'b1);
    for (int index = 0; index < PartBeats; index++) count_beat();
    close_burst();
    exp_part_addr[exp_parts] = ADDR_W'(addr);
    exp_part_len[exp_parts]  = PartBeats - 1;
    exp_parts++;
    // drive on the falling edge; the cycle process drops ar_valid after the handshake
    @(negedge clk);
    ar <= request;
    ar_valid <= 1'b1;
    @(negedge clk);
    while (ar_valid) @(negedge clk);
  endtask

  task automatic pt_switch_test();
    int parts_before;
    int fit;
    int waited;
    random_on = 1'b0;
    pop_on = 1'b0;
    piece_ready <= 1'b1;
    pt_ar_ready <= 1'b1;
    parts_before = got_parts;
    fit = PtDepth / PartBeats;
    for (int index = 0; index <= fit; index++) begin
      pt_burst(1 + index % 4, (1 << 16) + index * PartBeats * BEAT_BYTES);
    end
    repeat (40) @(posedge clk);
    if (got_parts != parts_before + fit) begin
      fail($sformatf(
           "%0d parts of alternating IDs issued with the queue full of requested beats",
           got_parts - parts_before
           ));
      fail($sformatf("expected %0d parts", fit));
    end
    pop_on = 1'b1;
    waited = 0;
    while (got_parts < exp_parts && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (got_parts != exp_parts) fail("part not issued after beats left the queue");
    while (pt_outstanding > 0 || pending_done.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  // VIDEO PLANE BOUNDARIES
  // Header indices and offsets below are worked out by hand from the plane geometry.
  task automatic send_burst(input int id, input int surf, input int offset, input int len,
                            input int size, input logic [1:0] kind);
    skf_axi_slv_ax_t request;
    request       = '0;
    request.id    = SLV_ID_W'(id);
    request.addr  = ADDR_W'(surf_base(surf) + offset);
    request.len   = 8'(len);
    request.size  = 3'(size);
    request.burst = kind;
    request.cache = 4'h3;
    @(negedge clk);
    ar <= request;
    ar_valid <= 1'b1;
    @(negedge clk);
    while (ar_valid) @(negedge clk);
  endtask

  task automatic expect_run(input int id, input int surf, input int sb, input int offset,
                            input int beats, input int wrap_mask, input bit uv, input bit first,
                            input bit last);
    expect_piece(id, surf, sb, offset, 5, wrap_mask, 1'b0, 1'b0, first, uv);
    for (int index = 0; index < beats; index++) count_beat();
    if (last) close_burst();
  endtask

  task automatic video_boundary_test();
    int all_ones;
    int waited;
    all_ones  = (1 << SB_OFS_W) - 1;
    random_on = 1'b0;
    piece_ready <= 1'b1;

    // YUV420_8, plane offset 5: Y SBs of 256 bytes, then UV SBs of 512 from index 80
    expect_run(1, 4, 79, 'hc0, 2, all_ones, 1'b0, 1'b1, 1'b1);
    send_burst(1, 4, 'h4fc0, 1, 5, BURST_INCR);
    expect_run(1, 4, 80, 0, 16, all_ones, 1'b1, 1'b1, 1'b0);
    expect_run(1, 4, 81, 0, 16, all_ones, 1'b1, 1'b0, 1'b1);
    send_burst(1, 4, 'h5000, 31, 5, BURST_INCR);
    expect_run(2, 4, 80, 'h1e0, 1, all_ones, 1'b1, 1'b1, 1'b1);
    send_burst(2, 4, 'h51e0, 0, 5, BURST_INCR);

    // WRAP of 512 bytes: two Y SBs, or one UV SB with a wrap mask
    expect_run(3, 4, 79, 0, 8, all_ones, 1'b0, 1'b1, 1'b0);
    expect_run(3, 4, 78, 0, 8, all_ones, 1'b0, 1'b0, 1'b1);
    send_burst(3, 4, 'h4f00, 15, 5, BURST_WRAP);
    expect_run(3, 4, 81, 'h100, 16, 'h1ff, 1'b1, 1'b1, 1'b1);
    send_burst(3, 4, 'h5300, 15, 5, BURST_WRAP);

    // YUV420_10, plane offset 7: Y SBs of 512 bytes, then UV SBs of 1024 from index 56
    expect_run(4, 5, 55, 'h1e0, 1, all_ones, 1'b0, 1'b1, 1'b1);
    send_burst(4, 5, 'h6fe0, 0, 5, BURST_INCR);
    expect_run(4, 5, 56, 0, 32, all_ones, 1'b1, 1'b1, 1'b0);
    expect_run(4, 5, 57, 0, 32, all_ones, 1'b1, 1'b0, 1'b1);
    send_burst(4, 5, 'h7000, 63, 5, BURST_INCR);
    expect_run(4, 5, 91, 'h3e0, 1, all_ones, 1'b1, 1'b1, 1'b1);
    send_burst(4, 5, 'hffe0, 0, 5, BURST_INCR);

    // empty Y plane (offset 0) and empty UV plane (offset equal to the size)
    expect_run(5, 6, 0, 0, 1, all_ones, 1'b1, 1'b1, 1'b1);
    send_burst(5, 6, 'h0000, 0, 5, BURST_INCR);
    expect_run(5, 6, 127, 'h1e0, 1, all_ones, 1'b1, 1'b1, 1'b1);
    send_burst(5, 6, 'hffe0, 0, 5, BURST_INCR);
    expect_run(6, 7, 0, 0, 1, all_ones, 1'b0, 1'b1, 1'b1);
    send_burst(6, 7, 'h0000, 0, 5, BURST_INCR);
    expect_run(6, 7, 127, 'h1e0, 1, all_ones, 1'b0, 1'b1, 1'b1);
    send_burst(6, 7, 'hffe0, 0, 5, BURST_INCR);

    waited = 0;
    while ((got_pieces < exp_pieces || pending_done.size() > 0) && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (got_pieces != exp_pieces) fail("video boundary pieces missing");
    repeat (10) @(posedge clk);
  endtask

  // TEXTURE WINDOWS
  // Pieces end at every 256-byte window. Offsets, beat counts and tile masks below are worked out
  // by hand: a piece names the tiles of the beats it touches, so R8 and Y8 name tile pairs.
  task automatic expect_window(input int id, input int surf, input int sb, input int offset,
                               input int beats, input int size, input int wrap_mask, input bit uv,
                               input bit first, input bit last, input logic [15:0] tiles);
    skf_piece_t fields;
    expect_piece(id, surf, sb, offset, size, wrap_mask, 1'b0, 1'b0, first, uv);
    for (int index = 0; index < beats; index++) count_beat();
    fields = exp_piece[exp_pieces-1];
    fields.tile_mask = tiles;
    exp_piece[exp_pieces-1] = fields;
    if (last) close_burst();
  endtask

  task automatic texture_window_test();
    int all_ones;
    int waited;
    all_ones  = (1 << SB_OFS_W) - 1;
    random_on = 1'b0;
    piece_ready <= 1'b1;

    // RGBA8 (T = 64): 320 bytes from 0xE0 of SB 1 cross two window ends
    expect_window(1, 2, 1, 'h0e0, 1, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'h0008);
    expect_window(1, 2, 1, 'h100, 8, 5, all_ones, 1'b0, 1'b0, 1'b0, 16'h00f0);
    expect_window(1, 2, 1, 'h200, 1, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'h0100);
    send_burst(1, 2, 'h4e0, 9, 5, BURST_INCR);

    // R8 (T = 16): one 16-byte transfer names both tiles of its beat
    expect_window(2, 0, 5, 'h030, 1, 4, all_ones, 1'b0, 1'b1, 1'b1, 16'h000c);
    send_burst(2, 0, 'h530, 0, 4, BURST_INCR);

    // R8 across an SB end, from an unaligned start
    expect_window(2, 0, 5, 'h0e0, 1, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'hc000);
    expect_window(2, 0, 6, 'h000, 1, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'h0003);
    send_burst(2, 0, 'h5f0, 1, 5, BURST_INCR);

    // RGBA16F (T = 128): the last window of SB 2, then the first of SB 3
    expect_window(3, 3, 2, 'h7c0, 2, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'h8000);
    expect_window(3, 3, 3, 'h000, 2, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'h0001);
    send_burst(3, 3, 'h17c0, 3, 5, BURST_INCR);

    // RG8 (T = 32): WRAP of the whole 512-byte SB 4, walked window by window
    expect_window(4, 1, 4, 'h140, 6, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'hfc00);
    expect_window(4, 1, 4, 'h000, 8, 5, all_ones, 1'b0, 1'b0, 1'b0, 16'h00ff);
    expect_window(4, 1, 4, 'h100, 2, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'h0300);
    send_burst(4, 1, 'h940, 15, 5, BURST_WRAP);

    // RGBA8 WRAP of 256 bytes: one piece with its wrap mask
    expect_window(5, 2, 2, 'h2a0, 8, 5, 'h0ff, 1'b0, 1'b1, 1'b1, 16'h0f00);
    send_burst(5, 2, 'haa0, 7, 5, BURST_WRAP);

    // RGBA8 WRAP of 512 bytes in the upper half of SB 2
    expect_window(5, 2, 2, 'h340, 6, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'he000);
    expect_window(5, 2, 2, 'h200, 8, 5, all_ones, 1'b0, 1'b0, 1'b0, 16'h0f00);
    expect_window(5, 2, 2, 'h300, 2, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'h1000);
    send_burst(5, 2, 'hb40, 15, 5, BURST_WRAP);

    // RGBA8 narrow: 100 transfers of 4 bytes from 0xF8 of SB 3
    expect_window(6, 2, 3, 'h0f8, 2, 2, all_ones, 1'b0, 1'b1, 1'b0, 16'h0008);
    expect_window(6, 2, 3, 'h100, 64, 2, all_ones, 1'b0, 1'b0, 1'b0, 16'h00f0);
    expect_window(6, 2, 3, 'h200, 34, 2, all_ones, 1'b0, 1'b0, 1'b1, 16'h0700);
    send_burst(6, 2, 'hcf8, 99, 2, BURST_INCR);

    // YUV420_8, plane offset 5: Y SB 79 (T = 16), then UV SBs 80 and 81 (RG8, T = 32)
    expect_window(7, 4, 79, 'h0c0, 2, 5, all_ones, 1'b0, 1'b1, 1'b1, 16'hf000);
    send_burst(7, 4, 'h4fc0, 1, 5, BURST_INCR);
    expect_window(7, 4, 80, 'h000, 8, 5, all_ones, 1'b1, 1'b1, 1'b0, 16'h00ff);
    expect_window(7, 4, 80, 'h100, 8, 5, all_ones, 1'b1, 1'b0, 1'b0, 16'hff00);
    expect_window(7, 4, 81, 'h000, 8, 5, all_ones, 1'b1, 1'b0, 1'b0, 16'h00ff);
    expect_window(7, 4, 81, 'h100, 8, 5, all_ones, 1'b1, 1'b0, 1'b1, 16'hff00);
    send_burst(7, 4, 'h5000, 31, 5, BURST_INCR);

    // Y plane WRAP of 512 bytes over two 256-byte SBs
    expect_window(8, 4, 79, 'h000, 8, 5, all_ones, 1'b0, 1'b1, 1'b0, 16'hffff);
    expect_window(8, 4, 78, 'h000, 8, 5, all_ones, 1'b0, 1'b0, 1'b1, 16'hffff);
    send_burst(8, 4, 'h4f00, 15, 5, BURST_WRAP);

    // YUV420_10 UV plane (UV10, T = 64): a single beat at the end of SB 91
    expect_window(9, 5, 91, 'h3e0, 1, 5, all_ones, 1'b1, 1'b1, 1'b1, 16'h8000);
    send_burst(9, 5, 'hffe0, 0, 5, BURST_INCR);

    waited = 0;
    while ((got_pieces < exp_pieces || pending_done.size() > 0) && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (got_pieces != exp_pieces) fail("texture window pieces missing");
    repeat (10) @(posedge clk);
  endtask

  // RESET PORTS
  // ARREADY stays low in reset and up to the first rising edge after rst_n rises synchronously,
  // and a request held from inside reset is accepted at the edge after that one and handled
  // normally.
  localparam int ResetCycles = 5;

  always @(posedge clk or negedge clk) begin
    if (!rst_n && ar_ready) fail("ARREADY high in reset");
    if (!rst_n && (piece_valid || pt_ar_valid || close_req_valid || illegal)) begin
      fail("a valid output high in reset");
    end
  end

  task automatic reset_port_test();
    skf_axi_slv_ax_t request;
    bit accepted;
    request = '0;
    request.id = 4'd3;
    request.addr = ADDR_W'(surf_base(2) + 1024 + 64);
    request.len = 8'd1;
    request.size = 3'd5;
    request.burst = BURST_INCR;
    request.cache = 4'h3;
    expect_piece(3, 2, 1, 64, 5, (1 << SB_OFS_W) - 1, 1'b0, 1'b0, 1'b1);
    add_beat(64, 1024);
    add_beat(96, 1024);
    close_burst();
    ar = request;
    ar_valid = 1'b1;
    piece_ready = 1'b1;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    // first edge after the release, then the one that must take the request
    accepted = 1'b0;
    for (int edge_index = 1; edge_index <= 2; edge_index++) begin
      @(posedge clk);
      if (ar_valid && ar_ready) begin
        accepted = 1'b1;
        if (edge_index == 1) fail("AR accepted at the first edge after reset");
      end else if (edge_index == 2 && !accepted) begin
        fail("AR held from reset not accepted at the second edge after it");
      end
    end
    if (!accepted) ar_valid <= 1'b0;
    while (got_pieces < exp_pieces || pending_done.size() > 0) begin
      @(posedge clk);
      if (cycle > 200) $fatal(1, "FAIL tb_rd_front piece of the request held from reset missing");
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    quiet = 0;
    exp_pieces = 0;
    got_pieces = 0;
    exp_parts = 0;
    got_parts = 0;
    pt_outstanding = 0;
    pop_on = 1'b1;
    illegal_expected = 0;
    illegal_seen = 0;
    bursts_sent = 0;
    burst_limit = 0;
    random_on = 1'b0;
    video_on = 1'b0;
    desc = '0;
    for (int surf = 0; surf < NumSurfUsed; surf++) desc[surf] = make_desc(surf);
    ar = '0;
    ar_valid = 1'b0;
    hold = 1'b0;
    piece_ready = 1'b0;
    burst_done_valid = 1'b0;
    burst_done_id = '0;
    pt_ar_ready = 1'b0;
    pt_pop = 1'b0;
    ab_busy = '0;
    ab_key = '0;
    ab_free = '0;
    ce_valid = '0;
    ce_key = '0;
    ce_alloc = '0;
    ce_alloc_valid = 1'b0;
    ce_retire = '0;
    war_key = '0;
    war_key_valid = 1'b0;
    reset_port_test();
    hazard_test();
    pt_switch_test();

    burst_limit = NumBursts;
    random_on   = 1'b1;
    while (bursts_sent < burst_limit || got_pieces < exp_pieces || got_parts < exp_parts ||
           pending_done.size() > 0 || pt_outstanding > 0) begin
      @(posedge clk);
      if (cycle > 2000000) $fatal(1, "FAIL tb_rd_front timeout");
    end
    random_on = 1'b0;
    hold <= 1'b0;
    repeat (10) @(posedge clk);

    if (Texture) texture_window_test();
    else video_boundary_test();
    burst_limit = bursts_sent + NumVideoBursts;
    video_on = 1'b1;
    random_on = 1'b1;
    while (bursts_sent < burst_limit || got_pieces < exp_pieces || got_parts < exp_parts ||
           pending_done.size() > 0 || pt_outstanding > 0) begin
      @(posedge clk);
      if (cycle > 4000000) $fatal(1, "FAIL tb_rd_front timeout");
    end
    random_on = 1'b0;
    hold <= 1'b0;
    repeat (10) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (illegal_seen != illegal_expected) begin
      fail($sformatf("illegal pulses %0d, expected %0d", illegal_seen, illegal_expected));
    end
    if (failures != 0) $fatal(1, "FAIL tb_rd_front %0d errors", failures);
    if (Texture) begin
      $display("PASS tb_rd_front texture port (%0d bursts, %0d pieces, %0d parts, %0d cycles)",
               bursts_sent, got_pieces, got_parts, cycle);
    end else begin
      $display("PASS tb_rd_front (%0d bursts, %0d pieces, %0d parts, %0d cycles)", bursts_sent,
               got_pieces, got_parts, cycle);
    end
    $finish;
  end

endmodule
