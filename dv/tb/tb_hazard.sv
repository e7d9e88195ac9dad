module tb_hazard;
  import skf_pkg::*;
  import skf_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 20000;
  localparam int Slots = 128;  // monitor entries, more than the open bursts of any test
  localparam int ReadSlots = 2 * Slots;  // display reads, then texture reads
  localparam int MaxBeats = 256;
  localparam int NumUnits = 200;
  localparam int UnitBeatsMax = 64;
  localparam int LogDepth = 512;
  localparam int MaxOps = 65536;
  localparam int PendDepth = 4096;

  // ADDRESS MAP
  // Surface 0 is RGBA8 with two buffer sets (banks), surface 1 is R8, and a pass-through window follows.
  // Surface 2 is a video surface, enabled by the video tests only. It has one Y page and one UV page in
  // video_traffic, and three pages with the plane split moving between 1 and 2 in video_plane_move.
  localparam logic [ADDR_W-1:0] Surf0Base = 40'h01_0000_0000;
  localparam logic [ADDR_W-1:0] Surf1Base = 40'h01_0010_0000;
  localparam logic [ADDR_W-1:0] PtBase = 40'h03_0000_0000;
  localparam logic [ADDR_W-1:0] BufBase = 40'h02_0000_0000;
  localparam int Surf0Sbs = 16;
  localparam int Surf1Sbs = 32;
  localparam int PtUnits = 64;
  localparam int Surf0Pages = 4;
  localparam int Surf1Pages = 2;
  localparam int UnitS1 = 32;  // first unit of surface 1
  localparam int UnitPt = 64;  // first unit of the pass-through window
  localparam int UnitVid = 128;  // first unit of surface 2
  localparam logic [ADDR_W-1:0] Surf2Base = 40'h01_0020_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] cycle = '0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DESIGN UNDER TEST
  skf_axi_slv_req_t slv_req;
  skf_axi_slv_rsp_t slv_rsp;
  skf_axi_slv_req_t tex_req;
  skf_axi_slv_rsp_t tex_rsp;
  skf_axi_mst_req_t mst_req;
  skf_axi_mst_rsp_t mst_rsp;
  skf_apb_req_t apb_req;
  skf_apb_rsp_t apb_rsp;
  logic irq;

  skf_top #(
    .slv_req_t(skf_axi_slv_req_t),
    .slv_rsp_t(skf_axi_slv_rsp_t),
    .mst_req_t(skf_axi_mst_req_t),
    .mst_rsp_t(skf_axi_mst_rsp_t),
    .apb_req_t(skf_apb_req_t),
    .apb_rsp_t(skf_apb_rsp_t)
  ) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .slv_req_i(slv_req),
    .slv_rsp_o(slv_rsp),
    .tex_req_i(tex_req),
    .tex_rsp_o(tex_rsp),
    .mst_req_o(mst_req),
    .mst_rsp_i(mst_rsp),
    .apb_req_i(apb_req),
    .apb_rsp_o(apb_rsp),
    .irq_o    (irq)
  );

  // BUS MODELS
  skf_tb_axi_master #(
    .Salt(13)
  ) u_client (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (slv_req),
    .rsp_i  (slv_rsp)
  );

  skf_tb_dram #(
    .Salt(29)
  ) u_dram (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_i  (mst_req),
    .rsp_o  (mst_rsp)
  );

  skf_tb_apb_master u_apb (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_o (apb_req),
    .rsp_i (apb_rsp)
  );

  // RUN STATE
  string test_name = "";
  string current_op = "start";
  int unsigned seed = 1;
  bit finished = 1'b0;
  int rready_base = 10;  // RREADY low percentage outside stretches

  // FAILURE AND PROGRESS
  function automatic void fail(input string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("cycle %0d: %s", cycle, reason);
      $display("FAIL %s %s", test_name, reason);
      $fatal(1, "failed during '%s' at cycle %0d", current_op, cycle);
    end
  endfunction

  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n) last_progress = cycle;
    if ((slv_req.aw_valid && slv_rsp.aw_ready) || (slv_req.w_valid && slv_rsp.w_ready) ||
        (slv_rsp.b_valid && slv_req.b_ready) || (slv_req.ar_valid && slv_rsp.ar_ready) ||
        (slv_rsp.r_valid && slv_req.r_ready) || (mst_req.aw_valid && mst_rsp.aw_ready) ||
        (mst_req.w_valid && mst_rsp.w_ready) || (mst_rsp.b_valid && mst_req.b_ready) ||
        (mst_req.ar_valid && mst_rsp.ar_ready) || (mst_rsp.r_valid && mst_req.r_ready)) begin
      last_progress = cycle;
    end
    if (cycle > last_progress + WatchdogCycles) begin
      fail($sformatf("watchdog: no handshake on any port for %0d cycles during '%s'", WatchdogCycles,
                     current_op));
    end
    if (u_dram.failed) fail({"memory: ", u_dram.fail_msg});
    if (u_client.failed) fail({"client: ", u_client.fail_msg});
  end

  // UNITS
  // A unit is one SB of a surface bank, or one beat of the pass-through window. Surface 0 uses units 0 to 15
  // in bank 0 and 16 to 31 in bank 1. The key of a byte row is unit * UnitBeatsMax + beat.
  // Surface 2 has a range of units for each of its two SURF_PLANE values, Y SBs then UV SBs in header order.
  // A request uses the range of the descriptor it was accepted under.
  bit video_on = 1'b0;
  skf_fmt_e video_fmt = FMT_YUV420_8;
  int vid_pages = 2;
  int vid_y_shift = 8;  // log2 of the SB size of each plane
  int vid_uv_shift = 9;
  int vid_plane[0:1] = '{1, 2};
  int vid_y_sbs[0:1];
  int vid_count[0:1];
  int vid_range = 0;  // range of the active descriptor
  int vid_range_next = 0;
  longint signed vid_switch_cycle = -1;  // requests accepted after this cycle use vid_range_next

  function automatic void video_setup(input skf_fmt_e format, input int pages);
    skf_sb_fmt_t sb_fmt;
    video_on = 1'b1;
    video_fmt = format;
    vid_pages = pages;
    sb_fmt.format = format;
    sb_fmt.plane = 1'b0;
    vid_y_shift = int'(sb_shift(sb_fmt));
    sb_fmt.plane = 1'b1;
    vid_uv_shift = int'(sb_shift(sb_fmt));
    for (int r = 0; r < 2; r++) begin
      vid_y_sbs[r] = (vid_plane[r] << PAGE_SHIFT) >> vid_y_shift;
      vid_count[r] = vid_y_sbs[r] + (((vid_pages - vid_plane[r]) << PAGE_SHIFT) >> vid_uv_shift);
    end
  endfunction

  function automatic int vid_first(input int range);
    return range == 0 ? UnitVid : UnitVid + vid_count[0];
  endfunction

  function automatic int vid_range_of(input int u);
    return u < vid_first(1) ? 0 : 1;
  endfunction

  function automatic int vid_range_at(input longint unsigned when);
    if (vid_switch_cycle >= 0 && longint'(when) > vid_switch_cycle) return vid_range_next;
    return vid_range;
  endfunction

  // Range that requests issued now will be accepted under.
  function automatic int vid_issue_range();
    return vid_switch_cycle >= 0 ? vid_range_next : vid_range;
  endfunction

  function automatic int video_units();
    if (!video_on) return 0;
    return vid_count[vid_range];
  endfunction

  function automatic bit unit_pt(input int u);
    return u >= UnitPt && u < UnitVid;
  endfunction

  function automatic logic [ADDR_W-1:0] vid_split_of(input int range);
    return Surf2Base + (ADDR_W'(vid_plane[range]) << PAGE_SHIFT);
  endfunction

  function automatic logic [ADDR_W-1:0] video_split();
    return vid_split_of(vid_issue_range());
  endfunction

  function automatic logic [ADDR_W-1:0] video_end();
    return Surf2Base + (ADDR_W'(vid_pages) << PAGE_SHIFT);
  endfunction

  int s0_bank = 0;
  int s0_bank_next = 0;
  longint signed s0_switch_cycle = -1;  // requests accepted after this cycle use s0_bank_next

  function automatic int bank_at(input longint unsigned when);
    if (s0_switch_cycle >= 0 && longint'(when) > s0_switch_cycle) return s0_bank_next;
    return s0_bank;
  endfunction

  function automatic int unit_key(input logic [ADDR_W-1:0] addr, input int bank, input int range);
    logic [ADDR_W-1:0] offset;
    logic [ADDR_W-1:0] split;
    split = vid_split_of(range);
    if (addr >= Surf0Base && addr < Surf0Base + ADDR_W'(Surf0Sbs * 1024)) begin
      offset = addr - Surf0Base;
      return (bank * Surf0Sbs + int'(offset >> 10)) * UnitBeatsMax + int'(offset[9:5]);
    end
    if (addr >= Surf1Base && addr < Surf1Base + ADDR_W'(Surf1Sbs * 256)) begin
      offset = addr - Surf1Base;
      return (UnitS1 + int'(offset >> 8)) * UnitBeatsMax + int'(offset[7:5]);
    end
    if (addr >= PtBase && addr < PtBase + ADDR_W'(PtUnits * 32)) begin
      offset = addr - PtBase;
      return (UnitPt + int'(offset >> 5)) * UnitBeatsMax;
    end
    if (video_on && addr >= Surf2Base && addr < split) begin
      offset = addr - Surf2Base;
      return (vid_first(range) + int'(offset >> vid_y_shift)) * UnitBeatsMax +
          int'((offset & ((ADDR_W'(1) << vid_y_shift) - 1)) >> BEAT_SHIFT);
    end
    if (video_on && addr >= split && addr < video_end()) begin
      offset = addr - split;
      return (vid_first(range) + vid_y_sbs[range] + int'(offset >> vid_uv_shift)) * UnitBeatsMax +
          int'((offset & ((ADDR_W'(1) << vid_uv_shift) - 1)) >> BEAT_SHIFT);
    end
    return -1;
  endfunction

  function automatic int unit_beats(input int u);
    if (u < UnitS1) return 32;
    if (u < UnitPt) return 8;
    if (u < UnitVid) return 1;
    if (u - vid_first(vid_range_of(u)) < vid_y_sbs[vid_range_of(u)]) return (1 << vid_y_shift) / BEAT_BYTES;
    return (1 << vid_uv_shift) / BEAT_BYTES;
  endfunction

  function automatic logic [ADDR_W-1:0] unit_addr(input int u);
    int range;
    int index;
    if (u < UnitS1) return Surf0Base + ADDR_W'((u % Surf0Sbs) * 1024);
    if (u < UnitPt) return Surf1Base + ADDR_W'((u - UnitS1) * 256);
    if (u < UnitVid) return PtBase + ADDR_W'((u - UnitPt) * 32);
    range = vid_range_of(u);
    index = u - vid_first(range);
    if (index < vid_y_sbs[range]) return Surf2Base + (ADDR_W'(index) << vid_y_shift);
    return vid_split_of(range) + (ADDR_W'(index - vid_y_sbs[range]) << vid_uv_shift);
  endfunction

  function automatic string unit_name(input int u);
    if (u < UnitS1) return $sformatf("surface 0 SB %0d (bank %0d, address %h)", u % Surf0Sbs, u / Surf0Sbs,
                                     unit_addr(u));
    if (u < UnitPt) return $sformatf("surface 1 SB %0d (address %h)", u - UnitS1, unit_addr(u));
    if (u < UnitVid) return $sformatf("pass-through beat %h", unit_addr(u));
    if (u - vid_first(vid_range_of(u)) < vid_y_sbs[vid_range_of(u)]) begin
      return $sformatf("surface 2 Y SB %0d (plane %0d, address %h)", u - vid_first(vid_range_of(u)),
                       vid_plane[vid_range_of(u)], unit_addr(u));
    end
    return $sformatf("surface 2 UV SB %0d (plane %0d, address %h)",
                     u - vid_first(vid_range_of(u)) - vid_y_sbs[vid_range_of(u)], vid_plane[vid_range_of(u)],
                     unit_addr(u));
  endfunction

  // SCOREBOARD
  // Every write beat with a strobe is logged per unit in W order. The base image holds the log folded up to
  // unit_fold. A read is split into pieces, each a run of beats in one unit. A piece may return the image after
  // any log prefix from its lower bound (all beats of writes whose B was given before the AR) to the log length
  // at its first R beat.
  bit [DATA_W-1:0] base_img[0:NumUnits*UnitBeatsMax-1];
  int unit_fold[0:NumUnits-1];
  int unit_tail[0:NumUnits-1];
  int unit_floor[0:NumUnits-1];
  bit [DATA_W-1:0] log_data[0:NumUnits*LogDepth-1];
  bit [STRB_W-1:0] log_strb[0:NumUnits*LogDepth-1];
  int log_beat[0:NumUnits*LogDepth-1];
  bit [DATA_W-1:0] img[0:UnitBeatsMax-1];  // scratch image of one unit

  // A write lost to a master error or a reset, or a merge over holes filled with zeros, leaves the bytes of
  // a unit unknown. A mark at a log position clears every known byte there, and later entries make their
  // bytes known again. Unknown bytes match any data.
  bit [STRB_W-1:0] base_known[0:NumUnits*UnitBeatsMax-1];
  bit [STRB_W-1:0] img_known[0:UnitBeatsMax-1];
  bit log_wild[0:NumUnits*LogDepth-1];
  bit tail_wild[0:NumUnits-1];  // mark at the next entry

  initial begin
    for (int i = 0; i < NumUnits * UnitBeatsMax; i++) begin
      base_img[i]   = '0;
      base_known[i] = '1;
    end
    for (int u = 0; u < NumUnits; u++) begin
      unit_fold[u]  = 0;
      unit_tail[u]  = 0;
      unit_floor[u] = 0;
      tail_wild[u]  = 1'b0;
    end
  end

  function automatic bit wild_at(input int u, input int pos);
    if (pos >= unit_tail[u]) return tail_wild[u];
    return log_wild[u*LogDepth+pos%LogDepth];
  endfunction

  // Entry pos on top of img, which then holds the image after pos + 1 entries.
  function automatic void sb_apply(input int u, input int pos);
    int index;
    bit [DATA_W-1:0] mask;
    index = u * LogDepth + pos % LogDepth;
    mask = strobe_bits(log_strb[index]);
    img[log_beat[index]] = (img[log_beat[index]] & ~mask) | (log_data[index] & mask);
    img_known[log_beat[index]] |= log_strb[index];
    if (wild_at(u, pos + 1)) for (int b = 0; b < UnitBeatsMax; b++) img_known[b] = '0;
  endfunction

  // Image of unit u after the first `upto` log entries, into img and img_known.
  function automatic void sb_image(input int u, input int upto);
    for (int b = 0; b < unit_beats(u); b++) begin
      img[b] = base_img[u*UnitBeatsMax+b];
      img_known[b] = base_known[u*UnitBeatsMax+b];
    end
    if (wild_at(u, unit_fold[u])) for (int b = 0; b < UnitBeatsMax; b++) img_known[b] = '0;
    for (int pos = unit_fold[u]; pos < upto; pos++) sb_apply(u, pos);
  endfunction

  // Mark at log position `from`, or at the fold point when that has passed it.
  function automatic void sb_wild(input int u, input int from);
    if (from <= unit_fold[u]) begin
      for (int b = 0; b < UnitBeatsMax; b++) base_known[u*UnitBeatsMax+b] = '0;
    end else if (from >= unit_tail[u]) begin
      tail_wild[u] = 1'b1;
    end else begin
      log_wild[u*LogDepth+from%LogDepth] = 1'b1;
    end
  endfunction

  // MONITOR STATE
  // writes by acceptance number
  int mw_next = 0;
  int mw_wcur = 0;  // write taking W beats
  int mw_done_count = 0;
  int mw_num[0:Slots-1];
  logic [SLV_ID_W-1:0] mw_id[0:Slots-1];
  logic [ADDR_W-1:0] mw_addr[0:Slots-1];
  logic [7:0] mw_len[0:Slots-1];
  logic [2:0] mw_size[0:Slots-1];
  logic [1:0] mw_burst[0:Slots-1];
  int mw_bank[0:Slots-1];
  int mw_range[0:Slots-1];
  int mw_beat[0:Slots-1];
  int mw_ucount[0:Slots-1];
  int mw_unit[0:Slots*MaxBeats-1];
  int mw_upos[0:Slots*MaxBeats-1];  // last log position of the write in that unit
  int mw_fifo[0:16*Slots-1];
  int mw_fifo_head[0:15];
  int mw_fifo_count[0:15];
  bit w_finished[0:MaxOps-1];

  // W beats taken before their AW
  bit [DATA_W-1:0] pw_data[0:PendDepth-1];
  bit [STRB_W-1:0] pw_strb[0:PendDepth-1];
  bit pw_last[0:PendDepth-1];
  int pw_head = 0;
  int pw_count = 0;
  longint unsigned w_handshakes = 0;

  // reads by acceptance number
  int mr_next = 0;
  int mr_done_count = 0;
  bit mr_open[0:ReadSlots-1];
  int mr_num[0:ReadSlots-1];
  logic [SLV_ID_W-1:0] mr_id[0:ReadSlots-1];
  logic [ADDR_W-1:0] mr_addr[0:ReadSlots-1];
  logic [7:0] mr_len[0:ReadSlots-1];
  logic [2:0] mr_size[0:ReadSlots-1];
  logic [1:0] mr_burst[0:ReadSlots-1];
  longint unsigned mr_accept[0:ReadSlots-1];
  int mr_beat[0:ReadSlots-1];
  int mr_pcount[0:ReadSlots-1];
  int mr_key[0:ReadSlots*MaxBeats-1];
  int mr_piece[0:ReadSlots*MaxBeats-1];
  bit [DATA_W-1:0] mr_data[0:ReadSlots*MaxBeats-1];
  int mr_pu[0:ReadSlots*MaxBeats-1];
  int mr_plo[0:ReadSlots*MaxBeats-1];
  int mr_phi[0:ReadSlots*MaxBeats-1];
  longint unsigned mr_pfirst[0:ReadSlots*MaxBeats-1];
  logic [1:0] mr_resp[0:ReadSlots*MaxBeats-1];
  bit mr_perr[0:ReadSlots*MaxBeats-1];  // the piece may read as a poisoned header
  int mr_pepoch[0:ReadSlots*MaxBeats-1];
  int mr_fifo[0:16*Slots-1];
  int mr_fifo_head[0:15];
  int mr_fifo_count[0:15];
  bit r_finished[0:MaxOps-1];

  // PAGE POOL STATE
  // A compacted surface keeps its bodies in blocks of the page pool. A commit that finds no block writes nothing,
  // so the SB keeps its old image and the beats of that commit are lost, while later writes land on top. The block
  // does not say which SB lost its writes. So when POOL_EMPTY rises, and for every compacted write while it stays
  // raised, the SB opens a loss window over its log since the block was last idle, inside which beats may be lost
  // (see LOSS WINDOWS). Each quiet point reads such an SB back and takes the image it holds as its new base, which
  // closes the window.
  localparam logic [MST_ID_W-1:0] FreeId = 6'h18;
  localparam logic [MST_ID_W-1:0] RefillId = 6'h28;
  localparam logic [MST_ID_W-1:0] BodyReadId = 6'h10;
  bit pool_on = 1'b0;
  bit pool_hidden = 1'b0;
  bit unit_dirty[0:NumUnits-1];  // written since the block was last seen idle
  int idle_pos[0:NumUnits-1];  // log length when the block was last seen idle
  bit log_start[0:NumUnits*LogDepth-1];  // first entry of a write in its unit
  bit loss_on[0:NumUnits-1];
  int loss_lo[0:NumUnits-1];
  int loss_hi[0:NumUnits-1];
  bit loss_settle[0:NumUnits-1];  // a quiet point read of the SB is in flight
  bit [DATA_W-1:0] img_kept[0:UnitBeatsMax-1];
  bit [STRB_W-1:0] known_kept[0:UnitBeatsMax-1];
  int stat_loss_windows = 0;
  int stat_loss_reads = 0;  // pieces that matched only with beats lost
  int stat_loss_bytes = 0;  // rows checked byte by byte
  int stat_loss_settled = 0;
  int stat_loss_unknown = 0;  // windows that no quiet point read closed, whose bytes became unknown

  initial begin
    for (int u = 0; u < NumUnits; u++) begin
      unit_dirty[u] = 1'b0;
      idle_pos[u] = 0;
      loss_on[u] = 1'b0;
      loss_settle[u] = 1'b0;
    end
  end

  // statistics
  bit mon_verbose = 1'b0;
  bit fault_verbose = 1'b0;  // +fault_verbose lists every injected fault the master port shows
  // RD_HDR_ERR follows header checks, so a read served from a buffer that already holds the faulty SB may leave it
  // clear. +hdr_err_every_read asks for it after every SLVERR read instead.
  bit hdr_err_on_fetch = 1'b1;
  int stat_pieces = 0;
  int stat_open = 0;  // pieces with a choice of prefix
  int stat_old = 0;
  int stat_mid = 0;
  int stat_new = 0;
  int stat_untracked_w = 0;
  longint unsigned r_beats = 0;
  longint signed flip_beat = -1;  // +flip_beat=N corrupts R beat N as seen by the checker

  initial begin
    for (int i = 0; i < Slots; i++) begin
      mw_num[i]  = -1;
      mr_num[i]  = -1;
      mr_open[i] = 1'b0;
    end
    for (int i = 0; i < 16; i++) begin
      mw_fifo_head[i]  = 0;
      mw_fifo_count[i] = 0;
      mr_fifo_head[i]  = 0;
      mr_fifo_count[i] = 0;
    end
    for (int i = 0; i < MaxOps; i++) begin
      w_finished[i] = 1'b0;
      r_finished[i] = 1'b0;
    end
  end

  // Smallest lower bound of the open read pieces on unit u, or `limit`.
  function automatic int open_floor(input int u, input int limit);
    int low;
    low = limit;
    for (int r = 0; r < ReadSlots; r++) begin
      if (!mr_open[r]) continue;
      for (int p = 0; p < mr_pcount[r]; p++) begin
        if (mr_pu[r*MaxBeats+p] == u && mr_plo[r*MaxBeats+p] < low) low = mr_plo[r*MaxBeats+p];
      end
    end
    return low;
  endfunction

  function automatic void sb_fold(input int u);
    int limit;
    limit = open_floor(u, unit_floor[u]);

    // Entries since the last quiet point stay while the log has room, and so does a loss window. A window that
    // would fill the log is closed early, and the SB's bytes become unknown from its start.
    if (pool_on && limit > idle_pos[u] && unit_tail[u] - idle_pos[u] < LogDepth - 2) limit = idle_pos[u];
    if (loss_on[u] && unit_tail[u] - loss_lo[u] >= LogDepth - 2) begin
      $display("cycle %0d: testbench: loss window of %s closed early, its log is full", cycle, unit_name(u));
      sb_wild(u, loss_lo[u]);
      loss_on[u] = 1'b0;
      stat_loss_unknown++;
    end
    if (loss_on[u] && limit > loss_lo[u]) limit = loss_lo[u];
    if (limit <= unit_fold[u]) return;
    sb_image(u, limit);
    for (int b = 0; b < unit_beats(u); b++) begin
      base_img[u*UnitBeatsMax+b]   = img[b];
      base_known[u*UnitBeatsMax+b] = img_known[b];
    end
    unit_fold[u] = limit;
  endfunction

  function automatic int sb_append(input int u, input int beat, input bit [DATA_W-1:0] data,
                                   input bit [STRB_W-1:0] strb);
    int pos;
    int index;
    if (unit_tail[u] - unit_fold[u] >= LogDepth - 1) sb_fold(u);
    if (unit_tail[u] - unit_fold[u] >= LogDepth - 1) begin
      fail($sformatf("testbench: scoreboard log of %s is full", unit_name(u)));
    end
    pos = unit_tail[u];
    index = u * LogDepth + pos % LogDepth;
    log_data[index] = data;
    log_strb[index] = strb;
    log_beat[index] = beat;
    log_wild[index] = tail_wild[u];
    log_start[index] = 1'b0;
    tail_wild[u] = 1'b0;
    unit_tail[u]++;
    return pos;
  endfunction

  // Forget unit u and restart it from zeros, after its memory was cleared by another path.
  function automatic void sb_clear(input int u);
    if (open_floor(u, 32'h7FFF_FFFF) != 32'h7FFF_FFFF) fail($sformatf("testbench: %s cleared under a read",
                                                                        unit_name(u)));
    for (int b = 0; b < UnitBeatsMax; b++) begin
      base_img[u*UnitBeatsMax+b]   = '0;
      base_known[u*UnitBeatsMax+b] = '1;
    end
    tail_wild[u]  = 1'b0;
    unit_fold[u]  = unit_tail[u];
    unit_floor[u] = unit_tail[u];
    idle_pos[u]   = unit_tail[u];
    loss_on[u]    = 1'b0;
  endfunction

  function automatic void loss_open(input int u);
    if (!loss_on[u]) begin
      loss_on[u] = 1'b1;
      loss_lo[u] = idle_pos[u] > unit_fold[u] ? idle_pos[u] : unit_fold[u];
      stat_loss_windows++;
    end
    loss_hi[u] = unit_tail[u];
  endfunction

  // MONITOR: WRITE BEATS
  function automatic void apply_w(input bit [DATA_W-1:0] data, input bit [STRB_W-1:0] strb, input bit last);
    int slot;
    int key;
    int u;
    int pos;
    int found;
    logic [ADDR_W-1:0] addr;
    bit [STRB_W-1:0] bytes;
    slot = mw_wcur % Slots;
    addr = beat_addr(mw_addr[slot], mw_len[slot], mw_size[slot], mw_burst[slot], mw_beat[slot]);
    bytes = strb & lane_mask(addr, mw_size[slot]);
    key = unit_key(addr, mw_bank[slot], mw_range[slot]);
    if (key < 0) begin
      stat_untracked_w++;
    end else if (bytes != '0) begin
      u = key / UnitBeatsMax;
      pos = sb_append(u, key % UnitBeatsMax, data, bytes);
      unit_dirty[u] = 1'b1;
      if (pool_hidden && unit_compact(u)) loss_open(u);
      found = -1;
      for (int i = 0; i < mw_ucount[slot]; i++) if (mw_unit[slot*MaxBeats+i] == u) found = i;
      if (found < 0) begin
        log_start[u*LogDepth+pos%LogDepth] = 1'b1;
        found = mw_ucount[slot];
        mw_unit[slot*MaxBeats+found] = u;
        mw_ucount[slot]++;
      end
      mw_upos[slot*MaxBeats+found] = pos;
    end
    if (last != (mw_beat[slot] == int'(mw_len[slot]))) begin
      fail($sformatf("testbench: WLAST %0d on beat %0d of write %0d", last, mw_beat[slot], mw_wcur));
    end
    if (mw_beat[slot] == int'(mw_len[slot])) mw_wcur++;
    else mw_beat[slot]++;
  endfunction

  function automatic void drain_pending_w();
    while (pw_count > 0 && mw_wcur < mw_next) begin
      apply_w(pw_data[pw_head], pw_strb[pw_head], pw_last[pw_head]);
      pw_head = (pw_head + 1) % PendDepth;
      pw_count--;
    end
  endfunction

  // POISONED HEADERS
  // unit_poison is set when a poisoned header goes to memory and cleared by the OKAY B of a good header.
  // A commit that ends in an error or a reset while it is set leaves the SB reading as SLVERR.
  bit unit_poison[0:NumUnits-1];
  bit unit_bad[0:NumUnits-1];
  // An SB given up by a plane move may hold a header of the other plane, which is faulty, until a write of it
  // has its B.
  bit unit_lost[0:NumUnits-1];
  int unit_bad_epoch[0:NumUnits-1];
  bit bad_since_clear = 1'b0;
  bit err_read_seen = 1'b0;  // a client read got the faulty header response since IRQ_STATUS was cleared
  bit err_read_unit[0:NumUnits-1];
  int stat_err_pieces = 0;
  int stat_unknown = 0;  // pieces matched against an image with unknown bytes

  initial begin
    for (int u = 0; u < NumUnits; u++) begin
      unit_poison[u] = 1'b0;
      unit_bad[u] = 1'b0;
      unit_lost[u] = 1'b0;
      unit_bad_epoch[u] = 0;
      err_read_unit[u] = 1'b0;
    end
  end

  function automatic void set_bad(input int u);
    unit_bad[u] = 1'b1;
    unit_bad_epoch[u]++;
    bad_since_clear = 1'b1;
  endfunction

  // MONITOR: READ CHECK
  function automatic bit piece_matches(input int slot, input int p);
    int key;
    int index;
    bit [DATA_W-1:0] mask;
    logic [ADDR_W-1:0] addr;
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] != p) continue;
      key = mr_key[index];
      mask = '1;
      if (unit_pt(key / UnitBeatsMax)) begin
        addr = beat_addr(mr_addr[slot], mr_len[slot], mr_size[slot], mr_burst[slot], i);
        mask = strobe_bits(lane_mask(addr, mr_size[slot]));
      end
      mask &= strobe_bits(img_known[key%UnitBeatsMax]);
      if ((mr_data[index] & mask) != (img[key%UnitBeatsMax] & mask)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit piece_known(input int slot, input int p);
    int index;
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] == p && img_known[mr_key[index]%UnitBeatsMax] != '1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Names the first unit, row and log prefix whose image holds this row, to tell stale data from misrouted data.
  function automatic void find_row(input bit [DATA_W-1:0] data);
    for (int uu = 0; uu < NumUnits; uu++) begin
      for (int pos = unit_fold[uu]; pos <= unit_tail[uu]; pos++) begin
        sb_image(uu, pos);
        for (int b = 0; b < unit_beats(uu); b++) begin
          if (img[b] == data) begin
            $display("    seen row is row %0d of %s after log entry %0d", b, unit_name(uu), pos);
            return;
          end
        end
      end
    end
    $display("    seen row is in no logged image");
  endfunction

  function automatic void report_piece(input int slot, input int p);
    int u;
    int key;
    int index;
    bit [DATA_W-1:0] at_lo;
    bit [DATA_W-1:0] at_hi;
    u = mr_pu[slot*MaxBeats+p];
    $display("read %0d: ID %0d address %h len %0d size %0d burst %0d, accepted in cycle %0d", mr_num[slot],
             mr_id[slot], mr_addr[slot], mr_len[slot] + 1, mr_size[slot], mr_burst[slot], mr_accept[slot]);
    $display("  %s: no log prefix in [%0d, %0d] matches (log %0d to %0d, first R beat in cycle %0d)",
             unit_name(u), mr_plo[slot*MaxBeats+p], mr_phi[slot*MaxBeats+p], unit_fold[u], unit_tail[u],
             mr_pfirst[slot*MaxBeats+p]);
    if (loss_on[u]) loss_report(slot, p);
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] != p) continue;
      key = mr_key[index];
      sb_image(u, mr_plo[slot*MaxBeats+p]);
      at_lo = img[key%UnitBeatsMax];
      sb_image(u, mr_phi[slot*MaxBeats+p]);
      at_hi = img[key%UnitBeatsMax];
      if (mr_data[index] != at_lo && mr_data[index] != at_hi) begin
        $display("  beat %0d (row %0d of the unit)", i, key % UnitBeatsMax);
        $display("    oldest allowed %h", at_lo);
        $display("    newest allowed %h", at_hi);
        $display("    seen           %h", mr_data[index]);
        find_row(mr_data[index]);
        break;
      end
    end
  endfunction

  // A piece with an error beat must be the faulty header response of a poisoned SB: SLVERR with zero data on
  // every beat of the piece.
  function automatic bit check_error_piece(input int slot, input int p);
    int u;
    int index;
    int errors;
    int beats;
    bit allowed;
    u = mr_pu[slot*MaxBeats+p];
    errors = 0;
    beats = 0;
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] != p) continue;
      beats++;
      if (mr_resp[index] != RESP_OKAY) errors++;
    end
    if (errors == 0) return 1'b0;
    allowed = mr_perr[slot*MaxBeats+p] || unit_bad[u] || mr_pepoch[slot*MaxBeats+p] != unit_bad_epoch[u];
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] != p) continue;
      if (!allowed || errors != beats || mr_resp[index] != RESP_SLVERR || mr_data[index] != '0) begin
        $display("read %0d: ID %0d address %h len %0d size %0d burst %0d, accepted in cycle %0d", mr_num[slot],
                 mr_id[slot], mr_addr[slot], mr_len[slot] + 1, mr_size[slot], mr_burst[slot], mr_accept[slot]);
        $display("  %s: %0d of %0d beats with an error response, poisoned header possible %0d", unit_name(u),
                 errors, beats, allowed);
        $display("  beat %0d RRESP %0d data %h", i, mr_resp[index], mr_data[index]);
        fail($sformatf("read %0d (ID %0d at %h) got RRESP %0d on %s", mr_num[slot], mr_id[slot], mr_addr[slot],
                       mr_resp[index], unit_name(u)));
        break;
      end
    end
    stat_err_pieces++;
    if (fault_verbose) begin
      $display("cycle %0d: read %0d of %s accepted in cycle %0d got the faulty header response", cycle, mr_num[slot],
               unit_name(u), mr_accept[slot]);
    end
    err_read_seen = 1'b1;
    err_read_unit[u] = 1'b1;
    return 1'b1;
  endfunction

  // MONITOR: LOSS WINDOWS
  // A buffer can close between two beats of a burst that does not wrap, so a failed commit can lose part of a write,
  // and more than one commit of the SB can fail before the next quiet point. Each row of the SB therefore reads as
  // its image at the start of the window with any subset of the window's beats to that row left out, each beat
  // whole, and with the beats past the window applied. The row's possible images are kept as a set, which a beat
  // with every strobe set collapses again. Beats of a few random bytes each can make the set too large to keep, and
  // such a row is checked byte by byte instead: each byte as it was or as one of the window's beats wrote it.
  localparam int MaxRowImages = 256;
  bit [DATA_W-1:0] row_value[0:2*MaxRowImages-1];
  bit [STRB_W-1:0] row_known[0:2*MaxRowImages-1];

  function automatic bit loss_bytes(input int u, input int row, input int upto, input bit [DATA_W-1:0] data);
    int index;
    bit [255:0] values;
    bit any;
    bit [STRB_W-1:0] known;
    known = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      values = '0;
      values[img_kept[row][8*lane+:8]] = 1'b1;
      any = !known_kept[row][lane];
      for (int pos = loss_lo[u]; pos < upto; pos++) begin
        index = u * LogDepth + pos % LogDepth;
        if (log_beat[index] == row && log_strb[index][lane]) begin
          if (pos >= loss_hi[u]) begin
            values = '0;
            any = 1'b0;
          end
          values[log_data[index][8*lane+:8]] = 1'b1;
        end
        if (wild_at(u, pos + 1)) any = 1'b1;
      end
      if (!any && !values[data[8*lane+:8]]) return 1'b0;
      known[lane] = !any;
    end
    img[row] = data;
    img_known[row] = known;
    return 1'b1;
  endfunction

  function automatic bit loss_row(input int u, input int row, input int upto, input bit [DATA_W-1:0] data);
    int count;
    int kept;
    int index;
    bit [DATA_W-1:0] mask;
    bit [DATA_W-1:0] value;
    bit [STRB_W-1:0] known;
    bit seen;
    row_value[0] = img_kept[row];
    row_known[0] = known_kept[row];
    count = 1;
    for (int pos = loss_lo[u]; pos < upto; pos++) begin
      index = u * LogDepth + pos % LogDepth;
      if (log_beat[index] == row) begin
        mask = strobe_bits(log_strb[index]);
        kept = pos < loss_hi[u] ? count : 0;
        for (int i = 0; i < count; i++) begin
          value = (row_value[i] & ~mask) | (log_data[index] & mask);
          known = row_known[i] | log_strb[index];
          seen = 1'b0;
          for (int j = 0; j < kept && !seen; j++) seen = row_value[j] == value && row_known[j] == known;
          if (seen) continue;
          row_value[kept] = value;
          row_known[kept] = known;
          kept++;
        end
        if (kept > MaxRowImages) begin
          stat_loss_bytes++;
          return loss_bytes(u, row, upto, data);
        end
        count = kept;
      end
      if (wild_at(u, pos + 1)) for (int i = 0; i < count; i++) row_known[i] = '0;
    end
    for (int i = 0; i < count; i++) begin
      mask = strobe_bits(row_known[i]);
      if ((data & mask) == (row_value[i] & mask)) begin
        img[row] = row_value[i];
        img_known[row] = row_known[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // All rows of a piece share one log prefix. Returns that prefix, with the rows that matched left in img, or -1.
  function automatic int loss_search(input int slot, input int p, input int lo, input int hi);
    int u;
    int index;
    int first;
    int last;
    bit matched;
    u = mr_pu[slot*MaxBeats+p];
    if (hi < loss_lo[u]) return -1;
    sb_image(u, loss_lo[u]);
    for (int b = 0; b < UnitBeatsMax; b++) begin
      img_kept[b]   = img[b];
      known_kept[b] = img_known[b];
    end
    first = lo > loss_lo[u] ? lo : loss_lo[u];
    last = hi > loss_lo[u] ? hi : loss_lo[u];
    for (int upto = first; upto <= last; upto++) begin
      matched = 1'b1;
      for (int i = 0; i <= int'(mr_len[slot]) && matched; i++) begin
        index = slot * MaxBeats + i;
        if (mr_piece[index] != p) continue;
        if (unit_pt(mr_key[index] / UnitBeatsMax)) return -1;
        matched = loss_row(u, mr_key[index] % UnitBeatsMax, upto, mr_data[index]);
      end
      if (matched) return upto;
    end
    return -1;
  endfunction

  // The writes of the window, and for each row of the piece the log prefixes whose image holds what was seen.
  function automatic void loss_report(input int slot, input int p);
    int u;
    int index;
    int row;
    int hi;
    string list;
    u = mr_pu[slot*MaxBeats+p];
    hi = mr_phi[slot*MaxBeats+p];
    $display("  nor does any set of beats lost inside the loss window [%0d, %0d]", loss_lo[u], loss_hi[u]);
    for (int pos = loss_lo[u]; pos < loss_hi[u]; pos++) begin
      index = u * LogDepth + pos % LogDepth;
      if (pos == loss_lo[u] || log_start[index]) list = $sformatf("  write from entry %0d: rows", pos);
      list = {list, $sformatf(" %0d", log_beat[index])};
      if (pos + 1 == loss_hi[u] || log_start[u*LogDepth+(pos+1)%LogDepth]) $display("%s", list);
    end
    for (int i = 0; i <= int'(mr_len[slot]); i++) begin
      index = slot * MaxBeats + i;
      if (mr_piece[index] != p) continue;
      row = mr_key[index] % UnitBeatsMax;
      list = "";
      sb_image(u, loss_lo[u]);
      for (int pos = loss_lo[u]; pos <= hi; pos++) begin
        if ((mr_data[index] & strobe_bits(img_known[row])) == (img[row] & strobe_bits(img_known[row]))) begin
          list = {list, $sformatf(" %0d", pos)};
        end
        if (pos < hi) sb_apply(u, pos);
      end
      $display("  row %0d seen as after entries%s", row, list);
    end
  endfunction

  // A quiet point read of the whole SB, with no write open, shows the image it holds, which becomes its base.
  function automatic void loss_adopt(input int slot, input int p, input int lo, input int hi);
    int u;
    int beats;
    u = mr_pu[slot*MaxBeats+p];
    beats = 0;
    for (int i = 0; i <= int'(mr_len[slot]); i++) if (mr_piece[slot*MaxBeats+i] == p) beats++;
    if (lo != unit_tail[u] || hi != lo || beats != unit_beats(u)) return;
    for (int b = 0; b < unit_beats(u); b++) begin
      base_img[u*UnitBeatsMax+b]   = img[b];
      base_known[u*UnitBeatsMax+b] = img_known[b];
    end
    unit_fold[u]  = unit_tail[u];
    unit_floor[u] = unit_tail[u];
    loss_on[u] = 1'b0;
    loss_settle[u] = 1'b0;
    stat_loss_settled++;
  endfunction

  function automatic void check_read(input int slot);
    int u;
    int lo;
    int hi;
    int found;
    for (int p = 0; p < mr_pcount[slot]; p++) begin
      u  = mr_pu[slot*MaxBeats+p];
      lo = mr_plo[slot*MaxBeats+p];
      hi = mr_phi[slot*MaxBeats+p];
      if (check_error_piece(slot, p)) continue;
      sb_image(u, lo);
      found = -1;
      for (int pos = lo; pos <= hi; pos++) begin
        if (piece_matches(slot, p)) begin
          found = pos;
          break;
        end
        if (pos < hi) sb_apply(u, pos);
      end
      if (found < 0 && loss_on[u]) begin
        found = loss_search(slot, p, lo, hi);
        if (found >= 0) stat_loss_reads++;
      end
      if (found >= 0 && loss_on[u] && loss_settle[u]) loss_adopt(slot, p, lo, hi);
      stat_pieces++;
      if (lo < hi) begin
        stat_open++;
        if (found == lo) stat_old++;
        else if (found == hi) stat_new++;
        else if (found > lo) stat_mid++;
        if (mon_verbose && found >= 0) begin
          $display("cycle %0d: read %0d of %s saw log prefix %0d of [%0d, %0d]", cycle, mr_num[slot],
                   unit_name(u), found, lo, hi);
        end
      end
      if (found >= 0 && !piece_known(slot, p)) stat_unknown++;
      if (found < 0) begin
        report_piece(slot, p);
        fail($sformatf("read %0d (ID %0d at %h) returned data that no allowed write prefix of %s gives",
                       mr_num[slot], mr_id[slot], mr_addr[slot], unit_name(u)));
      end
    end
  endfunction

  // MONITOR
  // Channels are taken in this order within a cycle: AR, R, AW, W, B. A read accepted in the cycle of a B
  // may miss that write, and an R beat never sees a W beat of its own cycle.
  always @(posedge clk) begin
    int slot;
    int id;
    int index;
    int key;
    int found;
    int u;
    int p;
    logic [ADDR_W-1:0] addr;
    if (rst_n) begin
      // AR
      if (slv_req.ar_valid && slv_rsp.ar_ready) begin
        slot = mr_next % Slots;
        if (mr_open[slot]) fail("testbench: too many reads open in the monitor");
        mr_open[slot] = 1'b1;
        mr_num[slot] = mr_next;
        mr_id[slot] = slv_req.ar.id;
        mr_addr[slot] = slv_req.ar.addr;
        mr_len[slot] = slv_req.ar.len;
        mr_size[slot] = slv_req.ar.size;
        mr_burst[slot] = slv_req.ar.burst;
        mr_accept[slot] = cycle;
        mr_beat[slot] = 0;
        mr_pcount[slot] = 0;
        for (int i = 0; i <= int'(slv_req.ar.len); i++) begin
          addr = beat_addr(slv_req.ar.addr, slv_req.ar.len, slv_req.ar.size, slv_req.ar.burst, i);
          key = unit_key(addr, bank_at(cycle), vid_range_at(cycle));
          if (key < 0) fail($sformatf("testbench: read beat at %h is outside the scoreboard", addr));
          u = key / UnitBeatsMax;

          // A WRAP burst that wraps back into its first SB opens a second piece of it, and that piece is
          // checked against a prefix of its own. No other burst comes back to an SB it has left.
          found = -1;
          if (mr_pcount[slot] > 0 && mr_pu[slot*MaxBeats+mr_pcount[slot]-1] == u) found = mr_pcount[slot] - 1;
          if (found < 0) begin
            for (int q = 0; q < mr_pcount[slot]; q++) begin
              if (mr_pu[slot*MaxBeats+q] == u && (q != 0 || slv_req.ar.burst != BURST_WRAP)) begin
                fail($sformatf("testbench: read beat at %h comes back to %s", addr, unit_name(u)));
              end
            end
            found = mr_pcount[slot];
            mr_pu[slot*MaxBeats+found] = u;
            mr_plo[slot*MaxBeats+found] = unit_floor[u];
            mr_phi[slot*MaxBeats+found] = -1;
            mr_perr[slot*MaxBeats+found] = unit_bad[u] || unit_lost[u];
            mr_pepoch[slot*MaxBeats+found] = unit_bad_epoch[u];
            mr_pcount[slot]++;
          end
          mr_key[slot*MaxBeats+i] = key;
          mr_piece[slot*MaxBeats+i] = found;
        end
        id = int'(slv_req.ar.id);
        mr_fifo[id*Slots+(mr_fifo_head[id]+mr_fifo_count[id])%Slots] = mr_next;
        mr_fifo_count[id]++;
        mr_next++;
      end

      // R
      if (slv_rsp.r_valid && slv_req.r_ready) begin
        id = int'(slv_rsp.r.id);
        if (mr_fifo_count[id] == 0) begin
          fail($sformatf("R beat with ID %0d and no read of that ID open", id));
        end else begin
          slot = mr_fifo[id*Slots+mr_fifo_head[id]] % Slots;
          index = slot * MaxBeats + mr_beat[slot];
          mr_data[index] = slv_rsp.r.data;
          mr_resp[index] = slv_rsp.r.resp;
          if (longint'(r_beats) == flip_beat) mr_data[index][0] = ~mr_data[index][0];
          r_beats++;
          p = mr_piece[index];
          if (mr_phi[slot*MaxBeats+p] < 0) begin
            mr_phi[slot*MaxBeats+p] = unit_tail[mr_pu[slot*MaxBeats+p]];
            mr_pfirst[slot*MaxBeats+p] = cycle;
            if (unit_bad[mr_pu[slot*MaxBeats+p]]) mr_perr[slot*MaxBeats+p] = 1'b1;
          end
          if (slv_rsp.r.last != (mr_beat[slot] == int'(mr_len[slot]))) begin
            fail($sformatf("read %0d (ID %0d at %h): RLAST %0d on beat %0d of %0d", mr_num[slot], id,
                           mr_addr[slot], slv_rsp.r.last, mr_beat[slot], mr_len[slot] + 1));
          end
          if (mr_beat[slot] == int'(mr_len[slot])) begin
            check_read(slot);
            mr_open[slot] = 1'b0;
            mr_fifo_head[id] = (mr_fifo_head[id] + 1) % Slots;
            mr_fifo_count[id]--;
            r_finished[mr_num[slot]%MaxOps] = 1'b1;
            mr_done_count++;
          end else begin
            mr_beat[slot]++;
          end
        end
      end

      // AW
      if (slv_req.aw_valid && slv_rsp.aw_ready) begin
        slot = mw_next % Slots;
        if (mw_num[slot] >= 0 && !w_finished[mw_num[slot]%MaxOps]) begin
          fail("testbench: too many writes open in the monitor");
        end
        mw_num[slot] = mw_next;
        mw_id[slot] = slv_req.aw.id;
        mw_addr[slot] = slv_req.aw.addr;
        mw_len[slot] = slv_req.aw.len;
        mw_size[slot] = slv_req.aw.size;
        mw_burst[slot] = slv_req.aw.burst;
        mw_bank[slot] = bank_at(cycle);
        mw_range[slot] = vid_range_at(cycle);
        mw_beat[slot] = 0;
        mw_ucount[slot] = 0;
        id = int'(slv_req.aw.id);
        mw_fifo[id*Slots+(mw_fifo_head[id]+mw_fifo_count[id])%Slots] = mw_next;
        mw_fifo_count[id]++;
        mw_next++;
        drain_pending_w();
      end

      // W
      if (slv_req.w_valid && slv_rsp.w_ready) begin
        w_handshakes++;
        if (pw_count == PendDepth) fail("testbench: too many W beats ahead of their AW");
        index = (pw_head + pw_count) % PendDepth;
        pw_data[index] = slv_req.w.data;
        pw_strb[index] = slv_req.w.strb;
        pw_last[index] = slv_req.w.last;
        pw_count++;
        drain_pending_w();
      end

      // B
      if (slv_rsp.b_valid && slv_req.b_ready) begin
        id = int'(slv_rsp.b.id);
        if (mw_fifo_count[id] == 0) begin
          fail($sformatf("B with ID %0d and no write of that ID open", id));
        end else begin
          slot = mw_fifo[id*Slots+mw_fifo_head[id]] % Slots;
          if (mw_wcur <= mw_num[slot]) begin
            fail($sformatf("write %0d (ID %0d at %h) got its B before its last W beat", mw_num[slot], id,
                           mw_addr[slot]));
          end
          if (slv_rsp.b.resp != RESP_OKAY) begin
            fail($sformatf("write %0d (ID %0d at %h) got BRESP %0d", mw_num[slot], id, mw_addr[slot],
                           slv_rsp.b.resp));
          end
          for (int i = 0; i < mw_ucount[slot]; i++) begin
            u = mw_unit[slot*MaxBeats+i];
            if (mw_upos[slot*MaxBeats+i] + 1 > unit_floor[u]) unit_floor[u] = mw_upos[slot*MaxBeats+i] + 1;
            unit_lost[u] = 1'b0;
          end
          mw_fifo_head[id] = (mw_fifo_head[id] + 1) % Slots;
          mw_fifo_count[id]--;
          w_finished[mw_num[slot]%MaxOps] = 1'b1;
          mw_done_count++;
        end
      end
    end
  end

  // MASTER MONITOR
  // Old header reads (IDs 0x24 to 0x27) that fail twice in a row leave a merged SB with holes of zeros, and
  // commit write errors lose a write. Both mark the unit in the scoreboard. Poisoned and good header beats
  // are followed to their B.
  localparam int MstFifo = 64;
  localparam logic [MST_ID_W-1:0] OldHdrIdLo = 6'h24;
  localparam logic [MST_ID_W-1:0] OldHdrIdHi = 6'h27;
  localparam int KindOther = 0;
  localparam int KindHeader = 1;
  localparam int KindBody = 2;
  localparam int KindSig = 3;

  int hdr_fail[0:NumUnits-1];  // failed attempts of the current old header read
  int hdr_ar_tail[0:NumUnits-1];  // log length at the first attempt
  int mst_ar_unit[0:4*MstFifo-1];
  int mst_ar_head[0:3];
  int mst_ar_count[0:3];
  int mst_b_unit[0:64*MstFifo-1];
  int mst_b_kind[0:64*MstFifo-1];
  bit mst_b_good[0:64*MstFifo-1];
  int mst_b_head[0:63];
  int mst_b_count[0:63];
  int mst_w_slot[0:MstFifo-1];  // writes in AW order, as slots of mst_b_*
  int mst_w_left[0:MstFifo-1];
  int mst_w_head = 0;
  int mst_w_count = 0;
  bit mst_rd_err_seen = 1'b0;
  bit mst_wr_err_seen = 1'b0;
  bit mst_wr_err_maybe = 1'b0;  // a failed ring entry write of a held class may raise MST_WR_ERR
  int directed_unit = -1;  // unit whose zero fill the test has put in the log
  bit directed_pending = 1'b0;
  int stat_double_fail = 0;
  int stat_single_fail = 0;
  int stat_poisoned = 0;
  int stat_wr_errors = 0;
  int stat_resets = 0;

  function automatic void master_monitor_reset();
    for (int u = 0; u < NumUnits; u++) hdr_fail[u] = 0;
    for (int i = 0; i < 4; i++) begin
      mst_ar_head[i]  = 0;
      mst_ar_count[i] = 0;
    end
    for (int i = 0; i < 64; i++) begin
      mst_b_head[i]  = 0;
      mst_b_count[i] = 0;
    end
    mst_w_head = 0;
    mst_w_count = 0;
    pool_monitor_reset();
  endfunction

  initial master_monitor_reset();

  // Body slot layout of each buffer set: set_tile is the layout of the active descriptor, which the master
  // monitor and the memory model follow, and set_tile_next the one that the next FRAME applies.
  bit set_tile[0:3] = '{1'b0, 1'b0, 1'b0, 1'b0};
  bit set_tile_next[0:3] = '{1'b0, 1'b0, 1'b0, 1'b0};
  bit set_compact[0:3] = '{1'b0, 1'b0, 1'b0, 1'b0};  // bodies in the page pool

  // Unit of a header, body or signature address of the buffer sets 0 to 3, and its kind into buffer_kind.
  int buffer_kind;

  function automatic int buffer_unit(input logic [ADDR_W-1:0] addr);
    int count;
    int bytes;
    int first;
    int regions;
    buffer_kind = KindOther;
    if (video_on) begin
      count = video_units();
      first = vid_first(vid_range);
      regions = set_tile[3] ? 3 : 2;
      bytes = regions * (vid_plane[vid_range] << PAGE_SHIFT);
      if (addr >= set_hdr(3) && addr < set_hdr(3) + ADDR_W'(32 * count)) begin
        buffer_kind = KindHeader;
        return first + int'((addr - set_hdr(3)) >> 5);
      end
      if (addr >= set_body(3) && addr < set_body(3) + ADDR_W'(bytes)) begin
        buffer_kind = KindBody;
        return first + int'((addr - set_body(3)) / ADDR_W'(regions << vid_y_shift));
      end
      if (addr >= set_body(3) && addr < set_body(3) + ADDR_W'(regions * (vid_pages << PAGE_SHIFT))) begin
        buffer_kind = KindBody;
        return first + vid_y_sbs[vid_range] +
            int'((addr - set_body(3) - ADDR_W'(bytes)) / ADDR_W'(regions << vid_uv_shift));
      end
      if (addr >= set_sig(3) && addr < set_sig(3) + ADDR_W'(64 * count)) begin
        buffer_kind = KindSig;
        return first + int'((addr - set_sig(3)) >> 6);
      end
    end
    for (int set = 0; set < 3; set++) begin
      count = set < 2 ? Surf0Sbs : Surf1Sbs;
      bytes = set < 2 ? 1024 : 256;
      first = set < 2 ? set * Surf0Sbs : UnitS1;
      regions = set_tile[set] ? 3 : 2;
      if (addr >= set_hdr(set) && addr < set_hdr(set) + ADDR_W'(32 * count)) begin
        buffer_kind = KindHeader;
        return first + int'((addr - set_hdr(set)) >> 5);
      end
      if (addr >= set_body(set) && addr < set_body(set) + ADDR_W'(regions * bytes * count)) begin
        buffer_kind = KindBody;
        return first + int'((addr - set_body(set)) / ADDR_W'(regions * bytes));
      end
      if (addr >= set_sig(set) && addr < set_sig(set) + ADDR_W'(64 * count)) begin
        buffer_kind = KindSig;
        return first + int'((addr - set_sig(set)) >> 6);
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int id;
    int u;
    int kind;
    int index;
    if (rst_n) begin
      if (fault_verbose && mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id[5:3] == 3'd0) begin
        u = buffer_unit(mst_req.ar.addr);
        kind = buffer_kind;
        if (u >= 0) $display("cycle %0d: header fetch of %s for a client read", cycle, unit_name(u));
      end

      // old header reads
      if (mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id >= OldHdrIdLo && mst_req.ar.id <= OldHdrIdHi) begin
        id = int'(mst_req.ar.id - OldHdrIdLo);
        u = buffer_unit(mst_req.ar.addr);
        kind = buffer_kind;
        if (kind != KindHeader) u = -1;
        if (u >= 0 && hdr_fail[u] == 0) hdr_ar_tail[u] = unit_tail[u];
        mst_ar_unit[id*MstFifo+(mst_ar_head[id]+mst_ar_count[id])%MstFifo] = u;
        mst_ar_count[id]++;
      end
      if (mst_rsp.r_valid && mst_req.r_ready) begin
        if (mst_rsp.r.resp != RESP_OKAY) mst_rd_err_seen = 1'b1;
        if (mst_rsp.r.id >= OldHdrIdLo && mst_rsp.r.id <= OldHdrIdHi && mst_rsp.r.last) begin
          id = int'(mst_rsp.r.id - OldHdrIdLo);
          if (mst_ar_count[id] == 0) fail("old header R with no read open");
          u = mst_ar_unit[id*MstFifo+mst_ar_head[id]];
          mst_ar_head[id] = (mst_ar_head[id] + 1) % MstFifo;
          mst_ar_count[id]--;
          if (fault_verbose && u >= 0) begin
            $display("cycle %0d: old header read of %s: RRESP %0d (log %0d, %0d at the first attempt)", cycle,
                     unit_name(u), mst_rsp.r.resp, unit_tail[u], hdr_ar_tail[u]);
          end
          if (u >= 0 && mst_rsp.r.resp == RESP_OKAY) begin
            hdr_fail[u] = 0;
          end else if (u >= 0 && hdr_fail[u] == 0) begin
            hdr_fail[u] = 1;
            stat_single_fail++;
          end else if (u >= 0) begin
            hdr_fail[u] = 0;
            stat_double_fail++;
            if (pool_on && unit_compact(u)) pool_old_lost();
            if (directed_pending && u == directed_unit) directed_pending = 1'b0;
            else sb_wild(u, hdr_ar_tail[u]);
          end
        end
      end

      // commit writes
      if (mst_req.aw_valid && mst_rsp.aw_ready) begin
        id = int'(mst_req.aw.id);
        u = buffer_unit(mst_req.aw.addr);
        kind = buffer_kind;
        if (mst_req.aw.id[5:4] != 2'd1) u = -1;
        if (mst_b_count[id] == MstFifo || mst_w_count == MstFifo) fail("testbench: master monitor is full");
        index = id * MstFifo + (mst_b_head[id] + mst_b_count[id]) % MstFifo;
        mst_b_unit[index] = u;
        mst_b_kind[index] = kind;
        mst_b_good[index] = 1'b0;
        if (pool_on) pool_aw(id, index);
        mst_b_count[id]++;
        mst_w_slot[(mst_w_head+mst_w_count)%MstFifo] = index;
        mst_w_left[(mst_w_head+mst_w_count)%MstFifo] = int'(mst_req.aw.len) + 1;
        mst_w_count++;
      end
      if (mst_req.w_valid && mst_rsp.w_ready) begin
        if (mst_w_count == 0) fail("testbench: master W beat ahead of its AW");
        index = mst_w_slot[mst_w_head];
        u = mst_b_unit[index];
        if (u >= 0 && mst_b_kind[index] == KindHeader) begin
          mst_b_good[index] = u_dram.hdr_check_ok(mst_req.w.data);
          if (fault_verbose) begin
            $display("cycle %0d: %s header of %s written (log %0d)", cycle, mst_b_good[index] ? "good" : "poisoned",
                     unit_name(u), unit_tail[u]);
          end
          if (!mst_b_good[index]) begin
            unit_poison[u] = 1'b1;
            stat_poisoned++;
          end
        end
        if (pool_on) pool_w(index);
        mst_w_left[mst_w_head]--;
        if (mst_w_left[mst_w_head] == 0) begin
          mst_w_head = (mst_w_head + 1) % MstFifo;
          mst_w_count--;
        end
      end
      if (mst_rsp.b_valid && mst_req.b_ready) begin
        id = int'(mst_rsp.b.id);
        if (mst_b_count[id] == 0) fail("master B with no write open");
        index = id * MstFifo + mst_b_head[id];
        mst_b_head[id] = (mst_b_head[id] + 1) % MstFifo;
        mst_b_count[id]--;
        u = mst_b_unit[index];
        // a ring entry write raises MST_WR_ERR only when its retry fails too
        if (mst_rsp.b.resp != RESP_OKAY && mst_rsp.b.id != FreeId) mst_wr_err_seen = 1'b1;
        if (fault_verbose && u >= 0 && mst_rsp.b.resp != RESP_OKAY) begin
          $display("cycle %0d: commit write of kind %0d of %s: BRESP %0d (log %0d)", cycle, mst_b_kind[index],
                   unit_name(u), mst_rsp.b.resp, unit_tail[u]);
        end
        if (u >= 0 && mst_rsp.b.resp != RESP_OKAY) begin
          stat_wr_errors++;
          sb_wild(u, unit_tail[u]);
          if (unit_poison[u]) set_bad(u);
        end else if (u >= 0 && mst_b_kind[index] == KindHeader && mst_b_good[index]) begin
          unit_poison[u] = 1'b0;
          unit_bad[u] = 1'b0;
        end
        if (pool_on) pool_b(id, index, mst_rsp.b.resp);
      end
    end
  end

  // CLIENT TRAFFIC
  // AW and AR are handshaken in the order of the calls below, so the issue numbers are the monitor numbers.
  int wr_issued = 0;
  int rd_issued = 0;
  bit rd_lock = 1'b0;
  int wtag_ring[0:255];
  int wtag_head = 0;
  int wtag_count = 0;
  int rtag_ring[0:255];
  int rtag_head = 0;
  int rtag_count = 0;

  // beats of the next write
  bit [DATA_W-1:0] wbuf_data[0:MaxBeats-1];
  bit [STRB_W-1:0] wbuf_strb[0:MaxBeats-1];

  // BFM tags are freed in issue order; the monitor does the checking.
  initial begin : reap_writes
    logic [1:0] resp;
    bit abandoned;
    forever begin
      if (wtag_count > 0) begin
        u_client.wait_write(wtag_ring[wtag_head], resp, abandoned);
        wtag_head = (wtag_head + 1) % 256;
        wtag_count--;
      end else begin
        @(posedge clk);
      end
    end
  end

  initial begin : reap_reads
    logic [1:0] resp;
    bit abandoned;
    forever begin
      if (rtag_count > 0) begin
        u_client.wait_read(rtag_ring[rtag_head], resp, abandoned);
        rtag_head = (rtag_head + 1) % 256;
        rtag_count--;
      end else begin
        @(posedge clk);
      end
    end
  end

  task automatic start_write(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                             input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                             output int wnum);
    int tag;
    while (wtag_count >= 200) @(posedge clk);
    wnum = wr_issued;
    if (wnum >= MaxOps) fail("testbench: too many writes");
    wr_issued++;
    u_client.write_burst(id, addr, len, size, burst, tag);
    wtag_ring[(wtag_head+wtag_count)%256] = tag;
    wtag_count++;
  endtask

  // W beats first to last of wbuf, `gap` idle cycles before each.
  task automatic push_beats(input int first, input int last, input int len, input int gap);
    for (int i = first; i <= last; i++) begin
      if (gap > 0) repeat (gap) @(posedge clk);
      u_client.write_beat(wbuf_data[i], wbuf_strb[i], i == len);
    end
  endtask

  task automatic issue_write(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                             input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                             input int gap, output int wnum);
    start_write(id, addr, len, size, burst, wnum);
    push_beats(0, int'(len), int'(len), gap);
  endtask

  task automatic issue_read(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                            input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                            output int rnum);
    int tag;
    while (rd_lock || rtag_count >= 200) @(posedge clk);
    rd_lock = 1'b1;
    rnum = rd_issued;
    if (rnum >= MaxOps) fail("testbench: too many reads");
    rd_issued++;
    u_client.read_burst(id, addr, len, size, burst, (rnum % 200) * 256, tag);
    rtag_ring[(rtag_head+rtag_count)%256] = tag;
    rtag_count++;
    rd_lock = 1'b0;
  endtask

  task automatic wait_write_done(input int wnum);
    while (!w_finished[wnum]) @(posedge clk);
  endtask

  task automatic wait_read_done(input int rnum);
    while (!r_finished[rnum]) @(posedge clk);
  endtask

  task automatic wait_read_accepted(input int rnum);
    while (mr_next <= rnum) @(posedge clk);
  endtask

  task automatic wait_write_accepted(input int wnum);
    while (mw_next <= wnum) @(posedge clk);
  endtask

  task automatic limit_open(input int writes, input int reads);
    while (wr_issued - mw_done_count >= writes || rd_issued - mr_done_count >= reads) @(posedge clk);
  endtask

  // Reads issued once a given write has its B.
  int ch_wnum[0:1023];
  logic [SLV_ID_W-1:0] ch_id[0:1023];
  logic [ADDR_W-1:0] ch_addr[0:1023];
  logic [7:0] ch_len[0:1023];
  logic [2:0] ch_size[0:1023];
  logic [1:0] ch_burst[0:1023];
  bit ch_live[0:1023];
  int ch_count = 0;
  int ch_pending = 0;

  function automatic void read_after_b(input int wnum, input logic [SLV_ID_W-1:0] id,
                                       input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
    int i;
    i = ch_count % 1024;
    if (ch_live[i]) fail("testbench: too many chained reads");
    ch_wnum[i] = wnum;
    ch_id[i] = id;
    ch_addr[i] = addr;
    ch_len[i] = len;
    ch_size[i] = size;
    ch_burst[i] = burst;
    ch_live[i] = 1'b1;
    ch_count++;
    ch_pending++;
  endfunction

  initial begin : chained_reads
    int rnum;
    for (int i = 0; i < 1024; i++) ch_live[i] = 1'b0;
    forever begin
      @(posedge clk);
      if (ch_pending == 0) continue;
      for (int i = 0; i < 1024; i++) begin
        if (ch_live[i] && w_finished[ch_wnum[i]]) begin
          ch_live[i] = 1'b0;
          issue_read(ch_id[i], ch_addr[i], ch_len[i], ch_size[i], ch_burst[i], rnum);
          ch_pending--;
        end
      end
    end
  end

  task automatic wait_all();
    while (ch_pending != 0 || mw_done_count != wr_issued || mr_done_count != rd_issued || pw_count != 0 ||
           u_tex_client.reads_open != 0 || u_tex_client.writes_open != 0) begin
      @(posedge clk);
    end
  endtask

  // A reset abandons every open request. Writes that had their B may be lost, so every unit is marked, and
  // an SB whose poisoned header may be in memory stays an error until a good header lands.
  function automatic void monitor_reset();
    for (int r = 0; r < Slots; r++) begin
      if (mr_open[r]) begin
        mr_open[r] = 1'b0;
        r_finished[mr_num[r]%MaxOps] = 1'b1;
      end
      if (mw_num[r] >= 0) w_finished[mw_num[r]%MaxOps] = 1'b1;
    end
    for (int i = 0; i < 16; i++) begin
      mw_fifo_count[i] = 0;
      mr_fifo_count[i] = 0;
    end
    mr_done_count = mr_next;
    mw_done_count = mw_next;
    mw_wcur = mw_next;
    pw_count = 0;
    wr_issued = mw_next;
    rd_issued = mr_next;
    for (int u = 0; u < NumUnits; u++) begin
      sb_wild(u, unit_tail[u]);
      if (unit_poison[u]) set_bad(u);
      err_read_unit[u] = 1'b0;
    end
    master_monitor_reset();
    mst_rd_err_seen = 1'b0;
    mst_wr_err_seen = 1'b0;
    err_read_seen = 1'b0;
    bad_since_clear = 1'b0;
    for (int u = 0; u < NumUnits; u++) if (unit_bad[u]) bad_since_clear = 1'b1;
  endfunction

  // RREADY STRETCHES
  bit stretch_on = 1'b0;
  int stretch_low = 500;
  int stretch_high = 150;

  initial begin : rready_stretches
    forever begin
      if (stretch_on) begin
        u_client.rready_low = 100;
        repeat (stretch_low) @(posedge clk);
        u_client.rready_low = rready_base;
        repeat (stretch_high) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  end

  // REGISTER ACCESS
  `include "dv/tb/skf_tb_regs.svh"

  task automatic wait_idle();
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    status = '0;
    while (status[0] == 1'b0) begin
      if (cycle > start + WatchdogCycles) fail("STATUS.IDLE not set with no traffic open");
      reg_read(RegStatus, status);
    end
  endtask

  // Buffer set 0 and 1 belong to the banks of surface 0, set 2 to surface 1 and set 3 to surface 2.
  function automatic logic [ADDR_W-1:0] set_hdr(input int set);
    return BufBase + ADDR_W'(set) * 40'h10_0000;
  endfunction

  function automatic logic [ADDR_W-1:0] set_body(input int set);
    return set_hdr(set) + 40'h1_0000;
  endfunction

  function automatic logic [ADDR_W-1:0] set_sig(input int set);
    return set_hdr(set) + 40'h2_0000;
  endfunction

  task automatic program_surface(input int s, input int set);
    logic [2:0] format;
    logic [ADDR_W-1:0] base;
    int pages;
    format = s == 0 ? 3'(FMT_RGBA8) : s == 1 ? 3'(FMT_R8) : 3'(video_fmt);
    base = s == 0 ? Surf0Base : s == 1 ? Surf1Base : Surf2Base;
    pages = s == 0 ? Surf0Pages : s == 1 ? Surf1Pages : vid_pages;
    if (s == 2) reg_write(RegSurf + 12'(32 * s) + 12'h1C, 32'(vid_plane[vid_issue_range()]));
    reg_write(RegSurf + 12'(32 * s) + 12'h00, {25'b0, set_compact[set], set_tile_next[set], 1'b1, format, 1'b1});
    reg_write(RegSurf + 12'(32 * s) + 12'h04, 32'(base >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h08, 32'(pages));
    reg_write(RegSurf + 12'(32 * s) + 12'h0C, 32'(set_hdr(set) >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h10, 32'(set_body(set) >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h14, 32'(set_sig(set) >> PAGE_SHIFT));
  endtask

  // The memory model tracks header-last per SB of the active buffers.
  function automatic void dram_surfaces();
    u_dram.set_surface(0, !set_compact[s0_bank], 3'(FMT_RGBA8), Surf0Pages, set_hdr(s0_bank), set_body(s0_bank),
                       set_sig(s0_bank), 0, set_tile[s0_bank]);
    u_dram.set_surface(1, !set_compact[2], 3'(FMT_R8), Surf1Pages, set_hdr(2), set_body(2), set_sig(2), 0, set_tile[2]);
    if (video_on) begin
      u_dram.set_surface(2, !set_compact[3], 3'(video_fmt), vid_pages, set_hdr(3), set_body(3), set_sig(3),
                         vid_plane[vid_range], set_tile[3]);
    end
  endfunction

  // FRAME that moves surface 0 to buffer set `bank`. Requests accepted after the APB access use the new bank.
  task automatic frame_to_bank(input int bank, input bit wait_done);
    program_surface(0, bank);
    reg_write(RegCtrl, 32'h1);
    s0_bank_next = bank;
    s0_switch_cycle = longint'(cycle);
    if (wait_done) frame_done_bank();
  endtask

  task automatic frame_done_bank();
    wait_frame_done();
    s0_bank = s0_bank_next;
    s0_switch_cycle = -1;
    dram_surfaces();
  endtask

  task automatic frame_quiet();
    reg_write(RegCtrl, 32'h1);
    wait_frame_done();
  endtask

  // RANDOM BURSTS
  skf_tb_burst_t rb;

  // IMAGES
  bit [DATA_W-1:0] sb_img[0:UnitBeatsMax-1];

  // kind 0 noise, 1 solid, 2 smooth ramp, 3 ramp with noise in the low bit
  // A YUV420_10 ramp keeps bits 5:0 of every word clear, so its tiles can be coded.
  function automatic void make_image(input int u, input int kind);
    int pix;
    int beats;
    bit ten_bit;
    bit [7:0] start[0:7];
    bit [7:0] step[0:7];
    bit [7:0] value;
    pix = u < UnitS1 ? 4 : 1;
    if (u >= UnitVid) pix = unit_beats(u) * BEAT_BYTES / 256;
    ten_bit = u >= UnitVid && video_fmt == FMT_YUV420_10;
    beats = unit_beats(u);
    for (int c = 0; c < 8; c++) begin
      start[c] = 8'($urandom());
      step[c]  = 8'($urandom_range(3, 0));
    end
    for (int b = 0; b < beats; b++) begin
      for (int l = 0; l < BEAT_BYTES; l++) begin
        case (kind)
          0: value = 8'($urandom());
          1: value = start[l%pix];
          2: value = start[l%pix] + step[l%pix] * 8'((b * BEAT_BYTES + l) / pix);
          default: value = (start[l%pix] + step[l%pix] * 8'((b * BEAT_BYTES + l) / pix)) ^ 8'($urandom_range(1, 0));
        endcase
        if (ten_bit && kind == 2 && l % 2 == 0) value &= 8'hC0;
        sb_img[b][8*l+:8] = value;
      end
    end
  endfunction

  // Newest image of unit u, every logged beat included.
  function automatic void latest_image(input int u);
    sb_image(u, unit_tail[u]);
    for (int b = 0; b < unit_beats(u); b++) sb_img[b] = img[b];
  endfunction

  task automatic write_image(input int u, input logic [SLV_ID_W-1:0] id, input int gap, output int wnum);
    for (int b = 0; b < unit_beats(u); b++) begin
      wbuf_data[b] = sb_img[b];
      wbuf_strb[b] = '1;
    end
    issue_write(id, unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR, gap, wnum);
  endtask

  task automatic read_unit(input int u, input logic [SLV_ID_W-1:0] id, output int rnum);
    issue_read(id, unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR, rnum);
  endtask

  // Random partial write inside [lo, hi): random burst, random strobes (also outside the transfer).
  task automatic partial_write(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] lo,
                               input logic [ADDR_W-1:0] hi, input int max_beats, output int wnum);
    rb = pick_burst(lo, hi, $urandom_range(3, 0), max_beats);
    for (int b = 0; b <= int'(rb.len); b++) begin
      wbuf_data[b] = noise();
      wbuf_strb[b] = $urandom_range(9, 0) == 0 ? '0 : STRB_W'($urandom()) | STRB_W'($urandom());
    end
    issue_write(id, rb.addr, rb.len, rb.size, rb.burst, 0, wnum);
  endtask

  // Every surface SB written once with a random kind of image.
  task automatic prefill_steps();
    int wnum;
    current_op = "prefill";
    for (int u = 0; u < UnitVid + video_units(); u++) begin
      if (u / Surf0Sbs == 1 - s0_bank && u < UnitS1) continue;
      if (unit_pt(u)) continue;
      make_image(u, $urandom_range(3, 0));
      write_image(u, SLV_ID_W'(u), 0, wnum);
    end
    wait_all();
  endtask

  // FINAL CHECK
  // FRAME closes every open buffer; then every unit of the active banks is read back and no error is pending.
  task automatic final_check();
    int rnum;
    logic [31:0] status;
    current_op = "final read-back";
    stretch_on = 1'b0;
    u_client.rready_low = rready_base;
    wait_all();
    frame_quiet();
    wait_idle();
    for (int k = 0; k < Surf0Sbs / 4; k++) begin
      issue_read(SLV_ID_W'(k), unit_addr(s0_bank * Surf0Sbs + 4 * k), 8'd127, 3'd5, BURST_INCR, rnum);
    end
    for (int k = 0; k < Surf1Sbs / 8; k++) begin
      issue_read(SLV_ID_W'(4 + k), unit_addr(UnitS1 + 8 * k), 8'd63, 3'd5, BURST_INCR, rnum);
    end
    issue_read(4'd9, PtBase, 8'(PtUnits - 1), 3'd5, BURST_INCR, rnum);
    if (video_on) begin
      for (int page = 0; page < vid_pages; page++) begin
        issue_read(SLV_ID_W'(10 + page), Surf2Base + (ADDR_W'(page) << PAGE_SHIFT), 8'd127, 3'd5, BURST_INCR, rnum);
      end
    end
    wait_all();
    reg_read(RegIrqStatus, status);
    if ((status & IrqErrors & tex_irq_mask()) != 0) fail($sformatf("IRQ_STATUS %h has error causes set", status));
    tex_irq_check(status);
    tex_write_probe_steps();
    $display("scoreboard: %0d read pieces, %0d with a choice (%0d old, %0d between, %0d new)", stat_pieces,
             stat_open, stat_old, stat_mid, stat_new);
    $display("traffic: %0d writes, %0d reads, %0d W beats, %0d cycles", mw_next, mr_next, w_handshakes, cycle);
  endtask

  // TEST: READ DURING WRITE
  // A slow full write of X, and a read of X accepted while X fills, at several fill points. Then a solid
  // write of X behind a read of X whose header fetch is slow.
  task automatic test_read_during_write();
    int u;
    int fill;
    int wnum;
    int rnum;
    int rnum_wrap;
    int beats;
    longint unsigned taken;
    mon_verbose = 1'b1;

    for (int i = 0; i < 10; i++) begin
      u = i < 6 ? 2 + (i % 5) : UnitS1 + 3 + (i % 3);
      beats = unit_beats(u);
      case (i)
        0: fill = 0;
        1: fill = 1;
        2: fill = 8;
        3: fill = 20;
        4: fill = 31;
        5: fill = 16;
        6: fill = 0;
        7: fill = 3;
        8: fill = 7;
        default: fill = 4;
      endcase
      current_op = $sformatf("read of %s at fill point %0d", unit_name(u), fill);
      make_image(u, 2);
      write_image(u, 4'd1, 0, wnum);
      wait_write_done(wnum);
      wait_idle();

      make_image(u, i % 2 == 0 ? 0 : 3);
      for (int b = 0; b < beats; b++) begin
        wbuf_data[b] = sb_img[b];
        wbuf_strb[b] = '1;
      end
      taken = w_handshakes;
      start_write(4'd1, unit_addr(u), 8'(beats - 1), 3'd5, BURST_INCR, wnum);
      wait_write_accepted(wnum);
      push_beats(0, fill - 1, beats - 1, 0);
      while (w_handshakes < taken + longint'(fill)) @(posedge clk);
      read_unit(u, 4'd2, rnum);
      issue_read(4'd3, unit_addr(u) + ADDR_W'(BEAT_BYTES * (beats / 2)), 8'd3, 3'd4, BURST_WRAP, rnum_wrap);
      wait_read_accepted(rnum_wrap);
      if (w_finished[wnum]) fail("testbench: write finished before the read was accepted");
      push_beats(fill, beats - 1, beats - 1, 12);
      wait_write_done(wnum);
      wait_read_done(rnum);
      wait_read_done(rnum_wrap);
      read_unit(u, 4'd2, rnum);
      wait_read_done(rnum);
      $display("cycle %0d: %s done", cycle, current_op);
    end

    // SR1: the header read of the older read returns late, after the solid write has retired
    current_op = "solid write behind a slow header read";
    u_dram.latency = 10;
    u_dram.jitter  = 300;
    for (int i = 0; i < 8; i++) begin
      u = 8 + i;
      make_image(u, 3);
      write_image(u, 4'd4, 0, wnum);
      wait_write_done(wnum);
      wait_idle();
      if (i % 2 == 1) begin
        read_unit(u, 4'd5, rnum);
        wait_read_done(rnum);
      end
      read_unit(u, 4'd5, rnum);
      wait_read_accepted(rnum);
      make_image(u, 1);
      write_image(u, 4'd6, 0, wnum);
      wait_write_done(wnum);
      read_unit(u, 4'd7, rnum);
      wait_all();
      wait_idle();
      read_unit(u, 4'd8, rnum);
      wait_all();
    end
    u_dram.latency = 60;
    u_dram.jitter  = 0;
    mon_verbose = 1'b0;
  endtask

  // TEST: PARTIAL MERGE WITH EVERY BUFFER BUSY
  task automatic open_partials(input int first);
    int wnum;
    int u;
    for (int k = 0; k < 4; k++) begin
      u = first + k;
      partial_write(SLV_ID_W'(8 + k), unit_addr(u), unit_addr(u) + 40'd1024, 6, wnum);
      wait_write_done(wnum);
    end
  endtask

  task automatic test_partial_merge_busy();
    int x;
    int wnum;
    int rnum;
    prefill();
    for (int round = 0; round < 8; round++) begin
      x = round % 4;
      current_op = $sformatf("partial merge round %0d on %s", round, unit_name(x));
      make_image(x, round % 4 == 0 ? 1 : round % 4 == 1 ? 2 : round % 4 == 2 ? 0 : 3);
      write_image(x, 4'd0, 0, wnum);
      wait_write_done(wnum);
      frame_quiet();
      wait_idle();

      // four partial SBs hold every assembly buffer
      open_partials(round % 2 == 0 ? 8 : 12);
      u_client.rready_low = 100;

      read_unit(x, 4'd1, rnum);
      wait_read_accepted(rnum);
      partial_write(4'd2, unit_addr(x), unit_addr(x) + 40'd1024, 32, wnum);
      read_after_b(wnum, 4'd3, unit_addr(x), 8'd31, 3'd5, BURST_INCR);
      partial_write(4'd2, unit_addr(x), unit_addr(x) + 40'd1024, 8, wnum);
      read_after_b(wnum, 4'd4, unit_addr(x), 8'd31, 3'd5, BURST_INCR);
      wait_write_done(wnum);

      // pressure from a fifth SB and the four again
      partial_write(4'd5, unit_addr(4 + round % 4), unit_addr(4 + round % 4) + 40'd1024, 8, wnum);
      open_partials(round % 2 == 0 ? 12 : 8);
      repeat (400) @(posedge clk);
      u_client.rready_low = rready_base;
      wait_all();
      read_unit(x, 4'd6, rnum);
      wait_all();
      $display("cycle %0d: %s done", cycle, current_op);
    end
  endtask

  // TEST: SLOT PRESSURE
  int picked[0:63];

  task automatic pick_units(input int count);
    int u;
    bit used[0:UnitPt-1];
    for (int i = 0; i < UnitPt; i++) used[i] = 1'b0;
    for (int i = 0; i < count; i++) begin
      do begin
        u = $urandom_range(UnitPt - 1, 0);
      end while (used[u] || (u < UnitS1 && u / Surf0Sbs != s0_bank));
      used[u] = 1'b1;
      picked[i] = u;
    end
  endtask

  task automatic short_read(input int u, input logic [SLV_ID_W-1:0] id, output int rnum);
    logic [ADDR_W-1:0] addr;
    addr = unit_addr(u) + ADDR_W'(BEAT_BYTES * $urandom_range(unit_beats(u) - 2, 0));
    issue_read(id, addr, 8'($urandom_range(1, 0)), 3'($urandom_range(5, 0)), BURST_INCR, rnum);
  endtask

  task automatic test_slot_pressure();
    int u;
    int wnum;
    int rnum;
    int id;
    prefill();
    stretch_on = 1'b1;
    id = 0;
    for (int round = 0; round < 10; round++) begin
      current_op = $sformatf("slot pressure round %0d", round);
      pick_units(14);
      for (int k = 0; k < 14; k++) begin
        if (k % 4 == 3) short_read(picked[k], SLV_ID_W'(id), rnum);
        else read_unit(picked[k], SLV_ID_W'(id), rnum);
        id++;
      end

      // DR1: one write of X behind the read of X, and a read after its B
      for (int k = 0; k < 5; k++) begin
        u = picked[k];
        make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'(id), 0, wnum);
        read_after_b(wnum, SLV_ID_W'(id + 1), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
        id += 2;
      end

      // DR2: two writes of X in flight, a read after each B
      for (int k = 5; k < 8; k++) begin
        u = picked[k];
        make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'(id), 0, wnum);
        read_after_b(wnum, SLV_ID_W'(id + 1), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
        if (k == 7) begin
          partial_write(SLV_ID_W'(id + 2), unit_addr(u), unit_addr(u) + ADDR_W'(32 * unit_beats(u)), 8, wnum);
        end else begin
          make_image(u, $urandom_range(3, 0));
          write_image(u, SLV_ID_W'(id + 2), 0, wnum);
        end
        read_after_b(wnum, SLV_ID_W'(id + 3), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
        id += 4;
      end

      // more readers of the same SBs and short reads
      for (int k = 0; k < 14; k++) begin
        short_read(picked[k], SLV_ID_W'(id), rnum);
        id++;
      end
      limit_open(16, 24);
    end
    stretch_on = 1'b0;
    wait_all();
  endtask

  // TEST: MULTI-SB BURSTS ON SEVERAL IDS
  task automatic test_mixed_id_bursts();
    int rnum;
    int wnum;
    int u;
    int kind;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    prefill();

    // DR4: one ID holds every slot, others start multi-SB bursts
    for (int round = 0; round < 3; round++) begin
      current_op = $sformatf("slots held by one ID, round %0d", round);
      u_client.rready_low = 100;
      for (int k = 0; k < 8; k++) read_unit(s0_bank * Surf0Sbs + (k + round) % Surf0Sbs, 4'd0, rnum);
      issue_read(4'd1, unit_addr(s0_bank * Surf0Sbs + 8), 8'd63, 3'd5, BURST_INCR, rnum);
      issue_read(4'd2, unit_addr(s0_bank * Surf0Sbs + 12), 8'd127, 3'd5, BURST_INCR, rnum);
      issue_read(4'd3, unit_addr(UnitS1 + 8 * round), 8'd63, 3'd5, BURST_INCR, rnum);
      issue_read(4'd4, unit_addr(UnitS1 + 25) + 40'h60, 8'd15, 3'd5, BURST_WRAP, rnum);
      issue_read(4'd0, unit_addr(s0_bank * Surf0Sbs + 2), 8'd95, 3'd5, BURST_INCR, rnum);
      repeat (300) @(posedge clk);
      u_client.rready_low = rready_base;
      wait_all();
    end

    // random multi-SB bursts under RREADY stretches, with writes of the same SBs between them
    stretch_on = 1'b1;
    for (int i = 0; i < 120; i++) begin
      current_op = $sformatf("multi-SB burst %0d", i);
      kind = $urandom_range(3, 0);
      if (kind < 2) begin
        lo = Surf0Base;
        hi = Surf0Base + ADDR_W'(Surf0Sbs * 1024);
      end else begin
        lo = Surf1Base;
        hi = Surf1Base + ADDR_W'(Surf1Sbs * 256);
      end
      rb = pick_burst(lo, hi, kind == 3 ? 3 : 0, 128);
      if (rb.burst == BURST_INCR && rb.len < 32) rb.len = 8'(int'(rb.len) + 32);
      if (rb.burst == BURST_INCR && (int'(rb.addr[11:0]) + 32 * (int'(rb.len) + 1) > 4096 ||
                                     rb.addr + 32 * (ADDR_W'(rb.len) + 1) > hi)) begin
        rb.len = 8'((4096 - int'(rb.addr[11:0])) / 32 - 1);
        if (rb.addr + 32 * (ADDR_W'(rb.len) + 1) > hi) rb.len = 8'((hi - rb.addr) / 32 - 1);
      end
      issue_read(SLV_ID_W'($urandom_range(5, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
      if (i % 6 == 5) begin
        u = $urandom_range(UnitPt - 1, 0);
        if (u < UnitS1) u = s0_bank * Surf0Sbs + u % Surf0Sbs;
        make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'($urandom_range(15, 6)), 0, wnum);
      end
      limit_open(8, 20);
    end
    stretch_on = 1'b0;
    wait_all();
  endtask

  // TEST: FRAME AND INVALIDATE IN MID-TRAFFIC
  task automatic queue_reads_steps(input int count, output int last);
    int u;
    for (int i = 0; i < count; i++) begin
      u = s0_bank * Surf0Sbs + $urandom_range(Surf0Sbs - 1, 0);
      if (i % 3 == 2) issue_read(SLV_ID_W'(i), unit_addr(u & ~3), 8'd127, 3'd5, BURST_INCR, last);
      else read_unit(u, SLV_ID_W'(i), last);
    end
  endtask

  task automatic surface1_traffic_steps(input int count);
    int wnum;
    int rnum;
    int u;
    for (int i = 0; i < count; i++) begin
      u = UnitS1 + $urandom_range(Surf1Sbs - 1, 0);
      if (i % 2 == 0) begin
        partial_write(SLV_ID_W'(i), unit_addr(u), unit_addr(u) + 40'd256, 8, wnum);
      end else begin
        make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'(i), 0, wnum);
      end
      read_unit(u, SLV_ID_W'(15 - i), rnum);
    end
  endtask

  bit [DATA_W-1:0] saved_img[0:Surf0Sbs*32-1];

  task automatic test_frame_mid_traffic();
    int last;
    int wnum;
    int rnum;
    logic [31:0] epoch_before;
    logic [31:0] epoch_after;

    // bank 0 holds image A, bank 1 image B
    current_op = "write image A into bank 0";
    prefill();
    current_op = "write image B into bank 1";
    frame_to_bank(1, 1'b1);
    prefill();
    frame_to_bank(0, 1'b1);

    for (int round = 0; round < 4; round++) begin
      current_op = $sformatf("FRAME to bank %0d with reads queued, round %0d", 1 - s0_bank, round);
      u_client.rready_low = 100;
      queue_reads(24, last);
      surface1_traffic(4);
      // the piece queue fills while RREADY is low, so some reads are taken only after the drain
      for (int t = 0; t < 300 && mr_next <= last; t++) @(posedge clk);
      reg_read(RegSurf + 12'h18, epoch_before);
      frame_to_bank(1 - s0_bank, 1'b0);

      // these wait for the drain and see the new bank
      queue_reads(6, last);
      if (round % 2 == 1) begin
        make_image(s0_bank_next * Surf0Sbs + round, $urandom_range(3, 0));
        write_image(s0_bank_next * Surf0Sbs + round, 4'd7, 0, wnum);
        read_after_b(wnum, 4'd8, unit_addr(round), 8'd31, 3'd5, BURST_INCR);
      end
      repeat (800) @(posedge clk);
      u_client.rready_low = rready_base;
      frame_done_bank();
      reg_read(RegSurf + 12'h18, epoch_after);
      if (epoch_after[7:0] != epoch_before[7:0] + 8'd1) begin
        fail($sformatf("SURF_EPOCH(0) went from %0d to %0d over one FRAME", epoch_before[7:0], epoch_after[7:0]));
      end
      wait_all();
      $display("cycle %0d: %s done", cycle, current_op);
    end

    // INVALIDATE of both surfaces with reads and writes of both in flight
    for (int round = 0; round < 2; round++) begin
      current_op = $sformatf("INVALIDATE in mid-traffic, round %0d", round);
      u_client.rready_low = 100;
      queue_reads(12, last);
      surface1_traffic(6);
      partial_write(4'd3, unit_addr(s0_bank * Surf0Sbs + 5), unit_addr(s0_bank * Surf0Sbs + 5) + 40'd1024, 8,
                    wnum);
      reg_write(RegInvalMask, 32'h3);
      reg_write(RegCtrl, 32'h2);
      queue_reads(4, last);
      surface1_traffic(2);
      repeat (600) @(posedge clk);
      u_client.rready_low = rready_base;
      wait_frame_done();
      wait_all();
    end

    // Surface 0 cleared by zeroing its header buffer through pass-through while surface 1 reads are stalled
    current_op = "clear surface 0 through pass-through, INVALIDATE";
    wait_all();
    for (int k = 0; k < Surf0Sbs; k++) read_unit(s0_bank * Surf0Sbs + k, SLV_ID_W'(k), rnum);
    wait_all();
    u_client.rready_low = 100;
    for (int k = 0; k < 8; k++) read_unit(UnitS1 + 3 * k, SLV_ID_W'(k), rnum);
    for (int b = 0; b < Surf0Sbs; b++) begin
      wbuf_data[b] = '0;
      wbuf_strb[b] = '1;
    end
    // the fill is not a commit, so the memory model stops tracking header-last on surface 0 for it
    u_dram.set_surface(0, 1'b0, 3'(FMT_RGBA8), Surf0Pages, set_hdr(s0_bank), set_body(s0_bank), set_sig(s0_bank));
    issue_write(4'd12, set_hdr(s0_bank), 8'(Surf0Sbs - 1), 3'd5, BURST_INCR, 0, wnum);
    wait_write_done(wnum);
    dram_surfaces();
    for (int k = 0; k < Surf0Sbs; k++) begin
      latest_image(s0_bank * Surf0Sbs + k);
      for (int b = 0; b < 32; b++) saved_img[k*32+b] = sb_img[b];
      sb_clear(s0_bank * Surf0Sbs + k);
    end
    reg_write(RegInvalMask, 32'h1);
    reg_write(RegCtrl, 32'h2);
    repeat (300) @(posedge clk);
    u_client.rready_low = rready_base;
    wait_frame_done();
    wait_all();
    for (int k = 0; k < Surf0Sbs; k++) read_unit(s0_bank * Surf0Sbs + k, SLV_ID_W'(k), rnum);
    wait_all();

    // the old image written again must reach memory, not be eliminated against stale signatures
    current_op = "rewrite surface 0 after the clear";
    for (int k = 0; k < Surf0Sbs; k++) begin
      for (int b = 0; b < 32; b++) sb_img[b] = saved_img[k*32+b];
      write_image(s0_bank * Surf0Sbs + k, SLV_ID_W'(k), 0, wnum);
    end
    wait_all();
    frame_quiet();
    wait_idle();
    for (int k = 0; k < Surf0Sbs; k++) read_unit(s0_bank * Surf0Sbs + k, SLV_ID_W'(k), rnum);
    wait_all();
  endtask

  // TEST: RANDOM TRAFFIC
  task automatic test_random_traffic();
    int ops;
    int choice;
    int wnum;
    int rnum;
    int u;
    int chunk;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;
    stretch_low = 300;
    stretch_high = 1500;
    stretch_on = 1'b1;
    for (int i = 0; i < ops; i++) begin
      current_op = $sformatf("random operation %0d", i);
      choice = $urandom_range(99, 0);
      if ($urandom_range(1, 0) == 0) begin
        lo = Surf0Base;
        hi = Surf0Base + ADDR_W'(Surf0Sbs * 1024);
      end else begin
        lo = Surf1Base;
        hi = Surf1Base + ADDR_W'(Surf1Sbs * 256);
      end
      if (choice < 22) begin
        // one full SB, sometimes with the image it already holds
        u = $urandom_range(UnitPt - 1, 0);
        if (u < UnitS1) u = s0_bank * Surf0Sbs + u % Surf0Sbs;
        if ($urandom_range(4, 0) == 0) latest_image(u);
        else make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'($urandom_range(15, 0)), 0, wnum);
      end else if (choice < 30) begin
        // full-strobe bursts across SBs
        rb = pick_burst(lo, hi, 0, 128);
        for (int b = 0; b <= int'(rb.len); b++) begin
          wbuf_data[b] = $urandom_range(1, 0) == 0 ? noise() : {8{32'($urandom_range(3, 0)) * 32'h0101_0101}};
          wbuf_strb[b] = '1;
        end
        issue_write(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, 0, wnum);
      end else if (choice < 48) begin
        partial_write(SLV_ID_W'($urandom_range(15, 0)), lo, hi, 40, wnum);
      end else if (choice < 54) begin
        // pass-through chunk c of 128 bytes is written only by ID c, because writes of different IDs to one
        // address have no order on the master
        chunk = $urandom_range(15, 0);
        rb = pick_burst(PtBase + ADDR_W'(128 * chunk), PtBase + ADDR_W'(128 * chunk + 128), $urandom_range(3, 0), 4);
        for (int b = 0; b <= int'(rb.len); b++) begin
          wbuf_data[b] = noise();
          wbuf_strb[b] = lane_mask(beat_addr(rb.addr, rb.len, rb.size, rb.burst, b), rb.size) & STRB_W'($urandom());
        end
        issue_write(SLV_ID_W'(chunk), rb.addr, rb.len, rb.size, rb.burst, 0, wnum);
      end else if (choice < 60) begin
        rb = pick_burst(PtBase, PtBase + ADDR_W'(PtUnits * 32), $urandom_range(3, 0), 40);
        issue_read(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
      end else if (choice < 99) begin
        rb = pick_burst(lo, hi, $urandom_range(3, 0), 48);
        issue_read(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
      end else if ($urandom_range(1, 0) == 0) begin
        reg_write(RegCtrl, 32'h1);
      end else begin
        reg_write(RegInvalMask, 32'($urandom_range(3, 1)));
        reg_write(RegCtrl, 32'h2);
      end
      limit_open(24, 24);
    end
    stretch_on = 1'b0;
    wait_all();
    reg_write(RegIrqStatus, IrqFrameDone);
  endtask

  // TEST: VIDEO TRAFFIC
  // Random traffic as in random_traffic, with a third of it on both planes of a video surface.
  task automatic video_backpressure();
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;
    stretch_low = 300;
    stretch_high = 1500;
    stretch_on = 1'b1;
  endtask

  task automatic video_operation();
    int choice;
    int wnum;
    int rnum;
    int u;
    int area;
    int range;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    range = vid_issue_range();
    choice = $urandom_range(99, 0);
    area = $urandom_range(5, 0);
    case (area)
      0: begin
        lo = Surf0Base;
        hi = Surf0Base + ADDR_W'(Surf0Sbs * 1024);
      end
      1: begin
        lo = Surf1Base;
        hi = Surf1Base + ADDR_W'(Surf1Sbs * 256);
      end
      2, 3: begin
        lo = Surf2Base;
        hi = video_split();
      end
      default: begin
        lo = video_split();
        hi = video_end();
      end
    endcase
    if (choice < 25) begin
      // one full SB, sometimes with the image it already holds
      if (area == 0) u = s0_bank * Surf0Sbs + $urandom_range(Surf0Sbs - 1, 0);
      else if (area == 1) u = UnitS1 + $urandom_range(Surf1Sbs - 1, 0);
      else if (area < 4) u = vid_first(range) + $urandom_range(vid_y_sbs[range] - 1, 0);
      else u = vid_first(range) + $urandom_range(vid_count[range] - 1, vid_y_sbs[range]);
      if ($urandom_range(4, 0) == 0) latest_image(u);
      else make_image(u, $urandom_range(3, 0));
      write_image(u, SLV_ID_W'($urandom_range(15, 0)), 0, wnum);
    end else if (choice < 33) begin
      // full-strobe bursts across SBs, inside one plane
      rb = pick_burst(lo, hi, 0, 128);
      for (int b = 0; b <= int'(rb.len); b++) begin
        wbuf_data[b] = $urandom_range(1, 0) == 0 ? noise() : {8{32'($urandom_range(3, 0)) * 32'h0101_0101}};
        wbuf_strb[b] = '1;
      end
      issue_write(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, 0, wnum);
    end else if (choice < 50) begin
      partial_write(SLV_ID_W'($urandom_range(15, 0)), lo, hi, 40, wnum);
    end else if (choice < 56) begin
      rb = pick_burst(PtBase, PtBase + ADDR_W'(PtUnits * 32), $urandom_range(3, 0), 40);
      issue_read(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
    end else if (choice < 99) begin
      rb = pick_burst(lo, hi, $urandom_range(3, 0), 48);
      issue_read(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
    end else if ($urandom_range(1, 0) == 0) begin
      reg_write(RegCtrl, 32'h1);
    end else begin
      reg_write(RegInvalMask, 32'($urandom_range(7, 1)));
      reg_write(RegCtrl, 32'h2);
    end
  endtask

  // FRAME and INVALIDATE keep the video descriptor, so the planes stay where they are.
  task automatic test_video_traffic();
    int ops;
    prefill();
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    video_backpressure();
    for (int i = 0; i < ops; i++) begin
      current_op = $sformatf("video operation %0d", i);
      video_operation();
      limit_open(24, 24);
    end
    stretch_on = 1'b0;
    wait_all();
    reg_write(RegIrqStatus, IrqFrameDone);
  endtask

  // TEST: PLANE MOVES UNDER VIDEO TRAFFIC
  // The video surface has three pages, and SURF_PLANE(2) toggles between 1 and 2 at random FRAMEs. A move
  // gives up the image on the body buffer, so every SB of the new range is unknown, and may read as a faulty
  // header, until a write of it has its B. Requests accepted before the FRAME keep the old range.
  localparam int MoveEvery = 150;  // video operations per plane move, on average
  localparam logic [11:0] RegSurf2Epoch = RegSurf + 12'h58;
  localparam logic [11:0] RegSurf2Plane = RegSurf + 12'h5C;
  localparam logic [31:0] IrqHeaderErrors = 32'h3;  // RD_HDR_ERR, MERGE_HDR_ERR

  bit vid_move_pending = 1'b0;
  logic [7:0] vid_epoch_expected;
  int plane_moves = 0;

  // FRAME_DONE is set as HOLD drops and irq_o follows a cycle later, before a request accepted after the drain
  // can reach the master port. The master monitor and the memory model take the new plane there.
  always @(posedge clk) begin
    if (rst_n && vid_move_pending && irq) begin
      vid_range = vid_range_next;
      vid_switch_cycle = -1;
      vid_move_pending = 1'b0;
      dram_surfaces();
    end
  end

  task automatic finish_move();
    logic [31:0] epoch;
    if (plane_moves == 0) return;
    while (vid_move_pending) @(posedge clk);
    reg_read(RegSurf2Epoch, epoch);
    if (epoch[7:0] != vid_epoch_expected) begin
      fail($sformatf("SURF_EPOCH(2) is %0d after plane move %0d, %0d expected", epoch[7:0], plane_moves,
                     vid_epoch_expected));
    end
  endtask

  // Previous move done, no drain running and FRAME_DONE clear, so the next FRAME_DONE belongs to the move.
  task automatic prepare_move();
    logic [31:0] status;
    finish_move();
    status = 32'h2;
    while (status[1]) reg_read(RegStatus, status);
    reg_write(RegIrqStatus, IrqFrameDone);
    reg_read(RegSurf2Epoch, status);
    vid_epoch_expected = status[7:0] + 8'd1;
  endtask

  task automatic start_move();
    int u;
    vid_range_next = 1 - vid_range;
    reg_write(RegSurf2Plane, 32'(vid_plane[vid_range_next]));
    reg_write(RegCtrl, 32'h1);
    vid_switch_cycle = longint'(cycle);

    // give up the new range
    for (int j = 0; j < vid_count[vid_range_next]; j++) begin
      u = vid_first(vid_range_next) + j;
      sb_wild(u, unit_tail[u]);
      unit_lost[u] = 1'b1;
    end
    vid_move_pending = 1'b1;
    plane_moves++;
    $display("cycle %0d: plane move %0d to SURF_PLANE %0d", cycle, plane_moves, vid_plane[vid_range_next]);
  endtask

  // A half-SB burst is accepted before the FRAME, and the rest of its W beats come after it.
  task automatic move_under_burst();
    int u;
    int wnum;
    int half;
    int early;
    prepare_move();
    u = vid_first(vid_range) + $urandom_range(vid_count[vid_range] - 1, 0);
    make_image(u, $urandom_range(3, 0));
    half = unit_beats(u) / 2;
    for (int b = 0; b < half; b++) begin
      wbuf_data[b] = sb_img[b];
      wbuf_strb[b] = '1;
    end
    early = $urandom_range(half - 1, 0);
    current_op = $sformatf("plane move %0d with %0d of %0d W beats after the FRAME", plane_moves + 1, half - early,
                           half);
    start_write(SLV_ID_W'($urandom_range(15, 0)), unit_addr(u) + ADDR_W'($urandom_range(1, 0) * half * BEAT_BYTES),
                8'(half - 1), 3'd5, BURST_INCR, wnum);
    push_beats(0, early - 1, half - 1, 0);
    wait_write_accepted(wnum);
    start_move();
    push_beats(early, half - 1, half - 1, $urandom_range(20, 0));
  endtask

  // UV reads wait behind stalled pieces across the FRAME, and the SBs renumbered by the move are then written.
  task automatic move_under_reads();
    int u;
    int j;
    int last;
    int wnum;
    int rnum;
    int range;
    prepare_move();
    current_op = $sformatf("plane move %0d with UV reads queued", plane_moves + 1);
    u_client.rready_low = 100;
    for (int i = 0; i < 16; i++) begin
      j = $urandom_range(vid_count[vid_range] - vid_y_sbs[vid_range] - 1, 0);
      u = vid_first(vid_range) + vid_y_sbs[vid_range] + j;
      // two SBs from an even one, so the burst stays inside its 4 KB page
      if (i % 4 == 3) begin
        u -= j % 2;
        issue_read(SLV_ID_W'(i), unit_addr(u), 8'(2 * unit_beats(u) - 1), 3'd5, BURST_INCR, last);
      end else begin
        read_unit(u, SLV_ID_W'(i), last);
      end
    end
    for (int t = 0; t < 300 && mr_next <= last; t++) @(posedge clk);
    start_move();

    // header indices from the first plane split up name another SB under each setting
    range = vid_range_next;
    for (int k = 0; k < 6; k++) begin
      j = $urandom_range(vid_count[range] - 1, vid_y_sbs[0]);
      u = vid_first(range) + j;
      if (k % 3 == 2) begin
        partial_write(SLV_ID_W'(k), unit_addr(u), unit_addr(u) + ADDR_W'(unit_beats(u) * BEAT_BYTES), 8, wnum);
      end else begin
        make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'(k), 0, wnum);
      end
      read_after_b(wnum, SLV_ID_W'(15 - k), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
      read_unit(u, SLV_ID_W'(8 + k), rnum);
    end
    repeat (800) @(posedge clk);
    u_client.rready_low = rready_base;
  endtask

  task automatic test_video_plane_move();
    int ops;
    int wnum;
    logic [31:0] status;
    prefill();
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    reg_write(RegIrqEnable, IrqFrameDone);
    video_backpressure();
    for (int i = 0; i < ops; i++) begin
      current_op = $sformatf("video operation %0d", i);
      if ($urandom_range(MoveEvery - 1, 0) != 0) video_operation();
      else if ($urandom_range(1, 0) == 0) move_under_burst();
      else move_under_reads();
      limit_open(24, 24);
    end
    finish_move();
    stretch_on = 1'b0;
    wait_all();

    // every SB written again, after which no header error may remain
    current_op = "rewrite the video surface";
    for (int j = 0; j < vid_count[vid_range]; j++) begin
      make_image(vid_first(vid_range) + j, $urandom_range(3, 0));
      write_image(vid_first(vid_range) + j, SLV_ID_W'(j), 0, wnum);
    end
    wait_all();
    reg_read(RegIrqStatus, status);
    if ((status & IrqErrors & ~IrqHeaderErrors & tex_irq_mask()) != 0) begin
      fail($sformatf("IRQ_STATUS %h after the plane moves", status));
    end
    reg_write(RegIrqStatus, IrqHeaderErrors | IrqFrameDone);
    reg_write(RegIrqEnable, 32'h0);
    $display("plane moves: %0d, %0d read pieces with the faulty header response", plane_moves, stat_err_pieces);
  endtask

  // TEST: SECOND WAITER ON A HEADER MISS
  // Reads of eight other SBs hold every slot while RREADY is low. Two reads of X pass their hazard
  // check behind them, and a write of X then takes a buffer. The first read of X gets a stale slot
  // and opens an MSHR behind a slow header read, so the second read misses that slot and joins the
  // MSHR with a slot of its own.
  task automatic test_mshr_waiter();
    int u;
    int wnum;
    int rnum;
    prefill();
    for (int round = 0; round < 8; round++) begin
      current_op = $sformatf("mshr waiter round %0d", round);
      u = s0_bank * Surf0Sbs + round;

      // no cached header or slot for surface 0
      reg_write(RegInvalMask, 32'h1);
      reg_write(RegCtrl, 32'h2);
      wait_frame_done();

      u_dram.latency = 300;
      u_client.rready_low = 100;
      for (int k = 0; k < 8; k++) read_unit(UnitS1 + 8 * (round % 4) + k, SLV_ID_W'(3 + k), rnum);
      repeat (20) @(posedge clk);
      read_unit(u, 4'd0, rnum);
      read_unit(u, 4'd1, rnum);
      repeat (20) @(posedge clk);
      make_image(u, $urandom_range(3, 0));
      write_image(u, 4'd2, 0, wnum);
      repeat (60) @(posedge clk);
      u_client.rready_low = rready_base;
      wait_all();
      u_dram.latency = 60;
    end
  endtask

  // TEST: FAULT TRAFFIC
  // Random reads and full and partial writes on a few SBs while the memory fails old header reads (some twice
  // in a row) and commit writes, with FRAME, INVALIDATE and resets between them. IRQ_STATUS is checked at
  // each quiet point.
  localparam int FaultUnits = 10;
  int fault_unit[0:FaultUnits-1];

  function automatic logic [ADDR_W-1:0] header_addr(input int u);
    if (u < UnitS1) return set_hdr(u / Surf0Sbs) + ADDR_W'(32 * (u % Surf0Sbs));
    if (u >= UnitVid) return set_hdr(3) + ADDR_W'(32 * (u - vid_first(vid_range_of(u))));
    return set_hdr(2) + ADDR_W'(32 * (u - UnitS1));
  endfunction

  // TILE_ELIM(s) of the surfaces with tile_elim set, summed over resets, which clear the counters.
  localparam logic [11:0] RegTileElim = 12'h40C;
  longint unsigned tile_elim_total[0:2] = '{0, 0, 0};

  task automatic tile_count_save();
    logic [31:0] count;
    for (int s = 0; s < 3; s++) begin
      if (!set_tile[s == 0 ? s0_bank : s + 1] || (s == 2 && !video_on)) continue;
      reg_read(RegTileElim + 12'(16 * s), count);
      tile_elim_total[s] += count;
    end
  endtask

  task automatic block_reset_steps();
    tile_count_save();
    if (pool_on) pool_count_save();
    stat_resets++;
    current_op = $sformatf("reset %0d", stat_resets);
    while (rd_lock) @(posedge clk);
    for (int i = 0; i < 1024; i++) ch_live[i] = 1'b0;
    ch_pending = 0;
    stretch_on = 1'b0;
    u_client.gate = 1'b0;
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    monitor_reset();
    u_client.gate = 1'b1;
    u_client.rready_low = rready_base;
    @(negedge clk) rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (pool_on) pool_rebuild();
    program_surface(0, s0_bank);
    program_surface(1, 2);
    if (video_on) program_surface(2, 3);
    frame_quiet();
    stretch_on = 1'b1;
  endtask

  // All traffic done, then IRQ_STATUS against what the ports showed since the last clear.
  task automatic quiet_check_steps();
    logic [31:0] status;
    logic [31:0] log;
    int u;
    bit log_ok;
    wait_all();
    status = 32'h2;
    while (status[1]) reg_read(RegStatus, status);
    reg_write(RegIrqStatus, IrqFrameDone);
    frame_quiet();
    wait_idle();
    reg_read(RegIrqStatus, status);
    $display("cycle %0d: %s: IRQ_STATUS %h", cycle, current_op, status);
    if (pool_on) pool_quiet(status);
    tex_irq_check(status);
    if (status[3] != mst_rd_err_seen) fail($sformatf("MST_RD_ERR is %0d after master read errors %0d", status[3],
                                                   mst_rd_err_seen));
    if (status[2] != mst_wr_err_seen && !(status[2] && mst_wr_err_maybe)) begin
      fail($sformatf("MST_WR_ERR is %0d after master write errors %0d", status[2], mst_wr_err_seen));
    end
    if (status[0] != err_read_seen && !(hdr_err_on_fetch && !status[0])) fail($sformatf("RD_HDR_ERR is %0d after client reads with SLVERR %0d",
                                                   status[0], err_read_seen));
    for (u = 0; u < NumUnits; u++) if (unit_bad[u]) bad_since_clear = 1'b1;
    if (status[1] && !bad_since_clear) fail("MERGE_HDR_ERR raised with no poisoned header left in memory");
    if (status[0]) begin
      reg_read(RegErrLog, log);
      log_ok = 1'b0;
      if (log[31] && log[27:24] == 4'd0 && log[19:0] < Surf0Sbs) log_ok = err_read_unit[s0_bank * Surf0Sbs + log[19:0]];
      if (log[31] && log[27:24] == 4'd1 && log[19:0] < Surf1Sbs) log_ok = err_read_unit[UnitS1 + log[19:0]];
      if (log[31] && log[27:24] == 4'd2 && video_on && int'(log[19:0]) < video_units()) begin
        log_ok = err_read_unit[vid_first(vid_range) + int'(log[19:0])];
      end
      if (!log_ok) fail($sformatf("ERR_LOG %h names no SB that returned SLVERR", log));
    end
    reg_write(RegIrqStatus, IrqErrors);
    mst_rd_err_seen = 1'b0;
    mst_wr_err_seen = 1'b0;
    mst_wr_err_maybe = 1'b0;
    err_read_seen = 1'b0;

    // a poisoned header still in memory may meet a merge before a good header replaces it
    bad_since_clear = 1'b0;
    for (u = 0; u < NumUnits; u++) if (unit_bad[u]) bad_since_clear = 1'b1;
    for (u = 0; u < NumUnits; u++) err_read_unit[u] = 1'b0;
    tex_write_probe_steps();
    if (pool_on) pool_loss_reads();
  endtask

  // Partial write of unit u with at least one byte enabled.
  task automatic unit_partial_write(input int u, input logic [SLV_ID_W-1:0] id, output int wnum);
    logic [ADDR_W-1:0] addr;
    rb = pick_burst(unit_addr(u), unit_addr(u) + ADDR_W'(BEAT_BYTES * unit_beats(u)), $urandom_range(3, 0),
                    unit_beats(u) / 2);
    for (int b = 0; b <= int'(rb.len); b++) begin
      addr = beat_addr(rb.addr, rb.len, rb.size, rb.burst, b);
      wbuf_data[b] = noise();
      wbuf_strb[b] = STRB_W'($urandom()) & lane_mask(addr, rb.size);
    end
    addr = beat_addr(rb.addr, rb.len, rb.size, rb.burst, 0);
    if (wbuf_strb[0] == '0) wbuf_strb[0] = lane_mask(addr, rb.size);
    issue_write(id, rb.addr, rb.len, rb.size, rb.burst, 0, wnum);
  endtask

  // Old header read of X failing on both attempts, so the merge fills the holes with zeros. The zero fill
  // goes into the log ahead of the write, and the reads after each B must be exact.
  task automatic zero_fill_round_steps(input int round);
    int x;
    int wnum;
    int rnum;
    int pos;
    x = fault_unit[$urandom_range(FaultUnits - 1, 0)];
    current_op = $sformatf("zero fill round %0d on %s", round, unit_name(x));
    for (int b = 0; b < unit_beats(x); b++) begin
      pos = sb_append(x, b, '0, '1);
      if (b == 0) log_start[x*LogDepth+pos%LogDepth] = 1'b1;
    end
    directed_unit = x;
    directed_pending = 1'b1;
    u_dram.mark_read_errors(header_addr(x), 2);
    unit_partial_write(x, 4'd1, wnum);
    read_unit(x, 4'd2, rnum);
    read_after_b(wnum, 4'd3, unit_addr(x), 8'(unit_beats(x) - 1), 3'd5, BURST_INCR);
    for (int k = 0; k < 4; k++) read_unit(fault_unit[$urandom_range(FaultUnits - 1, 0)], SLV_ID_W'(4 + k), rnum);
    unit_partial_write(x, 4'd1, wnum);
    read_after_b(wnum, 4'd8, unit_addr(x), 8'(unit_beats(x) - 1), 3'd5, BURST_INCR);
    read_unit(UnitS1 + 8 + $urandom_range(Surf1Sbs - 9, 0), 4'd9, rnum);
    quiet_check();
    if (directed_pending) fail($sformatf("no old header read of %s failed twice", unit_name(x)));
    directed_pending = 1'b0;
    u_dram.clear_marks();
  endtask

  task automatic test_fault_traffic();
    int ops;
    int choice;
    int wnum;
    int rnum;
    int u;
    int k;
    int span;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    for (k = 0; k < 6; k++) fault_unit[k] = s0_bank * Surf0Sbs + k;
    for (k = 6; k < FaultUnits; k++) fault_unit[k] = UnitS1 + k - 6;
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;

    current_op = "fill the working SBs";
    for (k = 0; k < FaultUnits; k++) begin
      make_image(fault_unit[k], $urandom_range(3, 0));
      write_image(fault_unit[k], SLV_ID_W'(k), 0, wnum);
    end
    quiet_check();

    u_dram.set_random_read_errors(OldHdrIdLo, OldHdrIdHi, 20, 40);
    u_dram.set_random_write_errors(6'h10, 6'h17, 3, 30, 50);
    stretch_low = 200;
    stretch_high = 800;
    stretch_on = 1'b1;
    for (int i = 0; i < ops; i++) begin
      current_op = $sformatf("fault operation %0d", i);
      if (i % 150 == 149) begin
        stretch_on = 1'b0;
        u_client.rready_low = rready_base;
        quiet_check();
        zero_fill_round(i / 150);
        stretch_on = 1'b1;
        current_op = $sformatf("fault operation %0d", i);
      end
      choice = $urandom_range(199, 0);
      u = fault_unit[$urandom_range(FaultUnits - 1, 0)];
      if (choice < 44) begin
        if ($urandom_range(4, 0) == 0) latest_image(u);
        else make_image(u, $urandom_range(3, 0));
        write_image(u, SLV_ID_W'($urandom_range(15, 0)), 0, wnum);
      end else if (choice < 80) begin
        unit_partial_write(u, SLV_ID_W'($urandom_range(15, 0)), wnum);
      end else if (choice < 90) begin
        // partial burst over two neighbouring SBs
        k = $urandom_range(FaultUnits - 2, 0);
        if (k == 5) k = 4;
        span = unit_beats(fault_unit[k]) * BEAT_BYTES;
        partial_write(SLV_ID_W'($urandom_range(15, 0)), unit_addr(fault_unit[k]),
                      unit_addr(fault_unit[k]) + ADDR_W'(2 * span), 16, wnum);
      end else if (choice < 115) begin
        read_unit(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
      end else if (choice < 135) begin
        short_read(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
      end else if (choice < 145) begin
        // burst over several working SBs of one surface
        if ($urandom_range(1, 0) == 0) begin
          lo = unit_addr(fault_unit[0]);
          hi = unit_addr(fault_unit[5]) + 40'd1024;
        end else begin
          lo = unit_addr(fault_unit[6]);
          hi = unit_addr(fault_unit[FaultUnits-1]) + 40'd256;
        end
        rb = pick_burst(lo, hi, $urandom_range(3, 0), 96);
        issue_read(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst, rnum);
      end else if (choice < 165) begin
        // a write and a read of the same SB after its B
        if ($urandom_range(1, 0) == 0) begin
          make_image(u, $urandom_range(3, 0));
          write_image(u, SLV_ID_W'($urandom_range(15, 0)), 0, wnum);
        end else begin
          unit_partial_write(u, SLV_ID_W'($urandom_range(15, 0)), wnum);
        end
        if ($urandom_range(1, 0) == 0) read_unit(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
        read_after_b(wnum, SLV_ID_W'($urandom_range(15, 0)), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5,
                     BURST_INCR);
      end else if (choice < 185) begin
        // SBs outside the working set, whose headers stay cached
        u = $urandom_range(1, 0) == 0 ? s0_bank * Surf0Sbs + 6 + $urandom_range(Surf0Sbs - 7, 0) :
            UnitS1 + 4 + $urandom_range(Surf1Sbs - 5, 0);
        read_unit(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
      end else if (choice < 190) begin
        if ($urandom_range(1, 0) == 0) begin
          reg_write(RegCtrl, 32'h1);
        end else begin
          reg_write(RegInvalMask, 32'($urandom_range(3, 1)));
          reg_write(RegCtrl, 32'h2);
        end
      end else if (choice < 192) begin
        repeat ($urandom_range(400, 0)) @(posedge clk);
        block_reset();
      end
      limit_open(12, 16);
    end

    // every working SB written once more with no error, so all of them read back exactly
    stretch_on = 1'b0;
    u_client.rready_low = rready_base;
    quiet_check();
    current_op = "rewrite the working SBs";
    u_dram.set_random_read_errors(OldHdrIdLo, OldHdrIdHi, 0, 0);
    u_dram.set_random_write_errors(6'h10, 6'h17, 0, 0, 50);
    u_dram.clear_marks();
    for (k = 0; k < FaultUnits; k++) begin
      make_image(fault_unit[k], $urandom_range(3, 0));
      write_image(fault_unit[k], SLV_ID_W'(k), 0, wnum);
      read_after_b(wnum, SLV_ID_W'(k), unit_addr(fault_unit[k]), 8'(unit_beats(fault_unit[k]) - 1), 3'd5,
                   BURST_INCR);
    end
    quiet_check();
    for (k = 0; k < FaultUnits; k++) begin
      if (unit_bad[fault_unit[k]]) fail($sformatf("%s still marked poisoned after its rewrite", unit_name(fault_unit[k])));
    end
    $display("faults: %0d old header reads failed, %0d of them on the retry too, %0d poisoned headers, %0d commit write errors",
             stat_single_fail, stat_double_fail, stat_poisoned, stat_wr_errors);
    $display("faults: %0d resets, %0d read pieces with the faulty header response, %0d with unknown bytes",
             stat_resets, stat_err_pieces, stat_unknown);
    $display("memory: %0d read errors, %0d write errors, %0d poisoned header errors", u_dram.rand_rd_errors,
             u_dram.rand_wr_errors, u_dram.rand_poison_errors);
  endtask


  // TILE_ELIM SURFACES
  // Full writes of an SB's newest image with a few tiles changed, and writes of a few pixels in one or two tiles
  // that are merged later, so that commits go partial. A raw tile fits any change, so SBs of noise commit in
  // part, and ramps meet the fit rules. The working SBs are kept as an area (0 surface 0, 1 surface 1, 2 video)
  // and an index, because the unit of surface 0 depends on the bank that a request is accepted under.
  localparam int TileWorkMax = 32;
  int tile_work = 0;
  int tile_area[0:TileWorkMax-1];
  int tile_index[0:TileWorkMax-1];
  bit tile_s1_paused = 1'b0;  // no request to surface 1 while it changes layout in place
  bit tile_commands = 1'b1;  // FRAME and INVALIDATE among the random operations
  bit tile_resets = 1'b0;
  int stat_pixel_writes = 0;
  int stat_tile_writes = 0;

  function automatic int bank_issue();
    return s0_switch_cycle >= 0 ? s0_bank_next : s0_bank;
  endfunction

  function automatic int work_unit(input int i);
    if (tile_area[i] == 0) return bank_issue() * Surf0Sbs + tile_index[i];
    if (tile_area[i] == 1) return UnitS1 + tile_index[i];
    return vid_first(vid_issue_range()) + tile_index[i];
  endfunction

  function automatic void add_work(input int area, input int index);
    if (tile_work == TileWorkMax) fail("testbench: too many working SBs");
    tile_area[tile_work]  = area;
    tile_index[tile_work] = index;
    tile_work++;
  endfunction

  // Noise for half of the new images, whose raw tiles take any change in part, and ramps for the rest.
  function automatic int tile_image_kind();
    return chance(50) ? 0 : chance(50) ? 3 : 2;
  endfunction

  function automatic int tile_bytes(input int u);
    return unit_beats(u) * BEAT_BYTES / NUM_TILES;
  endfunction

  function automatic bit [7:0] img_byte(input int offset);
    return sb_img[offset/BEAT_BYTES][8*(offset%BEAT_BYTES)+:8];
  endfunction

  function automatic void set_img_byte(input int offset, input bit [7:0] value);
    sb_img[offset/BEAT_BYTES][8*(offset%BEAT_BYTES)+:8] = value;
  endfunction

  // Pixel p of tile t of the image in sb_img: noise, or each byte moved by one.
  function automatic void change_pixel(input int u, input int t, input int p, input bit nudge);
    int first;
    first = t * tile_bytes(u) + p * (tile_bytes(u) / NUM_TILES);
    for (int i = first; i < first + tile_bytes(u) / NUM_TILES; i++) begin
      set_img_byte(i, nudge ? img_byte(i) + ($urandom_range(1, 0) == 0 ? 8'hFF : 8'h01) : 8'($urandom()));
    end
  endfunction

  // kind 0 a few pixels of noise, 1 a few pixels moved by one, 2 the whole tile noise, 3 a copy of another tile,
  // 4 one colour, 5 every byte plus one
  function automatic void change_tile(input int u, input int t, input int kind);
    int bytes;
    int other;
    bytes = tile_bytes(u);
    other = $urandom_range(NUM_TILES - 1, 0);
    case (kind)
      0, 1: for (int k = $urandom_range(3, 1); k > 0; k--) change_pixel(u, t, $urandom_range(NUM_TILES - 1, 0), kind == 1);
      2: for (int i = 0; i < bytes; i++) set_img_byte(t * bytes + i, 8'($urandom()));
      3: for (int i = 0; i < bytes; i++) set_img_byte(t * bytes + i, img_byte(other * bytes + i));
      4: for (int i = bytes / NUM_TILES; i < bytes; i++) set_img_byte(t * bytes + i, img_byte(t * bytes + i % (bytes / NUM_TILES)));
      default: for (int i = 0; i < bytes; i++) set_img_byte(t * bytes + i, img_byte(t * bytes + i) + 8'd1);
    endcase
  endfunction

  // Full write of the newest image of u with one to three tiles changed, sometimes up to eight.
  task automatic tile_change_write(input int u, input logic [SLV_ID_W-1:0] id, output int wnum);
    int count;
    latest_image(u);
    count = chance(80) ? $urandom_range(3, 1) : $urandom_range(8, 4);
    for (int k = 0; k < count; k++) change_tile(u, $urandom_range(NUM_TILES - 1, 0), $urandom_range(5, 0));
    stat_tile_writes++;
    write_image(u, id, 0, wnum);
  endtask

  // One to three pixels in each of one or two tiles of u, in one burst over the beats that hold them. A single
  // pixel sometimes goes as a narrow transfer of its own size.
  task automatic tile_pixel_write(input int u, input logic [SLV_ID_W-1:0] id, output int wnum);
    int bytes;
    int pixel;
    int tiles;
    int tile;
    int first;
    int last;
    int offset;
    int count;
    bit [STRB_W-1:0] strb[0:UnitBeatsMax-1];
    bytes = tile_bytes(u);
    pixel = bytes / NUM_TILES;
    latest_image(u);
    for (int b = 0; b < unit_beats(u); b++) strb[b] = '0;
    tiles = $urandom_range(1, 0) + 1;
    tile = $urandom_range(NUM_TILES - 1, 0);
    count = 0;
    for (int k = 0; k < tiles; k++) begin
      if (k == 1) tile = chance(50) ? (tile + 1) % NUM_TILES : $urandom_range(NUM_TILES - 1, 0);
      for (int n = $urandom_range(3, 1); n > 0; n--) begin
        offset = tile * bytes + $urandom_range(NUM_TILES - 1, 0) * pixel;
        change_pixel(u, tile, (offset % bytes) / pixel, chance(50));
        for (int i = offset; i < offset + pixel; i++) strb[i/BEAT_BYTES][i%BEAT_BYTES] = 1'b1;
        count++;
      end
    end
    stat_pixel_writes++;
    if (count == 1 && pixel <= BEAT_BYTES && chance(30)) begin
      wbuf_data[0] = sb_img[offset/BEAT_BYTES];
      wbuf_strb[0] = strb[offset/BEAT_BYTES];
      issue_write(id, unit_addr(u) + ADDR_W'(offset), 8'd0, 3'($clog2(pixel)), BURST_INCR, 0, wnum);
      return;
    end
    first = unit_beats(u);
    last = 0;
    for (int b = 0; b < unit_beats(u); b++) begin
      if (strb[b] != '0 && b < first) first = b;
      if (strb[b] != '0) last = b;
    end
    for (int b = first; b <= last; b++) begin
      wbuf_data[b-first] = sb_img[b];
      wbuf_strb[b-first] = strb[b];
    end
    issue_write(id, unit_addr(u) + ADDR_W'(BEAT_BYTES * first), 8'(last - first), 3'd5, BURST_INCR, 0, wnum);
  endtask

  // A working SB, none of surface 1 while it is paused.
  function automatic int pick_work();
    int i;
    do i = $urandom_range(tile_work - 1, 0); while (tile_s1_paused && tile_area[i] == 1);
    return i;
  endfunction

  // Read burst over the working SBs of one area, which are consecutive in each plane.
  task automatic tile_span_read(input int i, input logic [SLV_ID_W-1:0] id, output int rnum);
    int lo;
    int hi;
    lo = i;
    hi = i;
    while (lo > 0 && tile_area[lo-1] == tile_area[i] && tile_index[lo-1] == tile_index[lo] - 1) lo--;
    while (hi < tile_work - 1 && tile_area[hi+1] == tile_area[i] && tile_index[hi+1] == tile_index[hi] + 1) hi++;
    rb = pick_burst(unit_addr(work_unit(lo)), unit_addr(work_unit(hi)) + ADDR_W'(BEAT_BYTES * unit_beats(work_unit(hi))),
                    $urandom_range(3, 0), 96);
    issue_read(id, rb.addr, rb.len, rb.size, rb.burst, rnum);
  endtask

  // Each helper is called from one place only, because the simulator copies a task into every call site.
  task automatic tile_operation_steps();
    int choice;
    int i;
    int u;
    int write;
    int wnum;
    int rnum;
    bit chain;
    choice = $urandom_range(199, 0);
    i = pick_work();
    u = work_unit(i);

    // writes: 1 some tiles changed, 2 the image it holds or a new one (which resets the reservations), 3 a few
    // pixels, 4 random bytes; a write and a read of the same SB after its B, sometimes one before it too
    write = choice < 40 ? 1 : choice < 50 ? 2 : choice < 90 ? 3 : choice < 105 ? 1 + 2 * $urandom_range(1, 0) :
        choice < 115 ? 4 : 0;
    chain = choice >= 90 && choice < 105;
    if (write == 2) begin
      if (chance(50)) latest_image(u);
      else make_image(u, chance(10) ? 1 : tile_image_kind());
    end
    if (write == 1) tile_change_write(u, SLV_ID_W'($urandom_range(15, 0)), wnum);
    else if (write == 2) write_image(u, SLV_ID_W'($urandom_range(15, 0)), 0, wnum);
    else if (write == 3) tile_pixel_write(u, SLV_ID_W'($urandom_range(15, 0)), wnum);
    else if (write == 4) unit_partial_write(u, SLV_ID_W'($urandom_range(15, 0)), wnum);
    if (chain) begin
      if (chance(50)) read_unit(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
      read_after_b(wnum, SLV_ID_W'($urandom_range(15, 0)), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
    end

    // reads of the working SB, short reads, bursts over several working SBs, and reads of other SBs
    if (choice >= 165 && choice < 180) begin
      if (tile_area[i] == 0) u = bank_issue() * Surf0Sbs + $urandom_range(Surf0Sbs - 1, 0);
      else if (tile_area[i] == 1) u = UnitS1 + $urandom_range(Surf1Sbs - 1, 0);
      else u = vid_first(vid_issue_range()) + $urandom_range(video_units() - 1, 0);
    end
    if ((choice >= 115 && choice < 145) || (choice >= 165 && choice < 180)) begin
      read_unit(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
    end else if (choice >= 145 && choice < 157) begin
      short_read(u, SLV_ID_W'($urandom_range(15, 0)), rnum);
    end else if (choice >= 157 && choice < 165) begin
      tile_span_read(i, SLV_ID_W'($urandom_range(15, 0)), rnum);
    end

    if (choice >= 190 && choice < 196 && tile_commands) begin
      reg_write(RegInvalMask, 32'($urandom_range(7, 1)));
      reg_write(RegCtrl, chance(50) ? 32'h1 : 32'h2);
    end else if (choice == 196 && tile_resets) begin
      repeat ($urandom_range(400, 0)) @(posedge clk);
      block_reset();
    end
  endtask

  // Every working SB written once more with no fault, then read back after its B. So are the other SBs that may
  // still hold a poisoned header (merged while every buffer was busy), so that no read of them fails later.
  task automatic tile_rewrite();
    int u;
    int wnum;
    int count;
    int units[0:NumUnits-1];
    current_op = "rewrite the working SBs";
    count = 0;
    for (u = 0; u < UnitVid + video_units(); u++) begin
      for (int i = 0; i < tile_work; i++) begin
        if (work_unit(i) == u || (unit_bad[u] && !unit_pt(u) && (u >= UnitS1 || u / Surf0Sbs == s0_bank))) begin
          units[count] = u;
          count++;
          break;
        end
      end
    end
    for (int k = 0; k < count; k++) begin
      u = units[k];
      make_image(u, tile_image_kind());
      write_image(u, SLV_ID_W'(k), 0, wnum);
      read_after_b(wnum, SLV_ID_W'(k), unit_addr(u), 8'(unit_beats(u) - 1), 3'd5, BURST_INCR);
    end
    wait_all();
  endtask

  // A surface with tile_elim set that never committed in part fails.
  task automatic tile_counters(input bit required);
    tile_count_save();
    for (int s = 0; s < 3; s++) begin
      if (!set_tile[s == 0 ? s0_bank : s + 1] || (s == 2 && !video_on)) continue;
      $display("TILE_ELIM(%0d) %0d over %0d resets", s, tile_elim_total[s], stat_resets);
      if (required && tile_elim_total[s] == 0) begin
        fail($sformatf("TILE_ELIM(%0d) is 0: no partial commit on surface %0d", s, s));
      end
    end
    $display("tile traffic: %0d writes of a few pixels, %0d full writes with some tiles changed", stat_pixel_writes,
             stat_tile_writes);
  endtask

  // TEST: TILE TRAFFIC
  // Random traffic on the working SBs of a tile_elim surface 0 beside surface 1 (two-region, or tile_elim too with
  // +tile_r8) and, in tile_video, a tile_elim video surface. Rounds with master errors on old header reads and
  // commit writes, resets and a double old header read failure alternate with clean ones, FRAME and INVALIDATE are
  // among the operations, and IRQ_STATUS is checked at each quiet point. Each round also merges an SB while a read
  // of it waits and every assembly buffer is taken.
  localparam int TileRound = 150;

  task automatic tile_busy_merge_steps(input int round);
    int x;
    int wnum;
    int rnum;
    x = work_unit(0);
    current_op = $sformatf("merge of %s with every buffer busy, round %0d", unit_name(x), round);
    for (int k = 0; k < 2; k++) begin
      open_partials(bank_issue() * Surf0Sbs + ((round + k) % 2 == 0 ? 8 : 12));
      if (k == 1) break;
      u_client.rready_low = 100;
      read_unit(x, 4'd1, rnum);
      wait_read_accepted(rnum);
      for (int n = 0; n < 2; n++) begin
        tile_pixel_write(x, 4'd2, wnum);
        read_after_b(wnum, SLV_ID_W'(3 + n), unit_addr(x), 8'(unit_beats(x) - 1), 3'd5, BURST_INCR);
      end
    end
    repeat (400) @(posedge clk);
    u_client.rready_low = rready_base;
    wait_all();
  endtask

  // The quiet points, fills and checks sit at one place in the loop, because the simulator copies a task into every
  // call site.
  task automatic test_tile_traffic();
    int ops;
    bit faults;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    for (int k = 0; k < 6; k++) add_work(0, k);
    for (int k = 0; k < 4; k++) add_work(1, k);
    if (video_on) begin
      for (int k = 0; k < 3; k++) add_work(2, k);
      for (int k = 0; k < 3; k++) add_work(2, vid_y_sbs[vid_range] + k);
    end
    for (int k = 0; k < 6; k++) fault_unit[k] = k;
    for (int k = 6; k < FaultUnits; k++) fault_unit[k] = UnitS1 + k - 6;
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;
    stretch_low = 200;
    stretch_high = 800;
    faults = 1'b0;
    for (int i = 0; i <= ops; i++) begin
      current_op = $sformatf("tile operation %0d", i);
      if (i % TileRound == 0 || i == ops) begin
        stretch_on = 1'b0;
        u_client.rready_low = rready_base;

        // master errors in every other round, none at the end
        faults = i < ops && (i / TileRound) % 2 == 1;
        u_dram.set_random_read_errors(OldHdrIdLo, OldHdrIdHi, faults ? 20 : 0, faults ? 40 : 0);
        u_dram.set_random_write_errors(6'h10, 6'h17, faults ? 3 : 0, faults ? 30 : 0, 50);
        tile_resets = faults;
        if (i == ops) u_dram.clear_marks();
        quiet_check();

        // the working SBs are written in full before each clean round, so that faults leave no unknown bytes there
        if (!faults) tile_rewrite();
        if (i != 0 && i != ops) tile_busy_merge(i / TileRound);
        if (faults) zero_fill_round(i / TileRound);
        if (i == ops) quiet_check();
        if (i == ops) break;
        stretch_on = 1'b1;
        current_op = $sformatf("tile operation %0d", i);
      end
      tile_operation();
      limit_open(12, 16);
    end

    for (int i = 0; i < tile_work; i++) begin
      if (unit_bad[work_unit(i)]) fail($sformatf("%s still marked poisoned after its rewrite", unit_name(work_unit(i))));
    end
    tile_counters(1'b1);
    $display("faults: %0d old header reads failed, %0d of them on the retry too, %0d poisoned headers, %0d commit write errors",
             stat_single_fail, stat_double_fail, stat_poisoned, stat_wr_errors);
    $display("faults: %0d resets, %0d read pieces with the faulty header response, %0d with unknown bytes",
             stat_resets, stat_err_pieces, stat_unknown);
  endtask

  // TEST: TILE_ELIM TOGGLED UNDER TRAFFIC
  // tile_elim changes by FRAME as the software rule asks, while traffic runs on the other surface or bank.
  // Surface 0 moves to the other bank, whose header buffer was zero-filled beforehand, with the other layout.
  // Surface 1 changes layout on its own buffers: its traffic stops, the FRAME drains, its header buffer is
  // zero-filled through pass-through and INVALIDATE drops it, and then its traffic starts again. The master monitor
  // and the memory model take the new layout at FRAME_DONE, before any request of the new descriptor reaches memory.
  bit layout_pending = 1'b0;
  int layout_moves = 0;

  always @(posedge clk) begin
    if (rst_n && layout_pending && irq) begin
      if (s0_switch_cycle >= 0) s0_bank = s0_bank_next;
      s0_switch_cycle = -1;
      for (int set = 0; set < 4; set++) set_tile[set] = set_tile_next[set];
      layout_pending = 1'b0;
      dram_surfaces();
    end
  end

  // No drain running and FRAME_DONE clear, so the next FRAME_DONE belongs to the change.
  task automatic prepare_layout();
    logic [31:0] status;
    status = 32'h2;
    while (status[1]) reg_read(RegStatus, status);
    reg_write(RegIrqStatus, IrqFrameDone);
    while (irq) @(posedge clk);
  endtask

  // The steps of a change, one per traffic operation. The fills are not commits, so the memory model does not
  // track the surface while its header buffer is filled.
  localparam int LayoutIdle = 0;
  localparam int LayoutBankFill = 1;  // header buffer of the other bank being zero-filled
  localparam int LayoutBankFrame = 2;  // FRAME to the other bank draining
  localparam int LayoutS1Frame = 3;  // FRAME with the new layout of surface 1 draining
  localparam int LayoutS1Fill = 4;  // header buffer of surface 1 being zero-filled
  localparam int LayoutS1Inval = 5;  // INVALIDATE of surface 1 draining
  int layout_state = LayoutIdle;
  int layout_fill = 0;

  task automatic zero_headers(input int set, input int count);
    for (int b = 0; b < count; b++) begin
      wbuf_data[b] = '0;
      wbuf_strb[b] = '1;
    end
    issue_write(4'd12, set_hdr(set), 8'(count - 1), 3'd5, BURST_INCR, 0, layout_fill);
  endtask

  task automatic layout_step(input bit start);
    int bank;
    int fill_state;
    logic [31:0] status;
    bank = 1 - s0_bank;
    fill_state = layout_state;
    case (layout_state)
      LayoutIdle: begin
        if (start && layout_moves % 2 == 0) begin
          current_op = $sformatf("surface 0 to bank %0d with tile_elim %0d", bank, !set_tile[s0_bank]);
          layout_state = LayoutBankFill;
        end else if (start) begin
          current_op = $sformatf("surface 1 to tile_elim %0d in place", !set_tile[2]);
          tile_s1_paused = 1'b1;

          // every request issued so far is accepted under the old descriptor
          while (ch_pending != 0 || mr_next != rd_issued || mw_next != wr_issued) @(posedge clk);
          set_tile_next[2] = !set_tile[2];
          prepare_layout();
          program_surface(1, 2);
          layout_pending = 1'b1;
          reg_write(RegCtrl, 32'h1);
          layout_state = LayoutS1Frame;
        end
        if (start) layout_moves++;
      end
      LayoutBankFill: begin
        if (w_finished[layout_fill]) begin
          for (int k = 0; k < Surf0Sbs; k++) sb_clear(bank * Surf0Sbs + k);
          set_tile_next[bank] = !set_tile[s0_bank];
          set_tile[bank] = set_tile_next[bank];
          prepare_layout();
          layout_pending = 1'b1;
          frame_to_bank(bank, 1'b0);
          layout_state = LayoutBankFrame;
        end
      end
      LayoutS1Frame, LayoutBankFrame: begin
        if (!layout_pending) begin
          reg_write(RegIrqStatus, IrqFrameDone);
          if (layout_state == LayoutS1Frame) begin
            // the image is given up, and the software rule makes it a cleared surface
            u_dram.set_surface(1, 1'b0, 3'(FMT_R8), Surf1Pages, set_hdr(2), set_body(2), set_sig(2));
            layout_state = LayoutS1Fill;
          end else begin
            layout_state = LayoutIdle;
          end
        end
      end
      LayoutS1Fill: begin
        if (w_finished[layout_fill]) begin
          dram_surfaces();
          for (int k = 0; k < Surf1Sbs; k++) sb_clear(UnitS1 + k);
          prepare_layout();
          reg_write(RegInvalMask, 32'h2);
          reg_write(RegCtrl, 32'h2);
          layout_state = LayoutS1Inval;
        end
      end
      default: begin
        reg_read(RegStatus, status);
        if (!status[1]) begin
          reg_write(RegIrqStatus, IrqFrameDone);
          tile_s1_paused = 1'b0;
          layout_state = LayoutIdle;
        end
      end
    endcase

    // a fill starts in the step that enters its state
    if (layout_state != fill_state && (layout_state == LayoutBankFill || layout_state == LayoutS1Fill)) begin
      zero_headers(layout_state == LayoutBankFill ? bank : 2, layout_state == LayoutBankFill ? Surf0Sbs : Surf1Sbs);
    end
  endtask

  task automatic test_tile_toggle();
    int ops;
    if (!$value$plusargs("ops=%d", ops)) ops = 1600;
    for (int k = 0; k < 6; k++) add_work(0, k);
    for (int k = 0; k < 4; k++) add_work(1, k);
    tile_commands = 1'b0;
    reg_write(RegIrqEnable, IrqFrameDone);
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;
    prefill();
    stretch_low = 200;
    stretch_high = 800;
    stretch_on = 1'b1;
    for (int i = 0; i < ops || layout_state != LayoutIdle; i++) begin
      current_op = $sformatf("tile operation %0d", i);
      layout_step(i % 200 == 100 && i < ops);
      tile_operation();
      limit_open(12, 16);
    end
    stretch_on = 1'b0;
    wait_all();
    reg_write(RegIrqEnable, 32'h0);
    tile_counters(1'b0);
    $display("layout changes: %0d", layout_moves);
  endtask

  // PAGE POOL
  // The pool tests carve one pool for every compacted surface, write the rings into memory directly while their
  // classes are off or idle, and program the pool registers over APB. Blocks are listed in carving order, and
  // block_at maps a block offset back to its index.
  localparam logic [ADDR_W-1:0] PoolBase = 40'h02_0080_0000;
  localparam logic [ADDR_W-1:0] RingBase = 40'h02_00C0_0000;  // ring of class c at RingBase + 4 KB * c
  localparam int Classes = 10;
  localparam int PoolPagesMax = 64;
  localparam int PoolUnits = PoolPagesMax * 128;
  localparam int MaxBlocks = 1024;
  localparam int MaxBad = 4;
  localparam int PoolRound = 150;
  localparam int MaxFails = 16;
  localparam int MaxBodyReads = 64;
  localparam logic [11:0] PoolBaseReg = 12'h028;
  localparam logic [11:0] PoolPagesReg = 12'h02C;
  localparam logic [11:0] PoolLeakReg = 12'h030;
  localparam logic [11:0] PoolLogReg = 12'h034;
  localparam logic [11:0] RingRegs = 12'h600;
  localparam logic [31:0] PoolEmptyIrq = 32'h40;
  localparam logic [31:0] PoolErrIrq = 32'h80;
  localparam int KindPool = 4;
  localparam int KindFree = 5;

  bit pool_small = 1'b0;  // rings of 8 and 16 entries, so that classes run empty
  int pool_pages = 0;
  int ring_log[0:Classes-1];
  int block_total = 0;
  int block_offset[0:MaxBlocks-1];
  int block_class[0:MaxBlocks-1];
  bit block_hands[0:MaxBlocks-1];  // given up with its image, in the testbench's hands
  int block_owners[0:MaxBlocks-1];
  int block_at[0:PoolUnits-1];
  logic [RING_PTR_W-1:0] ring_head[0:Classes-1];
  logic [RING_PTR_W-1:0] ring_tail[0:Classes-1];
  bit ring_held[0:Classes-1];

  // bad ring entries that the head has not yet passed
  int bad_count = 0;
  bit bad_live[0:MaxBad-1];
  int bad_class[0:MaxBad-1];
  int bad_ptr[0:MaxBad-1];
  logic [31:0] bad_word[0:MaxBad-1];

  // leak accounting since the last reset
  int leak_base = 0;  // leaks already returned to the rings
  int pool_slack = 0;  // leaks that may stand for a block still named in memory
  longint unsigned leak_total = 0;

  // expectations since IRQ_STATUS was last cleared
  bit pool_err_need = 1'b0;
  bit pool_err_maybe = 1'b0;
  bit pool_faults_on = 1'b0;
  bit pool_faults_seen = 1'b0;
  int empty_since_check = 0;

  // master port state of the pool
  logic [ADDR_W-1:0] mst_b_addr[0:64*MstFifo-1];
  bit body_open[0:7];  // body in a pool block seen, SB not yet known
  bit body_lost[0:7];  // that body write failed
  int body_slot[0:7];
  bit body_seen[0:7];  // body written since the last header of the commit entry
  bit body_ok[0:7];
  logic [ADDR_W-1:0] body_addr[0:7];
  int body_beats[0:7];
  logic [ADDR_W-1:0] free_fail_addr[0:MaxFails-1];
  bit free_fail_on[0:MaxFails-1];
  logic [ADDR_W-1:0] refill_q[0:MstFifo-1];
  int refill_head = 0;
  int refill_count = 0;
  bit refill_failed[0:Classes-1];
  logic [ADDR_W-1:0] refill_fail_addr[0:Classes-1];
  logic [ADDR_W-1:0] read_lo[0:MaxBodyReads-1];  // body reads in flight, in order
  logic [ADDR_W-1:0] read_hi[0:MaxBodyReads-1];
  int read_head = 0;
  int read_count = 0;

  // statistics
  int stat_allocs = 0;
  int stat_fallback = 0;
  int stat_empty = 0;
  int stat_log_empty = 0;
  int stat_log_leak = 0;
  int stat_discards = 0;
  int stat_frees = 0;
  int stat_free_retry = 0;
  int stat_free_double = 0;
  int stat_refills = 0;
  int stat_refill_retry = 0;
  int stat_refill_double = 0;
  int stat_old_lost = 0;
  int stat_returned = 0;
  int stat_rebuilds = 0;
  int stat_give_ups = 0;

  function automatic int class_beats_of(input int c);
    case (c)
      0: return 2;
      1: return 4;
      2: return 6;
      3: return 8;
      4: return 12;
      5: return 16;
      6: return 24;
      7: return 32;
      8: return 48;
      9: return 64;
      default: return 0;
    endcase
  endfunction

  // Smallest class of at least `beats` beats.
  function automatic int class_for(input int beats);
    for (int c = 0; c < Classes; c++) if (class_beats_of(c) >= beats) return c;
    return Classes;
  endfunction

  function automatic bit unit_compact(input int u);
    if (u < UnitS1) return set_compact[u/Surf0Sbs];
    if (u < UnitPt) return set_compact[2];
    if (u < UnitVid) return 1'b0;
    return set_compact[3];
  endfunction

  function automatic logic [ADDR_W-1:0] ring_base(input int c);
    return RingBase + ADDR_W'(c) * 40'h1000;
  endfunction

  function automatic logic [11:0] ring_reg(input int c, input int index);
    return RingRegs + 12'(32 * c + 4 * index);
  endfunction

  function automatic int ring_size(input int c);
    return 1 << ring_log[c];
  endfunction

  function automatic int ring_of(input logic [ADDR_W-1:0] addr);
    for (int c = 0; c < Classes; c++) begin
      if (addr >= ring_base(c) && addr < ring_base(c) + ADDR_W'(4 * ring_size(c))) return c;
    end
    return -1;
  endfunction

  function automatic logic [ADDR_W-1:0] entry_addr(input int c, input int ptr);
    return ring_base(c) + ADDR_W'(4 * (ptr & (ring_size(c) - 1)));
  endfunction

  function automatic logic [31:0] ring_word(input int c, input int ptr);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] beat;
    addr = entry_addr(c, ptr);
    beat = u_dram.peek({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)});
    return beat[8*int'(addr[BEAT_SHIFT-1:0])+:32];
  endfunction

  function automatic void ring_set(input int c, input int ptr, input logic [31:0] word);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] beat;
    addr = entry_addr(c, ptr);
    beat = u_dram.peek({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)});
    beat[8*int'(addr[BEAT_SHIFT-1:0])+:32] = word;
    u_dram.poke({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)}, beat);
  endfunction

  function automatic int block_lookup(input logic [31:0] offset);
    if (offset >= 32'(PoolUnits)) return -1;
    return block_at[offset];
  endfunction

  // CARVING
  // Pages go to the classes in order. The large pool holds every live SB of each class with room for the commits
  // and frees in flight, and the small one has rings of 8 and 16 entries and far fewer blocks than SBs.
  function automatic void pool_carve();
    int pages[0:Classes-1];
    int limit[0:Classes-1];
    int page;
    int count;
    for (int u = 0; u < PoolUnits; u++) block_at[u] = -1;
    for (int c = 0; c < Classes; c++) begin
      if (pool_small) begin
        pages[c] = c == 6 || c == 7 ? 2 : 1;
        limit[c] = c == 1 ? 12 : c < 4 ? 16 : c == 4 ? 10 : c < 8 ? 8 : 2;
      end else begin
        pages[c] = c == 7 ? 10 : c == 3 ? 4 : c == 5 || c == 6 ? 4 : c == 2 || c == 4 ? 3 : 1;
        limit[c] = 64;
      end
    end
    page = 0;
    block_total = 0;
    for (int c = 0; c < Classes; c++) begin
      count = 0;
      for (int p = 0; p < pages[c]; p++) begin
        for (int k = 0; k < 128 / class_beats_of(c) && count < limit[c]; k++) begin
          block_offset[block_total] = (page + p) * 128 + k * class_beats_of(c);
          block_class[block_total] = c;
          block_hands[block_total] = 1'b0;
          block_at[block_offset[block_total]] = block_total;
          block_total++;
          count++;
        end
      end
      page += pages[c];
      ring_log[c] = 3;
      while ((1 << ring_log[c]) < count + (pool_small && (c == 1 || c == 9) ? 1 : 0)) ring_log[c]++;
      ring_held[c] = 1'b0;
    end
    pool_pages = page;
    $display("pool: %0d pages, %0d blocks, rings of %0d to %0d entries", pool_pages, block_total,
             1 << ring_log[Classes-1], 1 << ring_log[0]);
  endfunction

  // HEADERS
  // A header of compacted SB u names a block (1, into hdr_offset and hdr_class), names none (0) or is faulty (-1,
  // reason in hdr_reason). Written headers are also held to the fields that the block writes into a compacted solid
  // header.
  string hdr_reason;
  int hdr_offset;
  int hdr_class;

  function automatic int hdr_names(input int u, input logic [DATA_W-1:0] data, input bit written);
    int offset;
    int block_class_out;
    int tile;
    int total;
    int beats;
    int b;
    bit uv;
    logic [2:0] format;
    logic [31:0] word;
    offset = -1;
    block_class_out = -1;
    uv = u >= UnitVid && u - vid_first(vid_range_of(u)) >= vid_y_sbs[vid_range_of(u)];
    format = u < UnitS1 ? 3'(FMT_RGBA8) : u < UnitPt ? 3'(FMT_R8) : 3'(video_fmt);
    tile = unit_beats(u) * BEAT_BYTES / NUM_TILES;
    hdr_reason = "";
    if (!u_dram.hdr_check_ok(data)) hdr_reason = "check code";
    else if (data[1:0] == MODE_SOLID && written && (!data[238] || data[6] || data[236] || data[237]))
      hdr_reason = "solid header without the compacted fields";
    else if (data[1:0] == MODE_SOLID) return 0;
    else if (data[1:0] != MODE_COMP) hdr_reason = "mode";
    else if (!data[238]) hdr_reason = "compacted bit clear";
    else if (data[237]) hdr_reason = "layout bit set";
    else if (data[4:2] != format || data[7] != uv) hdr_reason = "format or plane";
    else if (data[6] || data[236]) hdr_reason = "region not 0";
    else if (data[235:208] != 28'(PoolBase >> PAGE_SHIFT)) hdr_reason = "body_page not the pool page";
    if (hdr_reason != "") return -1;
    total = 0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (data[16+8*t+:8] == 8'd0 || int'(data[16+8*t+:8]) > tile) hdr_reason = "tile length";
      total += int'(data[16+8*t+:8]);
    end
    beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
    word = data[176+:32];
    offset = int'(word[27:0]);
    block_class_out = int'(word[31:28]);
    b = block_lookup({4'b0, word[27:0]});
    hdr_offset = offset;
    hdr_class = block_class_out;
    if (hdr_reason != "") return -1;
    if (block_class_out >= Classes) hdr_reason = "class above 9";
    else if (offset % 128 + class_beats_of(block_class_out) > 128) hdr_reason = "block across 4 KB";
    else if (offset + class_beats_of(block_class_out) > 128 * pool_pages) hdr_reason = "block past the pool";
    else if (class_beats_of(block_class_out) < beats) hdr_reason = "class smaller than the body";
    else if (b < 0 || block_class[b] != block_class_out) hdr_reason = "no block carved at that offset and class";
    if (hdr_reason != "") return -1;
    return 1;
  endfunction

  // Compacted SBs of the active descriptors.
  int pool_unit[0:NumUnits-1];
  int pool_units = 0;

  function automatic void pool_unit_list();
    pool_units = 0;
    for (int u = 0; u < UnitVid + video_units(); u++) begin
      if (unit_pt(u) || !unit_compact(u) || (u < UnitS1 && u / Surf0Sbs != s0_bank)) continue;
      if (u >= UnitVid && vid_range_of(u) != vid_range) continue;
      pool_unit[pool_units] = u;
      pool_units++;
    end
  endfunction

  // SB whose header in memory names the block at `offset`, or -1.
  function automatic int named_by(input int offset);
    pool_unit_list();
    for (int i = 0; i < pool_units; i++) begin
      if (hdr_names(pool_unit[i], u_dram.peek(header_addr(pool_unit[i])), 1'b0) == 1 && hdr_offset == offset) begin
        return pool_unit[i];
      end
    end
    return -1;
  endfunction

  // MASTER PORT CHECKS
  // Commit writes of one entry share its ID: a body into a pool block, then the signatures and the header. The
  // header names the block of the body that went before it, after that body's B returned OKAY. A failed body write
  // loses the write of the SB that the signature write of the same ID names.
  function automatic void pool_monitor_reset();
    for (int i = 0; i < 8; i++) begin
      body_open[i] = 1'b0;
      body_lost[i] = 1'b0;
      body_seen[i] = 1'b0;
      body_ok[i] = 1'b0;
    end
    for (int i = 0; i < MaxFails; i++) free_fail_on[i] = 1'b0;
    for (int c = 0; c < Classes; c++) refill_failed[c] = 1'b0;
    refill_count = 0;
    read_count = 0;
  endfunction

  function automatic void pool_old_lost();
    stat_old_lost++;
    pool_slack++;
    pool_err_maybe = 1'b1;
  endfunction

  function automatic void pool_aw(input int id, input int index);
    int entry;
    int u;
    int b;
    int owner;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] last;
    addr = mst_req.aw.addr;
    mst_b_addr[index] = addr;
    if (id == int'(FreeId)) begin
      mst_b_kind[index] = KindFree;
      if (mst_req.aw.len != 0) fail($sformatf("ring entry write at %h with %0d beats", addr, mst_req.aw.len + 1));
      if (ring_of(addr) < 0) fail($sformatf("ring entry write at %h, outside every ring", addr));
      return;
    end
    if (id < 'h10 || id > 'h17) return;
    entry = id - 'h10;
    u = mst_b_unit[index];
    last = addr + ADDR_W'(BEAT_BYTES * (int'(mst_req.aw.len) + 1));
    if (addr >= PoolBase && addr < PoolBase + ADDR_W'(pool_pages * 4096)) begin
      mst_b_kind[index] = KindPool;
      b = block_lookup(32'((addr - PoolBase) >> BEAT_SHIFT));
      if (addr[BEAT_SHIFT-1:0] != 0 || b < 0) fail($sformatf("body write at %h, not at the start of a block", addr));
      else if (int'(mst_req.aw.len) + 1 > class_beats_of(block_class[b])) begin
        fail($sformatf("body write of %0d beats into block %h of class %0d", mst_req.aw.len + 1, addr, block_class[b]));
      end
      owner = named_by(int'((addr - PoolBase) >> BEAT_SHIFT));
      if (owner >= 0) fail($sformatf("body write into block %h, which the header of %s names", addr, unit_name(owner)));
      for (int k = 0; k < read_count; k++) begin
        if (read_lo[(read_head+k)%MaxBodyReads] < last && read_hi[(read_head+k)%MaxBodyReads] > addr) begin
          fail($sformatf("body write into block %h while a body read of it is in flight", addr));
        end
      end
      body_open[entry] = 1'b1;
      body_lost[entry] = 1'b0;
      body_slot[entry] = index;
      body_seen[entry] = 1'b1;
      body_ok[entry] = 1'b0;
      body_addr[entry] = addr;
      body_beats[entry] = int'(mst_req.aw.len) + 1;
      return;
    end
    if (u < 0 || !unit_compact(u)) return;
    if (body_open[entry]) begin
      body_open[entry] = 1'b0;
      mst_b_unit[body_slot[entry]] = u;
      if (body_lost[entry]) begin
        stat_wr_errors++;
        sb_wild(u, unit_tail[u]);
      end
    end
    if (mst_b_kind[index] == KindHeader && mst_b_count[id] != 0) begin
      fail($sformatf("header AW of %s with %0d earlier writes of ID %h unanswered", unit_name(u), mst_b_count[id], id));
    end
  endfunction

  function automatic void pool_header(input int u, input int entry, input logic [DATA_W-1:0] data);
    int state;
    int offset;
    int cls;
    int total;
    int beats;
    if (!u_dram.hdr_check_ok(data)) fail($sformatf("poisoned header written for compacted %s", unit_name(u)));
    state = hdr_names(u, data, 1'b1);
    offset = hdr_offset;
    cls = hdr_class;
    if (state < 0) fail($sformatf("header of %s written faulty (%s): %h", unit_name(u), hdr_reason, data));
    if (state == 0 && body_seen[entry]) fail($sformatf("solid header of %s after a body write", unit_name(u)));
    if (state == 1) begin
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) total += int'(data[16+8*t+:8]);
      beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
      stat_allocs++;
      if (cls > class_for(beats)) stat_fallback++;
      if (!body_seen[entry] || body_addr[entry] != PoolBase + ADDR_W'(32 * offset) || body_beats[entry] != beats) begin
        fail($sformatf("header of %s names block %h class %0d of %0d body beats, the body went to %h with %0d beats",
                       unit_name(u), offset, cls, beats, body_addr[entry], body_beats[entry]));
      end else if (!body_ok[entry]) begin
        fail($sformatf("header of %s written before its body B returned OKAY", unit_name(u)));
      end
    end
    body_seen[entry] = 1'b0;
  endfunction

  // A ring entry write is one beat with the strobe on its own four bytes. The block it frees is carved in the class
  // of the ring and named by no header in memory.
  function automatic void pool_free_write(input int index);
    int lane;
    int c;
    int b;
    int owner;
    logic [ADDR_W-1:0] addr;
    logic [31:0] word;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
    strb = mst_req.w.strb;
    data = mst_req.w.data;
    lane = -1;
    for (int l = 0; l < STRB_W; l += 4) if (strb[l]) lane = l;
    if (lane < 0 || strb != STRB_W'(4'hF) << lane) begin
      fail($sformatf("ring entry write at %h with strobe %h", mst_b_addr[index], strb));
      return;
    end
    addr = {mst_b_addr[index][ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(lane)};
    mst_b_addr[index] = addr;
    c = ring_of(addr);
    word = data[8*lane+:32];
    b = block_lookup({4'b0, word[27:0]});
    stat_frees++;
    if (c < 0 || word[31:28] != 0 || b < 0 || block_class[b] != c) begin
      fail($sformatf("ring entry write at %h (class %0d) holds %h, no block of that class", addr, c, word));
      return;
    end
    owner = named_by(block_offset[b]);
    if (owner >= 0) fail($sformatf("block %h freed while the header of %s names it", word, unit_name(owner)));
  endfunction

  function automatic void pool_w(input int index);
    int u;
    u = mst_b_unit[index];
    if (mst_b_kind[index] == KindFree) pool_free_write(index);
    else if (mst_b_kind[index] == KindHeader && u >= 0 && unit_compact(u)) begin
      pool_header(u, index / MstFifo - 'h10, mst_req.w.data);
    end
  endfunction

  // A failed ring entry write is written again once at the same entry, and a second failure holds the tail.
  function automatic void pool_b(input int id, input int index, input logic [1:0] resp);
    int c;
    int found;
    int u;
    u = mst_b_unit[index];
    if (mst_b_kind[index] == KindPool) begin
      body_ok[id-'h10] = resp == RESP_OKAY;
      if (resp != RESP_OKAY && body_open[id-'h10]) body_lost[id-'h10] = 1'b1;
    end
    if (mst_b_kind[index] == KindHeader && u >= 0 && unit_compact(u) && resp != RESP_OKAY) pool_slack++;

    // a body or signature write error skips the header
    if (id >= 'h10 && id <= 'h17 && mst_b_kind[index] != KindHeader && resp != RESP_OKAY) body_seen[id-'h10] = 1'b0;
    if (mst_b_kind[index] != KindFree) return;
    c = ring_of(mst_b_addr[index]);
    found = -1;
    for (int i = 0; i < MaxFails; i++) if (free_fail_on[i] && free_fail_addr[i] == mst_b_addr[index]) found = i;
    if (c >= 0 && ring_held[c]) begin
      if (resp != RESP_OKAY) begin
        mst_wr_err_maybe = 1'b1;
        pool_err_maybe = 1'b1;
      end
    end else if (resp != RESP_OKAY && found >= 0) begin
      free_fail_on[found] = 1'b0;
      stat_free_double++;
      if (c >= 0) ring_held[c] = 1'b1;
      mst_wr_err_seen = 1'b1;
      pool_err_need = 1'b1;
      if (fault_verbose) $display("cycle %0d: ring entry write at %h failed on its retry", cycle, mst_b_addr[index]);
    end else if (resp != RESP_OKAY) begin
      stat_free_retry++;
      for (int i = 0; i < MaxFails; i++) begin
        if (!free_fail_on[i]) begin
          free_fail_on[i] = 1'b1;
          free_fail_addr[i] = mst_b_addr[index];
          break;
        end
      end
    end else if (found >= 0) begin
      free_fail_on[found] = 1'b0;
    end
  endfunction

  // Refill reads and body reads in flight.
  always @(posedge clk) begin
    int c;
    logic [ADDR_W-1:0] addr;
    if (rst_n && pool_on) begin
      if (mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id == RefillId) begin
        c = ring_of(mst_req.ar.addr);
        if (c < 0 || mst_req.ar.len != 0 || mst_req.ar.addr[BEAT_SHIFT-1:0] != 0) begin
          fail($sformatf("refill read at %h with %0d beats", mst_req.ar.addr, mst_req.ar.len + 1));
        end
        if (refill_count == MstFifo) fail("testbench: too many refill reads");
        refill_q[(refill_head+refill_count)%MstFifo] = mst_req.ar.addr;
        refill_count++;
        stat_refills++;
      end
      if (mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id == BodyReadId) begin
        if (read_count == MaxBodyReads) fail("testbench: too many body reads");
        read_lo[(read_head+read_count)%MaxBodyReads] = mst_req.ar.addr;
        read_hi[(read_head+read_count)%MaxBodyReads] = mst_req.ar.addr +
            ADDR_W'(BEAT_BYTES * (int'(mst_req.ar.len) + 1));
        read_count++;
      end
      if (mst_rsp.r_valid && mst_req.r_ready && mst_rsp.r.last && mst_rsp.r.id == RefillId && refill_count > 0) begin
        addr = refill_q[refill_head];
        refill_head = (refill_head + 1) % MstFifo;
        refill_count--;
        c = ring_of(addr);
        if (c >= 0 && mst_rsp.r.resp != RESP_OKAY && refill_failed[c] && refill_fail_addr[c] == addr) begin
          refill_failed[c] = 1'b0;
          stat_refill_double++;
        end else if (c >= 0 && mst_rsp.r.resp != RESP_OKAY) begin
          refill_failed[c] = 1'b1;
          refill_fail_addr[c] = addr;
          stat_refill_retry++;
        end else if (c >= 0) begin
          refill_failed[c] = 1'b0;
        end
      end
      if (mst_rsp.r_valid && mst_req.r_ready && mst_rsp.r.last && mst_rsp.r.id == BodyReadId && read_count > 0) begin
        read_head = (read_head + 1) % MaxBodyReads;
        read_count--;
      end
    end
  end

  // POOL_EMPTY is the only interrupt enabled in the pool tests. When it rises, every compacted SB written since the
  // block was last idle may have lost a run of its writes, and so may every compacted write until the bit is cleared.
  always @(posedge clk) begin
    if (!rst_n || !irq) begin
      pool_hidden = 1'b0;
    end else if (pool_on && !pool_hidden) begin
      pool_hidden = 1'b1;
      stat_empty++;
      empty_since_check++;
      for (int u = 0; u < NumUnits; u++) if (unit_dirty[u] && unit_compact(u)) loss_open(u);
      if (fault_verbose) $display("cycle %0d: POOL_EMPTY raised", cycle);
    end
  end

  // POOL_LOG names a compacted SB, then POOL_EMPTY is cleared, which clears the log as well.
  task automatic pool_service();
    pool_log_check();
    reg_write(RegIrqStatus, PoolEmptyIrq);
  endtask

  task automatic pool_log_check();
    logic [31:0] log;
    int s;
    int count;
    reg_read(PoolLogReg, log);
    if (log[31]) begin
      s = int'(log[27:24]);
      count = s == 0 ? Surf0Sbs : s == 1 ? Surf1Sbs : s == 2 ? video_units() : 0;
      if (count != 0 && !set_compact[s == 0 ? s0_bank : s + 1]) count = 0;
      if (log[29:28] > 2'd1 || int'(log[19:0]) >= count) begin
        fail($sformatf("POOL_LOG %h names no compacted SB", log));
      end
      if (log[29:28] == 2'd0) stat_log_empty++;
      else stat_log_leak++;
    end
  endtask

  task automatic pool_count_save();
    logic [31:0] leak;
    reg_read(PoolLeakReg, leak);
    leak_total += leak;
  endtask

  // INVARIANT
  // With the block idle, every block is in exactly one place: a ring between head and tail, a good compacted header
  // in memory, the testbench's hands, or counted in POOL_LEAK. Blocks in none of them are `missing`.
  task automatic pool_scan_steps(output int missing);
    logic [31:0] value;
    logic [31:0] word;
    int count;
    int ptr;
    int b;
    bit skip;
    for (b = 0; b < block_total; b++) block_owners[b] = 0;
    for (int c = 0; c < Classes; c++) begin
      reg_read(ring_reg(c, 3), value);
      ring_head[c] = value[RING_PTR_W-1:0];
      reg_read(ring_reg(c, 4), value);
      ring_tail[c] = value[RING_PTR_W-1:0];
      count = int'(ring_tail[c] - ring_head[c]) & (2 * ring_size(c) - 1);
      if (count > ring_size(c)) fail($sformatf("ring %0d: head %h, tail %h, more entries than the ring holds", c,
                                               ring_head[c], ring_tail[c]));

      // bad entries the head has passed
      for (int k = 0; k < bad_count; k++) begin
        if (!bad_live[k] || bad_class[k] != c) continue;
        ptr = int'(bad_ptr[k] - ring_head[c]) & (2 * ring_size(c) - 1);
        if (ptr >= count || ring_word(c, bad_ptr[k]) != bad_word[k]) begin
          bad_live[k] = 1'b0;
          stat_discards++;
          pool_err_need = 1'b1;
        end
      end

      for (int i = 0; i < count; i++) begin
        ptr = int'(ring_head[c] + RING_PTR_W'(i)) & (2 * ring_size(c) - 1);
        skip = 1'b0;
        for (int k = 0; k < bad_count; k++) if (bad_live[k] && bad_class[k] == c && bad_ptr[k] == ptr) skip = 1'b1;
        if (skip) continue;
        word = ring_word(c, ptr);
        b = block_lookup({4'b0, word[27:0]});
        if (word[31:28] != 0 || b < 0 || block_class[b] != c) begin
          fail($sformatf("ring %0d entry %0d between head %h and tail %h holds %h, no block of the class", c, ptr,
                         ring_head[c], ring_tail[c], word));
        end else begin
          block_owners[b]++;
        end
      end
    end
    pool_headers_count();
    missing = 0;
    for (b = 0; b < block_total; b++) begin
      if (block_owners[b] > 1 || (block_owners[b] == 1 && block_hands[b])) begin
        pool_where(b);
        fail($sformatf("block %h of class %0d is in %0d places", block_offset[b], block_class[b],
                       block_owners[b] + int'(block_hands[b])));
      end
      if (block_owners[b] == 0 && !block_hands[b]) missing++;
    end
  endtask

  function automatic void pool_headers_count();
    int state;
    pool_unit_list();
    for (int i = 0; i < pool_units; i++) begin
      state = hdr_names(pool_unit[i], u_dram.peek(header_addr(pool_unit[i])), 1'b0);
      if (state < 0) fail($sformatf("header of %s in memory is faulty (%s)", unit_name(pool_unit[i]), hdr_reason));
      if (state == 1) block_owners[block_at[hdr_offset]]++;
    end
  endfunction

  function automatic void pool_where(input int b);
    int count;
    $display("block %h of class %0d:", block_offset[b], block_class[b]);
    if (block_hands[b]) $display("  in the testbench's hands");
    for (int i = 0; i < pool_units; i++) begin
      if (hdr_names(pool_unit[i], u_dram.peek(header_addr(pool_unit[i])), 1'b0) == 1 &&
          hdr_offset == block_offset[b]) begin
        $display("  named by the header of %s", unit_name(pool_unit[i]));
      end
    end
    for (int c = 0; c < Classes; c++) begin
      count = int'(ring_tail[c] - ring_head[c]) & (2 * ring_size(c) - 1);
      for (int i = 0; i < count; i++) begin
        if (ring_word(c, int'(ring_head[c] + RING_PTR_W'(i))) == 32'(block_offset[b])) begin
          $display("  in ring %0d at %h", c, ring_head[c] + RING_PTR_W'(i));
        end
      end
    end
  endfunction

  // The blocks that are in no place, and with `hands` those the testbench holds, go back to the tails of their rings,
  // and so do the classes whose tail is held. Entries are written from the tail on, outside head to tail.
  task automatic pool_return(input bit hands);
    int k;
    int ptr;
    bit changed;
    changed = 1'b0;
    for (int c = 0; c < Classes; c++) begin
      k = 0;
      ptr = int'(ring_tail[c]);
      for (int b = 0; b < block_total; b++) begin
        if (block_class[b] != c || block_owners[b] != 0 || (block_hands[b] && !hands)) continue;
        ring_set(c, ptr + k, 32'(block_offset[b]));
        block_hands[b] = 1'b0;
        block_owners[b] = 1;
        k++;
      end
      if ((int'(ring_tail[c] - ring_head[c]) & (2 * ring_size(c) - 1)) + k > ring_size(c)) begin
        fail($sformatf("testbench: ring %0d can't take %0d more blocks", c, k));
      end
      if (k == 0 && !ring_held[c]) continue;
      ring_tail[c] = ring_tail[c] + RING_PTR_W'(k);
      ring_tail[c] &= RING_PTR_W'(2 * ring_size(c) - 1);
      reg_write(ring_reg(c, 4), 32'(ring_tail[c]));
      ring_held[c] = 1'b0;
      for (int i = 0; i < MaxFails; i++) if (free_fail_on[i] && ring_of(free_fail_addr[i]) == c) free_fail_on[i] = 1'b0;
      stat_returned += k;
      changed = 1'b1;
    end
    if (changed) begin
      frame_quiet();
      wait_idle();
    end
  endtask

  // Quiet point: the block invariant against POOL_LEAK, the pool interrupts against what the master port showed,
  // then the blocks in no place go back to the rings.
  task automatic pool_quiet_steps(input logic [31:0] status);
    int missing;
    int delta;
    logic [31:0] leak;
    pool_scan(missing);

    // a bad entry can be discarded after the status was read, so it is read again
    reg_read(RegIrqStatus, status);
    reg_read(PoolLeakReg, leak);
    delta = int'(leak) - leak_base;
    $display("cycle %0d: pool: POOL_LEAK %0d, %0d since the last return, %0d blocks in no place, %0d POOL_EMPTY",
             cycle, leak, delta, missing, empty_since_check);
    if (missing > delta || delta > missing + pool_slack) begin
      fail($sformatf("%0d blocks in no place, POOL_LEAK counts %0d since the last return (%0d may be named blocks)",
                     missing, delta, pool_slack));
    end
    if (status[7] && !pool_err_need && !pool_err_maybe) fail("POOL_ERR raised with no pool error seen");
    if (!status[7] && pool_err_need) fail("POOL_ERR clear after a ring entry write failed twice or a bad entry");
    if (!pool_small && !pool_faults_seen && (status[6] || empty_since_check != 0)) begin
      fail("POOL_EMPTY raised with a full pool and no fault");
    end
    leak_base += missing;
    pool_return(1'b0);

    // Bad entries that the refills after the return have brought to the front are discarded before the clear.
    pool_scan(missing);
    pool_log_check();
    reg_write(RegIrqStatus, PoolEmptyIrq | PoolErrIrq);
    pool_err_need = 1'b0;
    pool_err_maybe = 1'b0;
    empty_since_check = 0;
    pool_faults_seen = pool_faults_on;
    for (int u = 0; u < NumUnits; u++) begin
      unit_dirty[u] = 1'b0;
      idle_pos[u] = unit_tail[u];
    end
  endtask

  // Every SB with a loss window is read back whole. A window that the read did not close (a read of the faulty
  // header response, or an SB of a bank or plane not in use) leaves the SB's bytes unknown.
  task automatic pool_loss_reads();
    int rnum;
    int count;
    count = 0;
    for (int u = 0; u < NumUnits; u++) begin
      if (!loss_on[u]) continue;
      if ((u < UnitS1 && u / Surf0Sbs != s0_bank) || (u >= UnitVid && vid_range_of(u) != vid_range)) continue;
      current_op = $sformatf("read back %s after POOL_EMPTY", unit_name(u));
      loss_settle[u] = 1'b1;
      read_unit(u, SLV_ID_W'(count % 16), rnum);
      count++;
    end
    wait_all();
    for (int u = 0; u < NumUnits; u++) begin
      if (!loss_on[u]) continue;
      sb_wild(u, unit_tail[u]);
      loss_on[u] = 1'b0;
      loss_settle[u] = 1'b0;
      stat_loss_unknown++;
    end
  endtask

  // REBUILD
  // After a reset, and to start, every block that no good compacted header names goes into its ring in random order.
  // The small pool also gets a bad entry in the middle of ring 1 (a block across 4 KB) and at the end of ring 9 (past
  // the pool), which the block must discard.
  task automatic pool_rebuild_steps();
    int order[0:MaxBlocks-1];
    int count;
    int pick;
    int swap;
    int first;  // first block of class 1, whose page gets the bad entry
    logic [31:0] value;
    current_op = "rebuild the rings";
    stat_rebuilds++;
    for (int b = 0; b < block_total; b++) block_owners[b] = 0;
    pool_headers_count();
    for (int b = 0; b < block_total; b++) begin
      if (block_owners[b] > 1) fail($sformatf("block %h is named by %0d headers", block_offset[b], block_owners[b]));
    end
    bad_count = 0;
    first = -1;
    for (int b = block_total - 1; b >= 0; b--) if (block_class[b] == 1) first = b;
    for (int c = 0; c < Classes; c++) begin
      count = 0;
      for (int b = 0; b < block_total; b++) begin
        if (block_class[b] != c || block_owners[b] != 0 || block_hands[b]) continue;
        order[count] = b;
        count++;
      end
      for (int i = count - 1; i > 0; i--) begin
        pick = $urandom_range(i, 0);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
      for (int i = 0; i < count; i++) ring_set(c, i, 32'(block_offset[order[i]]));
      if (pool_small && (c == 1 || c == 9)) begin
        bad_live[bad_count] = 1'b1;
        bad_class[bad_count] = c;
        bad_ptr[bad_count] = c == 1 ? count / 2 : count;
        bad_word[bad_count] = c == 1 ? {4'd1, 28'(block_offset[first] / 128 * 128 + 126)} :
            {4'd9, 28'(pool_pages * 128 - 32)};
        if (c == 1) ring_set(c, count, ring_word(c, count / 2));
        ring_set(c, bad_ptr[bad_count], bad_word[bad_count]);
        bad_count++;
        count++;
      end
      ring_head[c] = '0;
      ring_tail[c] = RING_PTR_W'(count);
      ring_held[c] = 1'b0;
      reg_write(ring_reg(c, 0), 32'(ring_base(c)));
      reg_write(ring_reg(c, 1), 32'(ring_base(c) >> 32));
      reg_write(ring_reg(c, 2), 32'(ring_log[c]));
      reg_write(ring_reg(c, 3), 32'h0);
      reg_write(ring_reg(c, 4), 32'(count));
    end
    reg_write(PoolBaseReg, 32'(PoolBase >> PAGE_SHIFT));
    reg_write(PoolPagesReg, 32'(pool_pages));
    frame_quiet();
    reg_read(PoolBaseReg, value);
    if (value != 32'(PoolBase >> PAGE_SHIFT)) fail($sformatf("POOL_BASE reads %h", value));
    for (int c = 0; c < Classes; c++) begin
      reg_read(ring_reg(c, 4), value);
      if (value != 32'(ring_tail[c])) fail($sformatf("RING_TAIL(%0d) reads %h after FRAME, %h written", c, value,
                                                     ring_tail[c]));
    end
    reg_write(RegIrqEnable, PoolEmptyIrq);
    leak_base = 0;
    pool_slack = 0;
    for (int i = 0; i < MaxFails; i++) free_fail_on[i] = 1'b0;
    pool_err_need = 1'b0;
    pool_err_maybe = 1'b0;
  endtask

  // GIVING UP AN IMAGE
  // Surface 1 is cleared as the software rules ask: the blocks its headers name go to the testbench, its header
  // buffer is zero-filled through pass-through and INVALIDATE drops it, and only then do the blocks return to the
  // rings.
  task automatic pool_give_up_steps();
    int held;
    int missing;
    current_op = "give up the image of surface 1";
    stat_give_ups++;
    held = 0;
    for (int k = 0; k < Surf1Sbs; k++) begin
      if (hdr_names(UnitS1 + k, u_dram.peek(header_addr(UnitS1 + k)), 1'b0) == 1) begin
        block_hands[block_at[hdr_offset]] = 1'b1;
        held++;
      end
    end
    zero_headers(2, Surf1Sbs);
    wait_write_done(layout_fill);
    for (int k = 0; k < Surf1Sbs; k++) sb_clear(UnitS1 + k);
    reg_write(RegInvalMask, 32'h2);
    reg_write(RegCtrl, 32'h2);
    wait_frame_done();
    wait_idle();
    pool_scan(missing);
    if (missing != 0) fail($sformatf("%0d blocks in no place after the quiet point returned them", missing));
    $display("cycle %0d: pool: %0d blocks of surface 1 in the testbench's hands", cycle, held);
    pool_return(1'b1);
  endtask

  // FAULTS
  // Master errors on old header and refill reads, commit and ring entry writes. The first free of a class whose
  // block a working SB names also fails at its entry, and so does the next write of that entry's row, which is
  // mostly its retry.
  task automatic pool_faults(input bit faults);
    int u;
    logic [ADDR_W-1:0] row;
    u_dram.set_random_read_errors(OldHdrIdLo, RefillId, faults ? 20 : 0, faults ? 40 : 0);
    u_dram.set_random_write_errors(6'h10, FreeId, faults ? 3 : 0, faults ? 30 : 0, 50);
    u_dram.inject_write_error('0, '0, 0);
    pool_faults_on = faults;
    pool_faults_seen = faults;
    if (!faults) u_dram.clear_marks();
    if (!faults) return;
    u = work_unit($urandom_range(tile_work - 1, 0));
    if (hdr_names(u, u_dram.peek(header_addr(u)), 1'b0) != 1) return;
    row = entry_addr(hdr_class, int'(ring_tail[hdr_class]));
    row[BEAT_SHIFT-1:0] = '0;
    u_dram.inject_write_error(row, row + ADDR_W'(BEAT_BYTES), 2);
  endtask

  // TEST: POOL TRAFFIC
  // Random traffic as in tile_traffic on compacted surfaces 0 and 1 (and the video surface in pool_video), which share
  // one pool. Rounds with master errors, resets and a double old header read failure alternate with clean ones, and
  // every quiet point checks the block invariant. Every fourth clean round gives up the image of surface 1.
  task automatic test_pool_traffic();
    int ops;
    bit faults;
    logic [31:0] count;
    if (!$value$plusargs("ops=%d", ops)) ops = 2400;
    for (int k = 0; k < 12; k++) add_work(0, k);
    for (int k = 0; k < 8; k++) add_work(1, k);
    if (video_on) begin
      for (int k = 0; k < 3; k++) add_work(2, k);
      for (int k = 0; k < 3; k++) add_work(2, vid_y_sbs[vid_range] + k);
    end
    for (int k = 0; k < 6; k++) fault_unit[k] = k;
    for (int k = 6; k < FaultUnits; k++) fault_unit[k] = UnitS1 + k - 6;
    u_client.set_backpressure(20, 10);
    rready_base = 20;
    u_dram.set_backpressure(10);
    u_dram.jitter = 40;
    stretch_low = 200;
    stretch_high = 800;
    prefill();
    faults = 1'b0;
    for (int i = 0; i <= ops; i++) begin
      current_op = $sformatf("pool operation %0d", i);
      if (i % PoolRound == 0 || i == ops) begin
        stretch_on = 1'b0;
        u_client.rready_low = rready_base;
        if (i == ops) u_dram.clear_marks();
        quiet_check();

        // master errors in every other round, none at the end
        faults = i < ops && (i / PoolRound) % 2 == 1;
        pool_faults(faults);
        tile_resets = faults;
        if (!faults) tile_rewrite();
        if (i != 0 && i != ops) tile_busy_merge(i / PoolRound);
        if (faults) zero_fill_round(i / PoolRound);
        if (!faults && i != 0 && i != ops && (i / PoolRound) % 4 == 2) begin
          quiet_check();
          pool_give_up();
        end
        if (i == ops) quiet_check();
        if (i == ops) break;
        stretch_on = 1'b1;
        current_op = $sformatf("pool operation %0d", i);
      end
      if (irq) pool_service();
      tile_operation();
      limit_open(12, 16);
    end

    for (int i = 0; i < tile_work; i++) begin
      if (unit_bad[work_unit(i)]) fail($sformatf("%s marked poisoned on a compacted surface", unit_name(work_unit(i))));
    end
    pool_count_save();
    tile_count_save();
    if (set_tile[0] && tile_elim_total[0] != 0) fail("TILE_ELIM(0) counts on a compacted surface");
    for (int s = 0; s < 3; s++) begin
      if (s == 2 && !video_on) continue;
      reg_read(RegCount + 12'(16 * s + 8), count);
      $display("ELIM(%0d) %0d since the last reset", s, count);
    end
    $display("pool: %0d blocks named by new headers, %0d of a larger class than the body needs, %0d POOL_EMPTY events",
             stat_allocs, stat_fallback, stat_empty);
    $display("pool: POOL_LOG named %0d failed allocations and %0d old blocks not freed, %0d bad entries discarded",
             stat_log_empty, stat_log_leak, stat_discards);
    $display("pool: %0d ring entry writes, %0d failed once, %0d failed on the retry too", stat_frees, stat_free_retry,
             stat_free_double);
    $display("pool: %0d refill reads, %0d failed once, %0d failed on the retry too", stat_refills, stat_refill_retry,
             stat_refill_double);
    $display("pool: POOL_LEAK %0d over %0d resets, %0d old headers unread, %0d blocks returned by the testbench",
             leak_total, stat_resets, stat_old_lost, stat_returned);
    $display("pool: %0d ring rebuilds, %0d images given up", stat_rebuilds, stat_give_ups);
    $display("pool: %0d loss windows, %0d read pieces matched with beats lost, %0d rows checked byte by byte",
             stat_loss_windows, stat_loss_reads, stat_loss_bytes);
    $display("pool: %0d SBs read back after POOL_EMPTY, %0d left with unknown bytes", stat_loss_settled,
             stat_loss_unknown);
    $display("faults: %0d old header reads failed, %0d of them on the retry too, %0d commit write errors, %0d resets",
             stat_single_fail, stat_double_fail, stat_wr_errors, stat_resets);

    // a run that reaches none of these has not tested the pool
    if (ops >= 4 * PoolRound) begin
      if (stat_allocs == 0) fail("no compacted header named a block");
      if (stat_free_retry == 0) fail("no ring entry write failed");
      if (stat_refill_retry == 0) fail("no refill read failed");
      if (stat_resets == 0) fail("no reset");
      if (pool_small && stat_fallback == 0) fail("no allocation fell back to a larger class");
      if (pool_small && stat_empty == 0) fail("the pool never ran empty");
      if (pool_small && stat_discards == 0) fail("no bad ring entry was discarded");
    end
  endtask

  `include "dv/tb/tb_hazard_tex.svh"

  // OPERATION PROCESSES
  // The simulator copies a task into every call site, and a test with all its operations inlined compiles for
  // minutes. So the long operations that the tests share run in processes of their own, each compiled once. The
  // task of the old name hands the operation to its process and waits until it has finished. The operations run
  // in zero time between the hand-over and the process, so the tests see the same cycles as before.
  localparam int OpQuietCheck = 0;
  localparam int OpZeroFill = 1;
  localparam int OpBlockReset = 2;
  localparam int OpTileOperation = 3;
  localparam int OpBusyMerge = 4;
  localparam int OpPoolQuiet = 5;
  localparam int OpPoolScan = 6;
  localparam int OpPoolRebuild = 7;
  localparam int OpGiveUp = 8;
  localparam int OpPrefill = 9;
  localparam int OpQueueReads = 10;
  localparam int OpSurface1 = 11;
  localparam int Ops = 12;

  bit [Ops-1:0] op_busy = '0;
  int fill_round;
  int merge_round;
  logic [31:0] quiet_status;
  int scan_missing;
  int queue_count;
  int queue_last;
  int surface1_count;

  task automatic hand_over(input int op);
    if (op_busy[op]) fail($sformatf("testbench: operation %0d handed over while it runs", op));
    op_busy[op] = 1'b1;
    wait (!op_busy[op]);
  endtask

  task automatic quiet_check();
    hand_over(OpQuietCheck);
  endtask

  task automatic zero_fill_round(input int round);
    fill_round = round;
    hand_over(OpZeroFill);
  endtask

  task automatic block_reset();
    hand_over(OpBlockReset);
  endtask

  task automatic tile_operation();
    hand_over(OpTileOperation);
  endtask

  task automatic tile_busy_merge(input int round);
    merge_round = round;
    hand_over(OpBusyMerge);
  endtask

  task automatic pool_quiet(input logic [31:0] status);
    quiet_status = status;
    hand_over(OpPoolQuiet);
  endtask

  task automatic pool_scan(output int missing);
    hand_over(OpPoolScan);
    missing = scan_missing;
  endtask

  task automatic pool_rebuild();
    hand_over(OpPoolRebuild);
  endtask

  task automatic pool_give_up();
    hand_over(OpGiveUp);
  endtask

  task automatic prefill();
    hand_over(OpPrefill);
  endtask

  task automatic queue_reads(input int count, output int last);
    queue_count = count;
    hand_over(OpQueueReads);
    last = queue_last;
  endtask

  task automatic surface1_traffic(input int count);
    surface1_count = count;
    hand_over(OpSurface1);
  endtask

  initial forever begin : quiet_check_process
    wait (op_busy[OpQuietCheck]);
    quiet_check_steps();
    op_busy[OpQuietCheck] = 1'b0;
  end

  initial forever begin : zero_fill_process
    wait (op_busy[OpZeroFill]);
    zero_fill_round_steps(fill_round);
    op_busy[OpZeroFill] = 1'b0;
  end

  initial forever begin : block_reset_process
    wait (op_busy[OpBlockReset]);
    block_reset_steps();
    op_busy[OpBlockReset] = 1'b0;
  end

  initial forever begin : tile_operation_process
    wait (op_busy[OpTileOperation]);
    tile_operation_steps();
    op_busy[OpTileOperation] = 1'b0;
  end

  initial forever begin : busy_merge_process
    wait (op_busy[OpBusyMerge]);
    tile_busy_merge_steps(merge_round);
    op_busy[OpBusyMerge] = 1'b0;
  end

  initial forever begin : pool_quiet_process
    wait (op_busy[OpPoolQuiet]);
    pool_quiet_steps(quiet_status);
    op_busy[OpPoolQuiet] = 1'b0;
  end

  initial forever begin : pool_scan_process
    wait (op_busy[OpPoolScan]);
    pool_scan_steps(scan_missing);
    op_busy[OpPoolScan] = 1'b0;
  end

  initial forever begin : pool_rebuild_process
    wait (op_busy[OpPoolRebuild]);
    pool_rebuild_steps();
    op_busy[OpPoolRebuild] = 1'b0;
  end

  initial forever begin : give_up_process
    wait (op_busy[OpGiveUp]);
    pool_give_up_steps();
    op_busy[OpGiveUp] = 1'b0;
  end

  initial forever begin : prefill_process
    wait (op_busy[OpPrefill]);
    prefill_steps();
    op_busy[OpPrefill] = 1'b0;
  end

  initial forever begin : queue_reads_process
    wait (op_busy[OpQueueReads]);
    queue_reads_steps(queue_count, queue_last);
    op_busy[OpQueueReads] = 1'b0;
  end

  initial forever begin : surface1_process
    wait (op_busy[OpSurface1]);
    surface1_traffic_steps(surface1_count);
    op_busy[OpSurface1] = 1'b0;
  end

  // TEST PROCESSES
  // Each test is a process of its own, so the simulator compiles the tests apart and the build spreads them over
  // its jobs. The main process sets up the surfaces, starts them and checks the result.
  bit test_go = 1'b0;
  bit test_started = 1'b0;
  bit test_done = 1'b0;

  initial begin : run_read_during_write
    wait (test_go);
    if (test_name == "read_during_write") begin
      test_started = 1'b1;
      test_read_during_write();
      test_done = 1'b1;
    end
  end

  initial begin : run_partial_merge_busy
    wait (test_go);
    if (test_name == "partial_merge_busy") begin
      test_started = 1'b1;
      test_partial_merge_busy();
      test_done = 1'b1;
    end
  end

  initial begin : run_slot_pressure
    wait (test_go);
    if (test_name == "slot_pressure") begin
      test_started = 1'b1;
      test_slot_pressure();
      test_done = 1'b1;
    end
  end

  initial begin : run_mixed_id_bursts
    wait (test_go);
    if (test_name == "mixed_id_bursts") begin
      test_started = 1'b1;
      test_mixed_id_bursts();
      test_done = 1'b1;
    end
  end

  initial begin : run_frame_mid_traffic
    wait (test_go);
    if (test_name == "frame_mid_traffic") begin
      test_started = 1'b1;
      test_frame_mid_traffic();
      test_done = 1'b1;
    end
  end

  initial begin : run_random_traffic
    wait (test_go);
    if (test_name == "random_traffic") begin
      test_started = 1'b1;
      test_random_traffic();
      test_done = 1'b1;
    end
  end

  initial begin : run_mshr_waiter
    wait (test_go);
    if (test_name == "mshr_waiter") begin
      test_started = 1'b1;
      test_mshr_waiter();
      test_done = 1'b1;
    end
  end

  initial begin : run_fault_traffic
    wait (test_go);
    if (test_name == "fault_traffic") begin
      test_started = 1'b1;
      test_fault_traffic();
      test_done = 1'b1;
    end
  end

  initial begin : run_video_traffic
    wait (test_go);
    if (test_name == "video_traffic") begin
      test_started = 1'b1;
      test_video_traffic();
      test_done = 1'b1;
    end
  end

  initial begin : run_video_plane_move
    wait (test_go);
    if (test_name == "video_plane_move") begin
      test_started = 1'b1;
      test_video_plane_move();
      test_done = 1'b1;
    end
  end

  initial begin : run_tile_traffic
    wait (test_go);
    if (test_name == "tile_traffic" || test_name == "tile_video") begin
      test_started = 1'b1;
      test_tile_traffic();
      test_done = 1'b1;
    end
  end

  initial begin : run_tile_toggle
    wait (test_go);
    if (test_name == "tile_toggle") begin
      test_started = 1'b1;
      test_tile_toggle();
      test_done = 1'b1;
    end
  end

  initial begin : run_pool_traffic
    wait (test_go);
    if (test_name == "pool_traffic" || test_name == "pool_video" || test_name == "tex_traffic" ||
        test_name == "tex_video") begin
      test_started = 1'b1;
      test_pool_traffic();
      test_done = 1'b1;
    end
  end

  // MAIN
  initial begin
    string value;
    int unsigned number;
    skf_fmt_e video_format;
    if ($value$plusargs("seed=%d", number)) seed = number;
    void'($urandom(seed));
    if ($value$plusargs("test=%s", value)) test_name = value;
    if ($value$plusargs("flip_beat=%d", number)) flip_beat = number;
    if ($test$plusargs("fault_verbose")) fault_verbose = 1'b1;
    if ($test$plusargs("hdr_err_every_read")) hdr_err_on_fetch = 1'b0;
    if (test_name == "") begin
      test_name = "none";
      fail("no +test=NAME given");
    end
    u_dram.set_backpressure(10);
    u_client.set_backpressure(rready_base, 5);

    // The texture tests are the pool tests with the texture client running, and +tex runs it beside any other
    // random test. An idle texture client draws no random numbers and does not reseed them, so the other tests
    // see the same traffic as before the texture port had a client.
    tex_on = test_name == "tex_traffic" || test_name == "tex_video" || $test$plusargs("tex");
    tex_writes_on = tex_on && $test$plusargs("tex_writes");
    if (tex_on) u_tex_client.set_backpressure(tex_rready_base, 5);
    else u_tex_client.seeded = 1'b1;

    current_op = "reset";
    repeat (10) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (2) @(posedge clk);

    video_format = FMT_YUV420_8;
    if ($test$plusargs("video10")) video_format = FMT_YUV420_10;
    if (test_name == "video_traffic" || test_name == "tile_video") video_setup(video_format, 2);
    if (test_name == "video_plane_move") video_setup(video_format, 3);
    if (test_name == "pool_video" || test_name == "tex_video") video_setup(video_format, 2);
    if (test_name == "tile_traffic" || test_name == "tile_video" || test_name == "tile_toggle") begin
      set_tile[0] = 1'b1;
      set_tile[2] = $test$plusargs("tile_r8");
      set_tile[3] = video_on;
      for (int set = 0; set < 4; set++) set_tile_next[set] = set_tile[set];
    end

    // Surface 0 of pool_video and tex_video also has tile_elim written, which compact makes ineffective.
    if (test_name == "pool_traffic" || test_name == "pool_video" || test_name == "tex_traffic" ||
        test_name == "tex_video") begin
      pool_on = 1'b1;
      pool_small = $test$plusargs("small_pool");
      set_compact[0] = 1'b1;
      set_compact[2] = 1'b1;
      set_compact[3] = video_on;
      set_tile[0] = test_name == "pool_video" || test_name == "tex_video";
      set_tile_next[0] = set_tile[0];
      pool_carve();
    end

    current_op = "program surfaces";
    if (pool_on) pool_rebuild();
    program_surface(0, 0);
    program_surface(1, 2);
    if (video_on) program_surface(2, 3);
    frame_quiet();
    dram_surfaces();

    test_go = 1'b1;
    @(posedge clk);
    if (!test_started) fail({"unknown test ", test_name});
    wait (test_done);

    final_check();
    if (tex_on) tex_report();
    finished = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
