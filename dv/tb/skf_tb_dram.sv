module skf_tb_dram
  import skf_pkg::*;
  import skf_tb_pkg::*;
#(
  parameter type req_t = skf_pkg::skf_axi_mst_req_t,
  parameter type rsp_t = skf_pkg::skf_axi_mst_rsp_t,
  parameter int unsigned IdWidth = skf_pkg::MST_ID_W,
  parameter int unsigned NumPages = 4096,  // power of two
  parameter int unsigned Salt = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] cycle_i,
  input  req_t        req_i,
  output rsp_t        rsp_o
);

  localparam int unsigned PageBeats = (1 << PAGE_SHIFT) / BEAT_BYTES;
  localparam int unsigned NumBeats = NumPages * PageBeats;
  localparam int unsigned HashSize = 2 * NumPages;
  localparam int unsigned MaxReads = 64;
  localparam int unsigned MaxWrites = 64;
  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned MaxRegions = 64;
  localparam int unsigned MaxSb = 4096;  // SBs tracked per surface

  localparam int KindNone = 0;
  localparam int KindHdr = 1;
  localparam int KindBody = 2;
  localparam int KindSig = 3;

  // SETTINGS
  int unsigned seed;
  int unsigned latency = 60;
  int unsigned jitter = 0;  // extra random latency per transaction
  int unsigned bp_ar = 0;  // percent of cycles a channel is held
  int unsigned bp_aw = 0;
  int unsigned bp_w = 0;
  int unsigned bp_r = 0;
  int unsigned bp_b = 0;
  int unsigned ar_gap = 0;  // least cycles from one AR or AW handshake to the next
  int unsigned aw_gap = 0;
  bit hl_fatal = 1'b1;  // header-last violation fails the run
  bit hl_allow_poison = 1'b0;  // a header that fails its check code may precede the body
  bit live_check = 1'b1;  // a commit write into a byte that the header in memory makes live fails the run

  // ERROR INJECTION
  bit err_on = 1'b0;
  logic [ADDR_W-1:0] err_lo;
  logic [ADDR_W-1:0] err_hi;
  logic [1:0] err_resp;

  // INJECTED WRITE ERRORS
  int unsigned inject_left = 0;  // bursts still to answer with SLVERR
  logic [ADDR_W-1:0] inject_lo;
  logic [ADDR_W-1:0] inject_hi;
  bit inject_store = 1'b0;  // injected write errors still store their beats

  // INJECTED READ ERRORS
  int unsigned inject_rd_left = 0;  // bursts still to answer with SLVERR on every beat
  logic [ADDR_W-1:0] inject_rd_lo;
  logic [ADDR_W-1:0] inject_rd_hi;

  // RANDOM ERRORS BY ID
  // Reads with an ID in [rand_rd_id_lo, rand_rd_id_hi] fail at rand_rd_pct, and a failed read marks its
  // address at rand_again_pct so that the next read of it with such an ID fails too. Marks can also be set
  // directly. Writes with an ID in [rand_wr_id_lo, rand_wr_id_hi] fail at rand_wr_pct, a header beat that fails
  // its check code at rand_poison_pct, and a failed write keeps its beats at rand_store_pct.
  localparam int unsigned MaxMarks = 16;
  int unsigned rand_rd_pct = 0;
  int unsigned rand_again_pct = 0;
  logic [IdWidth-1:0] rand_rd_id_lo = '1;
  logic [IdWidth-1:0] rand_rd_id_hi = '0;
  int unsigned rand_wr_pct = 0;
  int unsigned rand_poison_pct = 0;
  int unsigned rand_store_pct = 50;
  logic [IdWidth-1:0] rand_wr_id_lo = '1;
  logic [IdWidth-1:0] rand_wr_id_hi = '0;
  logic [ADDR_W-1:0] mark_addr[0:MaxMarks-1];
  int unsigned mark_left[0:MaxMarks-1];
  int unsigned rand_rd_errors = 0;
  logic [IdWidth-1:0] rand_refill_id = '1;  // reads of this ID fail at rand_refill_pct, never marked again
  int unsigned rand_refill_pct = 0;
  int unsigned rand_refill_errors = 0;
  int unsigned rand_wr_errors = 0;
  int unsigned rand_poison_errors = 0;

  // RESET CUT AT A COMMIT
  // Writes into the cut ranges are counted; the cut fires at the B that reaches cut_writes, or holds the
  // first AW in the ranges when cut_writes is 0. Like the reset trigger, AW then stays low until reset.
  localparam int unsigned MaxCutRanges = 4;
  bit cut_on = 1'b0;
  int unsigned cut_writes = 0;
  int unsigned cut_seen = 0;
  logic [ADDR_W-1:0] cut_lo[0:MaxCutRanges-1];
  logic [ADDR_W-1:0] cut_hi[0:MaxCutRanges-1];
  int cut_ranges = 0;

  // RESET TRIGGER
  // Once a write B in the range has been given, AW stays low until the block is reset.
  bit trigger_armed = 1'b0;
  bit trigger_fired = 1'b0;
  logic [ADDR_W-1:0] trigger_lo;
  logic [ADDR_W-1:0] trigger_hi;

  // FAILURE REPORT
  bit failed = 1'b0;
  string fail_msg = "";
  int unsigned hl_violations = 0;
  int unsigned live_violations = 0;
  int unsigned headers_checked = 0;  // headers judged by the header-last check, and partial commits among them
  int unsigned partial_headers = 0;
  int unsigned live_beats = 0;  // commit beats compared with the live bytes of a header in memory
  int unsigned image_parse_errors = 0;
  int unsigned image_errors_shown = 10;  // +image_errors=N
  logic [ADDR_W-1:0] watch_beat = '1;  // +watch_beat=ADDR lists every write beat there

  // SPARSE MEMORY
  bit [DATA_W-1:0] mem[0:NumBeats-1];
  bit written[0:NumBeats-1];
  bit listed[0:NumBeats-1];
  int unsigned write_count[0:NumBeats-1];
  int unsigned burst_count[0:NumBeats-1];  // write bursts whose first beat is here
  bit [PAGE_W-1:0] page_tag[0:NumPages-1];
  int page_used = 0;
  int hash_slot[0:HashSize-1];  // page index + 1, 0 when empty
  longint unsigned total_write_beats = 0;

  // REGIONS FOR IMAGE CHECKS
  logic [ADDR_W-1:0] region_lo[0:MaxRegions-1];
  logic [ADDR_W-1:0] region_hi[0:MaxRegions-1];
  int region_count = 0;

  // SURFACES FOR HEADER-LAST TRACKING
  bit surf_enable[0:NUM_SURF-1];
  int unsigned surf_shift[0:NUM_SURF-1];  // log2 of the SB size, of the Y plane on a video surface
  int unsigned surf_uv_shift[0:NUM_SURF-1];
  int unsigned surf_count[0:NUM_SURF-1];  // headers, both planes
  int unsigned surf_split[0:NUM_SURF-1];  // first UV header index
  logic [ADDR_W-1:0] surf_uv_body[0:NUM_SURF-1];  // body offset of the UV plane
  logic [ADDR_W-1:0] surf_hdr[0:NUM_SURF-1];
  logic [ADDR_W-1:0] surf_body[0:NUM_SURF-1];
  logic [ADDR_W-1:0] surf_sig[0:NUM_SURF-1];
  logic [2:0] surf_fmt[0:NUM_SURF-1];
  bit surf_tile_elim[0:NUM_SURF-1];  // three regions of S bytes in a body slot
  bit surf_compact[0:NUM_SURF-1];  // bodies in pool blocks, no body buffer

  int hl_outstanding[0:NUM_SURF*MaxSb-1];
  bit [SIG_BEATS-1:0] hl_sig_done[0:NUM_SURF*MaxSb-1];
  bit [SB_BEATS_MAX-1:0] hl_body_done0[0:NUM_SURF*MaxSb-1];
  bit [SB_BEATS_MAX-1:0] hl_body_done1[0:NUM_SURF*MaxSb-1];
  longint signed body_last_cycle[0:NUM_SURF*MaxSb-1];
  bit hdr_aw_checked;
  int hl_aw_late;  // 1 beats unanswered, 2 signatures incomplete, at the header AW not yet accepted
  int unsigned poisoned_headers = 0;
  logic [DATA_W-1:0] hl_old_hdr;  // header that the header being written replaces

  // Body bytes of an SB whose write returned OKAY, per region and beat, kept until the SB's next header
  localparam int unsigned HlbEntries = 64;
  localparam int unsigned HlbBeats = 3 * SB_BEATS_MAX;
  int hlb_slot[0:HlbEntries-1];  // SB slot + 1, 0 when free
  longint unsigned hlb_stamp[0:HlbEntries-1];
  logic [STRB_W-1:0] hlb_strb[0:HlbEntries*HlbBeats-1];
  int unsigned hlb_evictions = 0;

  // BODY POOL
  // The pool and the class rings as the last FRAME applied them. Every pool beat keeps the header slot that
  // names it, so a commit write into a named block fails at its W beat. The blocks seen in a ring or a header
  // since the pool was set form the universe that the block invariant counts.
  localparam int unsigned PoolPagesMax = 512;
  localparam int unsigned PoolBeatsMax = PoolPagesMax * PageBeats;
  localparam int unsigned MaxBlocks = 16384;
  localparam int unsigned MaxHeld = 256;

  bit pool_on;
  logic [PAGE_W-1:0] pool_page;
  int unsigned pool_pages;
  logic [ADDR_W-1:0] ring_base[0:NUM_CLASSES-1];
  int unsigned ring_log[0:NUM_CLASSES-1];  // 0 while the class is off
  logic [RING_PTR_W-1:0] ring_head[0:NUM_CLASSES-1];  // live pointers, read by the testbench before a check
  logic [RING_PTR_W-1:0] ring_tail[0:NUM_CLASSES-1];
  int pool_owner[0:PoolBeatsMax-1];  // header slot + 1 that names the beat, 0 for none
  int pool_reads[0:PoolBeatsMax-1];  // reads in flight over the beat, pass-through reads aside
  bit pool_done[0:PoolBeatsMax-1];  // a commit write of the beat returned OKAY since it was last named
  int named_first[0:NUM_SURF*MaxSb-1];  // first beat of the block a header names, -1 for none
  int named_class[0:NUM_SURF*MaxSb-1];
  int unsigned pool_violations = 0;
  bit pool_stale = 1'b0;  // surfaces or pool changed since the header slots were last taken from memory
  int unsigned ring_classes = NUM_CLASSES;  // a variable bound keeps the loops over the rings rolled
  int unsigned pool_beats_checked = 0;  // commit beats checked against the headers and reads in flight

  // universe of blocks, and the blocks in software's hands
  int block_first[0:MaxBlocks-1];
  int block_class_of[0:MaxBlocks-1];
  int block_places[0:MaxBlocks-1];
  int block_count;
  int block_at[0:PoolBeatsMax-1];  // block index + 1 of the block that starts at the beat
  int block_cover[0:PoolBeatsMax-1];  // block index + 1 of the block over the beat
  int held_first[0:MaxHeld-1];
  int held_class[0:MaxHeld-1];
  int held_count = 0;

  // Kind of buffer of an address; surface, SB, body half or region and beat index go to the cls_ variables.
  int cls_surf;
  int cls_sb;
  int cls_half;
  int cls_beat;

  // READ TABLE
  bit rd_busy[0:MaxReads-1];
  logic [IdWidth-1:0] rd_id[0:MaxReads-1];
  logic [ADDR_W-1:0] rd_addr[0:MaxReads-1];
  logic [7:0] rd_len[0:MaxReads-1];
  logic [2:0] rd_size[0:MaxReads-1];
  logic [1:0] rd_burst[0:MaxReads-1];
  longint unsigned rd_time[0:MaxReads-1];
  longint unsigned rd_seq[0:MaxReads-1];
  int rd_beat[0:MaxReads-1];
  bit rd_inject[0:MaxReads-1];
  int rd_fifo[0:NumIds*MaxReads-1];
  int rd_fifo_head[0:NumIds-1];
  int rd_fifo_count[0:NumIds-1];
  int rd_used;
  int r_active;

  // WRITE TABLE
  bit wr_busy[0:MaxWrites-1];
  logic [IdWidth-1:0] wr_id[0:MaxWrites-1];
  logic [ADDR_W-1:0] wr_addr[0:MaxWrites-1];
  logic [7:0] wr_len[0:MaxWrites-1];
  logic [2:0] wr_size[0:MaxWrites-1];
  logic [1:0] wr_burst[0:MaxWrites-1];
  longint unsigned wr_time[0:MaxWrites-1];
  bit wr_data_done[0:MaxWrites-1];
  bit wr_error[0:MaxWrites-1];
  bit wr_inject[0:MaxWrites-1];
  bit wr_store[0:MaxWrites-1];  // an injected error still stores the beats
  int wr_beat[0:MaxWrites-1];
  int wr_hl_late[0:MaxWrites-1];
  logic [STRB_W-1:0] wr_strb[0:MaxWrites*256-1];  // WSTRB of every beat, for the byte tracking at B
  int wr_fifo[0:NumIds*MaxWrites-1];
  int wr_fifo_head[0:NumIds-1];
  int wr_fifo_count[0:NumIds-1];
  int w_order[0:MaxWrites-1];
  int w_order_head;
  int w_order_count;
  int wr_used;
  int b_active;

  longint unsigned seq_next;
  longint unsigned ar_open_at = 0;
  longint unsigned aw_open_at = 0;
  bit seeded = 1'b0;
  bit wr_in_reset = 1'b0;
  bit rd_in_reset = 1'b0;

  rsp_t rsp_q;

  assign rsp_o = rsp_q;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("dram_latency=%d", latency)) begin
    end
    if ($value$plusargs("dram_jitter=%d", jitter)) begin
    end
    if ($value$plusargs("image_errors=%d", image_errors_shown)) begin
    end
    if ($value$plusargs("watch_beat=%h", watch_beat)) begin
    end
    if ($value$plusargs("dram_bp=%d", bp_ar)) begin
      bp_aw = bp_ar;
      bp_w  = bp_ar;
      bp_r  = bp_ar;
      bp_b  = bp_ar;
    end
    for (int i = 0; i < HashSize; i++) hash_slot[i] = 0;
    for (int s = 0; s < NUM_SURF; s++) begin
      surf_enable[s]  = 1'b0;
      surf_compact[s] = 1'b0;
    end
    pool_clear();
    for (int i = 0; i < NUM_SURF * MaxSb; i++) body_last_cycle[i] = -1;
    for (int i = 0; i < MaxMarks; i++) mark_left[i] = 0;
    clear_writes();
    clear_reads();
  end

  // FAILURES
  function automatic void fail(input string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
    end
    $display("%m: cycle %0d: %s", cycle_i, msg);
  endfunction

  // PAGE TABLE
  function automatic int unsigned page_hash(input logic [PAGE_W-1:0] page);
    logic [31:0] mix;
    mix = 32'(page) ^ 32'(page >> 13) * 32'h9E37_79B1;
    return (mix ^ (mix >> 16)) & (HashSize - 1);
  endfunction

  function automatic int page_find(input logic [ADDR_W-1:0] addr, input bit alloc);
    logic [PAGE_W-1:0] page;
    int unsigned slot;
    page = addr[ADDR_W-1:PAGE_SHIFT];
    slot = page_hash(page);
    for (int probe = 0; probe < HashSize; probe++) begin
      if (hash_slot[slot] == 0) begin
        if (!alloc) return -1;
        if (page_used == NumPages) begin
          fail($sformatf("DRAM model is out of pages at address %h", addr));
          return -1;
        end
        page_tag[page_used] = page;
        for (int b = 0; b < PageBeats; b++) begin
          mem[page_used*PageBeats+b] = '0;
          written[page_used*PageBeats+b] = 1'b0;
          listed[page_used*PageBeats+b] = 1'b0;
          write_count[page_used*PageBeats+b] = 0;
          burst_count[page_used*PageBeats+b] = 0;
        end
        page_used++;
        hash_slot[slot] = page_used;
        return page_used - 1;
      end
      if (page_tag[hash_slot[slot]-1] == page) return hash_slot[slot] - 1;
      slot = (slot + 1) & (HashSize - 1);
    end
    return -1;
  endfunction

  function automatic int beat_index(input logic [ADDR_W-1:0] addr, input bit alloc);
    int page;
    page = page_find(addr, alloc);
    if (page < 0) return -1;
    return page * PageBeats + int'(addr[PAGE_SHIFT-1:BEAT_SHIFT]);
  endfunction

  function automatic logic [DATA_W-1:0] peek(input logic [ADDR_W-1:0] addr);
    int index;
    index = beat_index(addr, 1'b0);
    if (index < 0) return '0;
    return mem[index];
  endfunction

  function automatic void poke(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    int index;
    index = beat_index(addr, 1'b1);
    if (index < 0) return;
    mem[index] = data;
    written[index] = 1'b1;
    if (!pool_stale && classify(addr) == KindHdr && surf_compact[cls_surf]) pool_name(cls_surf, cls_sb);
  endfunction

  function automatic void store(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                                input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] mask;
    int index;
    index = beat_index(addr, 1'b1);
    if (index < 0) return;
    for (int b = 0; b < STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    mem[index] = (mem[index] & ~mask) | (data & mask);
    if (strb != '0) written[index] = 1'b1;
    write_count[index]++;
    total_write_beats++;
  endfunction

  // REGIONS AND COUNTERS
  function automatic void add_region(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi);
    if (region_count == MaxRegions) begin
      fail("too many regions");
      return;
    end
    region_lo[region_count] = lo;
    region_hi[region_count] = hi;
    region_count++;
  endfunction

  function automatic bit in_region(input logic [ADDR_W-1:0] addr);
    for (int r = 0; r < region_count; r++) begin
      if (addr >= region_lo[r] && addr < region_hi[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The next image check covers only these windows of the regions, when any are set.
  localparam int unsigned MaxWindows = 4;
  logic [ADDR_W-1:0] window_lo[0:MaxWindows-1];
  logic [ADDR_W-1:0] window_hi[0:MaxWindows-1];
  int window_count = 0;

  function automatic bit in_window(input logic [ADDR_W-1:0] addr);
    if (window_count == 0) return 1'b1;
    for (int w = 0; w < window_count; w++) begin
      if (addr >= window_lo[w] && addr < window_hi[w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void count_reset();
    for (int i = 0; i < page_used * PageBeats; i++) begin
      write_count[i] = 0;
      burst_count[i] = 0;
    end
  endfunction

  // Write beats, or write bursts by their first beat, in [lo, hi) since count_reset
  function automatic longint unsigned count_range(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                                  input bit bursts);
    longint unsigned total;
    logic [ADDR_W-1:0] addr;
    total = 0;
    for (int p = 0; p < page_used; p++) begin
      for (int b = 0; b < PageBeats; b++) begin
        addr = {page_tag[p], PAGE_SHIFT'(b * BEAT_BYTES)};
        if (addr >= lo && addr < hi) total += bursts ? burst_count[p*PageBeats+b] : write_count[p*PageBeats+b];
      end
    end
    return total;
  endfunction

  // IMAGE COMPARE
  // Returns the number of differences, or -1 when the file can't be read.
  function automatic int check_image(input string path);
    int fd;
    int fields;
    int index;
    int line_number;
    string line;
    logic [63:0] addr;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] value;
    logic [ADDR_W-1:0] beat;
    bit page_in;
    int errors;
    errors = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("%m: can't open image %s", path);
      return -1;
    end
    for (int i = 0; i < page_used * PageBeats; i++) listed[i] = 1'b0;

    // listed beats
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      fields = 0;
      for (int i = 0; i < line.len(); i++) begin
        if ((i == 0 || line[i - 1] == " ") && line[i] != " " && line[i] != "\n") fields++;
      end
      if (fields == 0) continue;
      for (int i = 0; i < line.len(); i++) begin
        if (!(line[i] == " " || line[i] == "\n" || line[i] == 8'd13 ||
              (line[i] >= "0" && line[i] <= "9") ||
              (line[i] >= "a" && line[i] <= "f"))) fields = 0;
      end
      if (fields == 2) fields = $sscanf(line, "%h %h", addr, data);
      if (fields != 2 || addr[4:0] != 0 || addr >> ADDR_W != 0) begin
        $display("%m: %s line %0d not parsed: %s", path, line_number, line);
        image_parse_errors++;
        errors++;
        continue;
      end
      index = beat_index(addr[ADDR_W-1:0], 1'b0);
      value = index < 0 ? '0 : mem[index];
      if (value !== data) begin
        if (errors < image_errors_shown) begin
          $display("%m: image mismatch at %h\n  expected %h\n  seen     %h", addr, data, value);
        end
        errors++;
      end
      if (index >= 0) listed[index] = 1'b1;
    end
    $fclose(fd);

    // unlisted beats inside the regions
    for (int p = 0; p < page_used; p++) begin
      page_in = 1'b0;
      for (int r = 0; r < region_count; r++) begin
        if ({page_tag[p], 12'hFFF} >= region_lo[r] && {page_tag[p], 12'h000} < region_hi[r]) page_in = 1'b1;
      end
      if (!page_in) continue;
      for (int b = 0; b < PageBeats; b++) begin
        index = p * PageBeats + b;
        beat  = {page_tag[p], PAGE_SHIFT'(b * BEAT_BYTES)};
        if (!listed[index] && (written[index] || mem[index] != '0) && in_region(beat) && in_window(beat)) begin
          if (errors < image_errors_shown) begin
            $display("%m: beat %h (written %0d) is missing from the image\n  seen %h", beat, written[index],
                     mem[index]);
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // SURFACES
  function automatic void set_surface(input int s, input bit enable, input logic [2:0] format,
                                      input int unsigned pages, input logic [ADDR_W-1:0] hdr,
                                      input logic [ADDR_W-1:0] body, input logic [ADDR_W-1:0] sig,
                                      input int unsigned plane = 0, input bit tile_elim = 1'b0,
                                      input bit compact = 1'b0);
    skf_sb_fmt_t luma;
    skf_sb_fmt_t chroma;
    int unsigned y_pages;
    luma.format = skf_fmt_e'(format);
    luma.plane = 1'b0;
    chroma.format = skf_fmt_e'(format);
    chroma.plane = fmt_video(luma.format);
    y_pages = fmt_video(luma.format) && plane < pages ? plane : pages;
    surf_enable[s] = enable;
    surf_fmt[s] = format;
    surf_tile_elim[s] = tile_elim && !compact;
    surf_compact[s] = compact;
    surf_shift[s] = sb_shift(luma);
    surf_uv_shift[s] = sb_shift(chroma);
    surf_split[s] = (y_pages << PAGE_SHIFT) >> surf_shift[s];
    if (surf_split[s] > MaxSb) surf_split[s] = MaxSb;
    surf_count[s] = surf_split[s] + (((pages - y_pages) << PAGE_SHIFT) >> surf_uv_shift[s]);
    if (surf_count[s] > MaxSb) surf_count[s] = MaxSb;
    surf_uv_body[s] = ADDR_W'(y_pages) * ADDR_W'(regions_of(s)) << PAGE_SHIFT;
    surf_hdr[s] = hdr;
    surf_body[s] = body;
    surf_sig[s] = sig;
    pool_stale = 1'b1;
  endfunction

  function automatic int unsigned regions_of(input int s);
    return surf_tile_elim[s] ? 3 : 2;
  endfunction

  function automatic int unsigned sb_shift_of(input int s, input int sb);
    return sb >= int'(surf_split[s]) ? surf_uv_shift[s] : surf_shift[s];
  endfunction

  function automatic bit classify_slot(input logic [ADDR_W-1:0] offset, input int unsigned shift,
                                       input int unsigned regions, input int unsigned slots, input int first);
    logic [ADDR_W-1:0] slot;
    logic [ADDR_W-1:0] rest;
    slot = (offset >> shift) / ADDR_W'(regions);
    if (slot >= ADDR_W'(slots)) return 1'b0;
    rest = offset - ((slot * ADDR_W'(regions)) << shift);
    cls_sb = first + int'(slot);
    cls_half = int'(rest >> shift);
    cls_beat = int'((rest & ((ADDR_W'(1) << shift) - 1)) >> BEAT_SHIFT);
    return 1'b1;
  endfunction

  function automatic int classify(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    int s;
    cls_half = 0;
    cls_beat = 0;
    for (s = 0; s < NUM_SURF; s++) begin
      cls_surf = s;
      if (!surf_enable[s]) continue;
      offset = addr - surf_hdr[s];
      if (addr >= surf_hdr[s] && (offset >> 5) < surf_count[s]) begin
        cls_sb = int'(offset >> 5);
        return KindHdr;
      end
      offset = addr - surf_sig[s];
      if (addr >= surf_sig[s] && (offset >> 6) < surf_count[s]) begin
        cls_sb   = int'(offset >> 6);
        cls_beat = int'(offset[5]);
        return KindSig;
      end
      if (surf_compact[s]) continue;
      offset = addr - surf_body[s];
      if (addr >= surf_body[s] && offset < surf_uv_body[s] &&
          classify_slot(offset, surf_shift[s], regions_of(s), surf_split[s], 0)) begin
        return KindBody;
      end
      offset = offset - surf_uv_body[s];
      if (addr >= surf_body[s] + surf_uv_body[s] &&
          classify_slot(offset, surf_uv_shift[s], regions_of(s), surf_count[s] - surf_split[s],
                        int'(surf_split[s]))) begin
        return KindBody;
      end
    end
    cls_surf = 0;
    cls_sb   = 0;
    cls_half = 0;
    cls_beat = 0;
    return KindNone;
  endfunction

  function automatic void hl_clear();
    for (int i = 0; i < NUM_SURF * MaxSb; i++) begin
      hl_outstanding[i] = 0;
      hl_sig_done[i]   = '0;
      hl_body_done0[i] = '0;
      hl_body_done1[i] = '0;
    end
    for (int e = 0; e < HlbEntries; e++) hlb_slot[e] = 0;
    hdr_aw_checked = 1'b0;
  endfunction

  function automatic void hl_violation(input string msg);
    hl_violations++;
    if (hl_fatal) fail({"header-last: ", msg});
    else $display("%m: cycle %0d: header-last (expected): %s", cycle_i, msg);
  endfunction

  // Header AW seen while an earlier write of the SB is open. hl_aw_late bit 0 marks beats unanswered and bit 1
  // signatures incomplete, for the header data to judge: with poison allowed, and on a tile_elim surface, where a
  // partial commit writes only the signature beats of its changed tiles.
  function automatic void hl_check_aw(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    int s;
    int sb;
    int slot;
    for (int i = 0; i <= int'(len); i++) begin
      if (classify(beat_addr(addr, len, size, burst, i)) != KindHdr) continue;
      s = cls_surf;
      sb = cls_sb;
      slot = s * MaxSb + sb;
      if (hl_outstanding[slot] != 0 && hl_allow_poison) begin
        hl_aw_late |= 1;
      end else if (hl_outstanding[slot] != 0) begin
        hl_violation($sformatf("header AW of surface %0d SB %0d with %0d body or signature beats unanswered", s,
                               sb, hl_outstanding[slot]));
      end
      if (hl_sig_done[slot] != '1 && (hl_allow_poison || surf_tile_elim[s])) begin
        hl_aw_late |= 2;
      end else if (hl_sig_done[slot] != '1) begin
        hl_violation($sformatf("header AW of surface %0d SB %0d before its signature writes completed", s, sb));
      end
    end
  endfunction

  // With poison allowed, the header AW checks wait for the data: a header that fails its check code only
  // marks the SB faulty, so it may go out before the body.
  // Bytes under the header check code and the signature bytes of an SB. The loops over them take these variables
  // as bounds, so the simulator keeps them rolled and each check stays small in the build.
  int unsigned check_bytes = 30;
  int unsigned signature_bytes = SIG_BEATS * BEAT_BYTES;

  function automatic logic [15:0] hdr_crc(input logic [DATA_W-1:0] data);
    logic [15:0] crc;
    logic [7:0] value;
    crc = '0;
    for (int i = 0; i < int'(check_bytes); i++) begin
      value = data[8*i+:8];
      crc = crc ^ {value, 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    end
    return crc;
  endfunction

  function automatic bit hdr_check_ok(input logic [DATA_W-1:0] data);
    return hdr_crc(data) == data[240+:16];
  endfunction

  function automatic void hl_header_data(input int entry, input int s, input int sb, input logic [DATA_W-1:0] data);
    if (surf_compact[s] && !hdr_check_ok(data)) begin
      hl_violation($sformatf("header of surface %0d SB %0d fails its check code on a compacted surface", s, sb));
      return;
    end
    if (hl_allow_poison && !hdr_check_ok(data)) begin
      poisoned_headers++;
      return;
    end
    if (wr_hl_late[entry][0]) begin
      hl_violation($sformatf("header AW of surface %0d SB %0d with body or signature beats unanswered", s, sb));
    end
    hl_check_header(s, sb, data, wr_hl_late[entry][1]);
  endfunction

  // POOL CHECKS
  function automatic int class_size(input int block_class);
    case (block_class)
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

  function automatic bit block_good(input longint unsigned offset, input int block_class);
    return block_class <= 9 && (offset % PageBeats) + class_size(block_class) <= PageBeats &&
        offset + class_size(block_class) <= longint'(pool_pages) * PageBeats;
  endfunction

  function automatic void pool_violation(input string msg);
    pool_violations++;
    if (hl_fatal) fail({"pool: ", msg});
    else $display("%m: cycle %0d: pool (expected): %s", cycle_i, msg);
  endfunction

  function automatic void pool_universe_clear();
    for (int b = 0; b < PoolBeatsMax; b++) begin
      block_at[b] = 0;
      block_cover[b] = 0;
    end
    block_count = 0;
  endfunction

  function automatic void pool_clear();
    pool_on = 1'b0;
    pool_pages = 0;
    pool_page = '0;
    for (int c = 0; c < NUM_CLASSES; c++) ring_log[c] = 0;
    for (int b = 0; b < PoolBeatsMax; b++) begin
      pool_owner[b] = 0;
      pool_done[b] = 1'b0;
    end
    for (int i = 0; i < NUM_SURF * MaxSb; i++) named_first[i] = -1;
    pool_universe_clear();
  endfunction

  // A new base page gives up every block the model knew.
  function automatic void set_pool(input logic [PAGE_W-1:0] page, input int unsigned pages);
    if (pages > PoolPagesMax) begin
      fail($sformatf("a pool of %0d pages is more than the memory model tracks (%0d)", pages, PoolPagesMax));
      pages = 0;
    end
    if (page != pool_page || pages == 0) pool_universe_clear();
    pool_on = pages != 0;
    pool_page = page;
    pool_pages = pages;
    pool_stale = 1'b1;
  endfunction

  function automatic void set_ring(input int block_class, input logic [ADDR_W-1:0] base, input int unsigned size_log);
    ring_base[block_class] = base;
    ring_log[block_class] = size_log >= RING_LOG_MIN && size_log <= RING_LOG_MAX ? size_log : 0;
  endfunction

  function automatic int pool_beat(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] start;
    start = ADDR_W'(pool_page) << PAGE_SHIFT;
    if (!pool_on || addr < start || addr - start >= ADDR_W'(pool_pages) << PAGE_SHIFT) return -1;
    return int'((addr - start) >> BEAT_SHIFT);
  endfunction

  // Block of a good compacted compressed header of SB sb, as the format specification places its fields:
  // first beat into found_first and class into found_class.
  int found_first;
  int found_class;
  int found_beats;  // body beats the lengths need

  function automatic bit hdr_names_block(input int s, input int sb, input logic [DATA_W-1:0] data);
    skf_hdr_t header;
    int tile;
    int total;
    logic [31:0] word;
    header = data;
    if (!pool_on || !surf_compact[s] || !hdr_check_ok(data) || header.mode != MODE_COMP || !header.compact ||
        header.layout || hdr_region_of(data) != 0 || header.format != surf_fmt[s] ||
        header.plane != (sb >= int'(surf_split[s])) || header.body_page != pool_page) begin
      return 1'b0;
    end
    tile = (1 << sb_shift_of(s, sb)) / NUM_TILES;
    total = 0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (hdr_len(data, t) == 0 || hdr_len(data, t) > tile) return 1'b0;
      total += hdr_len(data, t);
    end
    word = data[176+:32];
    found_first = int'(word[27:0]);
    found_class = int'(word[31:28]);
    found_beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
    return block_good(longint'(found_first), found_class) && class_size(found_class) >= found_beats;
  endfunction

  // Header slot of SB sb after its header in memory changed.
  function automatic void pool_name(input int s, input int sb);
    int slot;
    int owner;
    slot = s * MaxSb + sb;
    if (named_first[slot] >= 0) begin
      for (int b = named_first[slot]; b < named_first[slot] + class_size(named_class[slot]); b++) begin
        if (pool_owner[b] == slot + 1) begin
          pool_owner[b] = 0;
          pool_done[b]  = 1'b0;
        end
      end
      named_first[slot] = -1;
    end
    if (!surf_enable[s] || sb >= int'(surf_count[s]) ||
        !hdr_names_block(s, sb, peek(surf_hdr[s] + ADDR_W'(32 * sb)))) begin
      return;
    end
    for (int b = found_first; b < found_first + class_size(found_class); b++) begin
      owner = pool_owner[b] - 1;
      if (owner >= 0 && owner != slot) begin
        pool_violation($sformatf("block at offset %h (class %0d) named by the headers of surface %0d SB %0d and surface %0d SB %0d",
                                 found_first, found_class, owner / MaxSb, owner % MaxSb, s, sb));
        break;
      end
      pool_owner[b] = slot + 1;
    end
    named_first[slot] = found_first;
    named_class[slot] = found_class;
  endfunction

  // Every header slot taken afresh from memory. Surface and pool changes only mark the slots stale, and the next
  // write beat or block count takes them here, so that this runs once for a whole FRAME.
  function automatic void pool_rename();
    pool_stale = 1'b0;
    for (int b = 0; b < PoolBeatsMax; b++) pool_owner[b] = 0;
    for (int i = 0; i < NUM_SURF * MaxSb; i++) named_first[i] = -1;
    if (!pool_on) return;
    for (int slot = 0; slot < NUM_SURF * MaxSb; slot++) begin
      if (surf_enable[slot/MaxSb] && surf_compact[slot/MaxSb] && slot % MaxSb < int'(surf_count[slot/MaxSb])) begin
        pool_name(slot / MaxSb, slot % MaxSb);
      end
    end
  endfunction

  // A read opened (step 1) or ended (step -1): the count of every pool beat it covers.
  function automatic void pool_read_count(input int entry, input int step);
    int beat;
    if (!pool_on || (IdWidth == MST_ID_W && rd_id[entry][IdWidth-1-:ID_CLASS_W] == ID_PT)) return;
    for (int i = 0; i <= int'(rd_len[entry]); i++) begin
      beat = pool_beat(beat_addr(rd_addr[entry], rd_len[entry], rd_size[entry], rd_burst[entry], i));
      if (beat >= 0 && (i == 0 || beat != pool_beat(beat_addr(rd_addr[entry], rd_len[entry], rd_size[entry],
                                                                 rd_burst[entry], i - 1)))) begin
        pool_reads[beat] += step;
      end
    end
  endfunction

  // A commit beat into the pool: its block must be named by no header in memory and read by no read in flight.
  function automatic void pool_write_check(input logic [IdWidth-1:0] id, input logic [ADDR_W-1:0] addr,
                                           input logic [STRB_W-1:0] strb);
    int beat;
    int owner;
    if (strb == '0 || (IdWidth == MST_ID_W && id[IdWidth-1-:ID_CLASS_W] == ID_PT)) return;
    beat = pool_beat(addr);
    if (beat < 0) return;
    pool_beats_checked++;
    owner = pool_owner[beat] - 1;
    if (owner >= 0) begin
      pool_violation($sformatf("write at %h (pool beat %h) into a block that the header of surface %0d SB %0d names",
                               addr, beat, owner / MaxSb, owner % MaxSb));
    end
    if (pool_reads[beat] != 0) begin
      pool_violation($sformatf("write at %h (pool beat %h) while %0d reads of it are in flight", addr, beat,
                               pool_reads[beat]));
    end
    pool_done[beat] = 1'b0;
  endfunction

  // Header data of a compacted compressed header: a good block whose body beats have all returned OKAY.
  function automatic void pool_header_check(input int s, input int sb, input logic [DATA_W-1:0] data);
    if (!hdr_names_block(s, sb, data)) begin
      hl_violation($sformatf("header of surface %0d SB %0d is compacted but names no good block of the pool", s, sb));
      return;
    end
    for (int b = 0; b < found_beats; b++) begin
      if (!pool_done[found_first+b]) begin
        hl_violation($sformatf("header of surface %0d SB %0d written before beat %0d of its block at offset %h", s, sb,
                               b, found_first));
        break;
      end
    end
  endfunction

  // BLOCK INVARIANT
  function automatic void pool_hold_clear();
    held_count = 0;
  endfunction

  function automatic void pool_hold(input int first, input int block_class);
    if (held_count == MaxHeld) begin
      fail("too many blocks in software's hands");
      return;
    end
    held_first[held_count] = first;
    held_class[held_count] = block_class;
    held_count++;
  endfunction

  function automatic logic [31:0] ring_word(input int block_class, input int index);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] beat;
    addr = ring_base[block_class] + ADDR_W'(RING_ENTRY_BYTES * index);
    beat = peek({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)});
    return beat[32*addr[4:2]+:32];
  endfunction

  // Block at a place: joins the universe, or is found in it, and with count set adds one place to it.
  function automatic int pool_place(input int first, input int block_class, input bit count);
    int k;
    k = block_at[first] - 1;
    if (k >= 0 && block_class_of[k] != block_class) begin
      $display("%m: block at offset %h is taken as class %0d and as class %0d", first, block_class_of[k], block_class);
      return 1;
    end
    if (k < 0) begin
      if (block_count == MaxBlocks) begin
        fail("the pool holds more blocks than the memory model tracks");
        return 1;
      end
      for (int b = first; b < first + class_size(block_class); b++) begin
        if (block_cover[b] != 0) begin
          $display("%m: block at offset %h (class %0d) overlaps the block at offset %h (class %0d)", first,
                   block_class, block_first[block_cover[b]-1], block_class_of[block_cover[b]-1]);
          return 1;
        end
      end
      k = block_count;
      block_first[k] = first;
      block_class_of[k] = block_class;
      block_places[k] = 0;
      block_count++;
      block_at[first] = k + 1;
      for (int b = first; b < first + class_size(block_class); b++) block_cover[b] = k + 1;
    end
    if (count) block_places[k]++;
    return 0;
  endfunction

  // Every block of the rings between head and tail (ring_head, ring_tail) and of the good compacted headers
  // joins the universe; with count set the held blocks are placed too and each block's places are counted.
  function automatic int pool_gather(input bit count);
    int errors;
    int entries;
    int size;
    logic [RING_PTR_W:0] span;
    logic [31:0] word;
    errors = 0;
    if (pool_stale) pool_rename();
    if (!pool_on) return 0;
    for (int k = 0; k < block_count; k++) block_places[k] = 0;
    for (int c = 0; c < int'(ring_classes); c++) begin
      if (ring_log[c] == 0) continue;
      size = 1 << ring_log[c];
      span = ((RING_PTR_W + 1)'(ring_tail[c]) - (RING_PTR_W + 1)'(ring_head[c])) & ((RING_PTR_W + 1)'(2 * size) - 1);
      entries = int'(span);
      if (entries > size) begin
        $display("%m: ring %0d holds %0d entries between head %h and tail %h, more than its %0d", c, entries,
                 ring_head[c], ring_tail[c], size);
        errors++;
        continue;
      end
      for (int i = 0; i < entries; i++) begin
        word = ring_word(c, (int'(ring_head[c]) + i) % size);
        if (block_good(longint'(word[27:0]), c)) errors += pool_place(int'(word[27:0]), c, count);
      end
    end
    for (int i = 0; i < NUM_SURF * MaxSb; i++) begin
      if (named_first[i] >= 0) errors += pool_place(named_first[i], named_class[i], count);
    end
    if (count) begin
      for (int i = 0; i < held_count; i++) begin
        if (!block_good(longint'(held_first[i]), held_class[i])) begin
          $display("%m: block at offset %h of class %0d in software's hands is not a block of the pool", held_first[i],
                   held_class[i]);
          errors++;
        end else begin
          errors += pool_place(held_first[i], held_class[i], 1'b1);
        end
      end
    end
    return errors;
  endfunction

  // After pool_gather(1): every block of the universe is in exactly one ring, header or software's hands, or
  // counted in POOL_LEAK. Returns the number of errors, each listed.
  function automatic int pool_count(input longint unsigned leak);
    int errors;
    int lost;
    errors = 0;
    lost = 0;
    for (int k = 0; k < block_count; k++) begin
      if (block_places[k] == 0) lost++;
      if (block_places[k] > 1) begin
        $display("%m: block at offset %h (class %0d) is in %0d places", block_first[k], block_class_of[k],
                 block_places[k]);
        errors++;
      end
    end
    if (longint'(lost) != leak) begin
      $display("%m: %0d of %0d blocks are in no ring, header or software's hands, and POOL_LEAK is %0d", lost,
               block_count, leak);
      errors++;
    end
    return errors;
  endfunction

  // LIVE BYTES
  // Header fields by byte, as the format specification places them.
  function automatic int hdr_len(input logic [DATA_W-1:0] data, input int t);
    return int'(data[16+8*t+:8]);
  endfunction

  function automatic int hdr_region_of(input logic [DATA_W-1:0] data);
    return int'({data[236], data[6]});
  endfunction

  function automatic logic [NUM_TILES-1:0] hdr_delta_of(input logic [DATA_W-1:0] data);
    return data[176+:NUM_TILES];
  endfunction

  // A compressed header that the block must take as naming live body bytes of SB sb: no fault under the
  // surface as the memory model knows it.
  function automatic bit hdr_names_body(input int s, input int sb, input logic [DATA_W-1:0] data);
    int tile;
    int region;
    if (!hdr_check_ok(data) || data[1:0] != MODE_COMP || data[238] || surf_compact[s]) return 1'b0;
    if (data[4:2] != surf_fmt[s] || data[7] != (sb >= int'(surf_split[s])) || data[237] != surf_tile_elim[s]) begin
      return 1'b0;
    end
    tile = (1 << sb_shift_of(s, sb)) / NUM_TILES;
    region = hdr_region_of(data);
    if (region == 3 || (region == 2 && !surf_tile_elim[s])) return 1'b0;
    if (!surf_tile_elim[s] && hdr_delta_of(data) != '0) return 1'b0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (hdr_len(data, t) == 0 || hdr_len(data, t) > tile) return 1'b0;
      if (surf_tile_elim[s] && data[192+t] && hdr_len(data, t) != tile) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [STRB_W-1:0] range_strb(input int lo, input int hi, input int beat);
    logic [STRB_W:0] upper;
    logic [STRB_W:0] lower;
    int first;
    int last;
    first = lo > beat * BEAT_BYTES ? lo - beat * BEAT_BYTES : 0;
    last = hi < (beat + 1) * BEAT_BYTES ? hi - beat * BEAT_BYTES : BEAT_BYTES;
    if (first >= last) return '0;
    upper = (STRB_W + 1)'(1) << last;
    lower = (STRB_W + 1)'(1) << first;
    return STRB_W'(upper - lower);
  endfunction

  // Bytes of one body beat in a half or region that a compressed header makes live.
  function automatic logic [STRB_W-1:0] live_strb(input logic [DATA_W-1:0] data, input int region, input int beat);
    logic [STRB_W-1:0] mask;
    int offset;
    int base;
    int where;
    mask = '0;
    offset = 0;
    base = hdr_region_of(data);
    for (int t = 0; t < NUM_TILES; t++) begin
      where = data[237] && data[176+t] ? (base + 1) % 3 : base;
      if (where == region) mask |= range_strb(offset, offset + hdr_len(data, t), beat);
      offset += hdr_len(data, t);
    end
    return mask;
  endfunction

  // BYTES WRITTEN SINCE THE LAST HEADER
  function automatic int hlb_find(input int slot, input bit alloc);
    int victim;
    victim = 0;
    for (int e = 0; e < HlbEntries; e++) if (hlb_slot[e] == slot + 1) return e;
    if (!alloc) return -1;
    for (int e = 0; e < HlbEntries; e++) begin
      if (hlb_slot[e] == 0) begin
        victim = e;
        break;
      end
      if (hlb_stamp[e] < hlb_stamp[victim]) victim = e;
    end
    if (hlb_slot[victim] != 0) hlb_evictions++;
    hlb_slot[victim] = slot + 1;
    for (int b = 0; b < HlbBeats; b++) hlb_strb[victim*HlbBeats+b] = '0;
    return victim;
  endfunction

  function automatic void hlb_mark(input int slot, input int region, input int beat, input logic [STRB_W-1:0] strb);
    int e;
    if (strb == '0) return;
    e = hlb_find(slot, 1'b1);
    hlb_stamp[e] = cycle_i;
    hlb_strb[e*HlbBeats+region*SB_BEATS_MAX+beat] |= strb;
  endfunction

  function automatic logic [CRC_W-1:0] sig_digest(input int s, input int sb);
    logic [CRC_W-1:0] crc;
    logic [DATA_W-1:0] beat;
    crc = '1;
    for (int i = 0; i < int'(signature_bytes); i++) begin
      if (i % BEAT_BYTES == 0) beat = peek(surf_sig[s] + ADDR_W'(64 * sb + i));
      crc = crc ^ CRC_W'(beat[8*(i%BEAT_BYTES)+:8]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Header data: every body byte it makes live must have been answered, and the signatures in memory must
  // match its digest.

  function automatic void hl_check_header(input int s, input int sb, input logic [DATA_W-1:0] data,
                                          input bit sig_late);
    skf_hdr_t header;
    int total;
    int beats;
    int slot;
    int e;
    int sb_beats;
    bit old_live;
    bit partial;
    logic [STRB_W-1:0] need;
    logic [STRB_W-1:0] have;
    logic [CRC_W-1:0] digest;
    bit [SB_BEATS_MAX-1:0] done;
    header = data;
    slot = s * MaxSb + sb;
    sb_beats = (1 << sb_shift_of(s, sb)) / BEAT_BYTES;
    partial = 1'b0;
    headers_checked++;
    if (data[238] != surf_compact[s]) begin
      hl_violation($sformatf("header of surface %0d SB %0d with compacted bit %0d on a surface with compact %0d", s,
                             sb, data[238], surf_compact[s]));
    end else if (header.mode == MODE_COMP && data[238]) begin
      pool_header_check(s, sb, data);
    end else if (header.mode == MODE_COMP && data[237] != surf_tile_elim[s]) begin
      hl_violation($sformatf("header of surface %0d SB %0d with layout bit %0d on a surface with tile_elim %0d", s,
                             sb, data[237], surf_tile_elim[s]));
    end else if (header.mode == MODE_COMP && data[237] && hdr_region_of(data) == 3) begin
      hl_violation($sformatf("header of surface %0d SB %0d written with region 3", s, sb));
    end else if (header.mode == MODE_COMP && data[237]) begin
      old_live = hdr_names_body(s, sb, hl_old_hdr);
      partial = old_live && hdr_region_of(hl_old_hdr) == hdr_region_of(data);
      if (partial) partial_headers++;
      e = hlb_find(slot, 1'b0);
      if (e >= 0 || hlb_evictions == 0) begin
        for (int r = 0; r < 3; r++) begin
          for (int b = 0; b < sb_beats; b++) begin
            need = live_strb(data, r, b) & ~(old_live ? live_strb(hl_old_hdr, r, b) : '0);
            have = e < 0 ? '0 : hlb_strb[e*HlbBeats+r*SB_BEATS_MAX+b];
            if ((need & ~have) != '0) begin
              hl_violation($sformatf("header of surface %0d SB %0d written before bytes %h of beat %0d of region %0d",
                                     s, sb, need & ~have, b, r));
              r = 3;
              break;
            end
          end
        end
      end
    end else if (header.mode == MODE_COMP) begin
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) total += hdr_len(data, t);
      beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
      done  = header.half ? hl_body_done1[slot] : hl_body_done0[slot];
      if (beats > sb_beats) begin
        hl_violation($sformatf("header of surface %0d SB %0d names %0d body beats", s, sb, beats));
      end else begin
        for (int b = 0; b < beats; b++) begin
          if (!done[b]) begin
            hl_violation($sformatf("header of surface %0d SB %0d written before body beat %0d of half %0d", s, sb,
                                   b, header.half));
            break;
          end
        end
      end
    end else if (header.mode != MODE_SOLID) begin
      hl_violation($sformatf("header of surface %0d SB %0d written with mode %0d", s, sb, header.mode));
    end

    // A partial commit sends only the signature beats that hold a changed word.
    if (sig_late && !(partial && hl_sig_done[slot] != '0)) begin
      hl_violation($sformatf("header AW of surface %0d SB %0d before its signature writes completed", s, sb));
    end
    if (header.sig_valid && hdr_check_ok(data)) begin
      digest = header.mode == MODE_SOLID ? data[16+:CRC_W] : data[144+:CRC_W];
      if (sig_digest(s, sb) != digest) begin
        hl_violation($sformatf("header of surface %0d SB %0d carries digest %h, its signatures in memory %h", s, sb,
                               digest, sig_digest(s, sb)));
      end
    end
    hl_sig_done[slot]   = '0;
    hl_body_done0[slot] = '0;
    hl_body_done1[slot] = '0;
    e = hlb_find(slot, 1'b0);
    if (e >= 0) hlb_slot[e] = 0;
  endfunction

  // A commit write of a body byte that the header in memory makes live. Pass-through writes of the block are
  // software's own.
  function automatic void live_write_check(input logic [IdWidth-1:0] id, input logic [ADDR_W-1:0] addr,
                                           input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] header;
    logic [STRB_W-1:0] live;
    int s;
    int sb;
    int region;
    int beat;
    if (!live_check || strb == '0 || (IdWidth == MST_ID_W && id[IdWidth-1-:ID_CLASS_W] == ID_PT)) return;
    if (classify(addr) != KindBody) return;
    s = cls_surf;
    sb = cls_sb;
    region = cls_half;
    beat = cls_beat;
    header = peek(surf_hdr[s] + ADDR_W'(32 * sb));
    if (!hdr_names_body(s, sb, header)) return;
    live_beats++;
    live = live_strb(header, region, beat) & strb;
    if (live != '0) begin
      live_violations++;
      if (hl_fatal) begin
        fail($sformatf("write at %h (surface %0d SB %0d, region %0d beat %0d) strobes live bytes %h", addr, s, sb,
                       region, beat, live));
      end
    end
  endfunction

  // Body and signature beats of a write, opened at AW and closed at B.
  function automatic void hl_track(input int entry, input bit open, input bit okay);
    logic [ADDR_W-1:0] addr;
    int half;
    int beat;
    int slot;
    int kind;
    for (int i = 0; i <= int'(wr_len[entry]); i++) begin
      addr = beat_addr(wr_addr[entry], wr_len[entry], wr_size[entry], wr_burst[entry], i);
      if (!open && okay && pool_beat(addr) >= 0 && wr_id[entry][IdWidth-1-:ID_CLASS_W] != ID_PT) begin
        pool_done[pool_beat(addr)] = 1'b1;
      end
      kind = classify(addr);
      if (kind != KindBody && kind != KindSig) continue;
      half = cls_half;
      beat = cls_beat;
      slot = cls_surf * MaxSb + cls_sb;
      if (open) begin
        hl_outstanding[slot]++;
      end else begin
        hl_outstanding[slot]--;
        if (okay && kind == KindSig) hl_sig_done[slot][beat] = 1'b1;
        if (okay && kind == KindBody && half == 0) hl_body_done0[slot][beat] = 1'b1;
        if (okay && kind == KindBody && half == 1) hl_body_done1[slot][beat] = 1'b1;
        if (okay && kind == KindBody && i < 256) hlb_mark(slot, half, beat, wr_strb[entry*256+i]);
      end
    end
  endfunction

  function automatic void body_times_reset();
    for (int i = 0; i < NUM_SURF * MaxSb; i++) body_last_cycle[i] = -1;
  endfunction

  // PROTOCOL CHECKS
  function automatic void check_ax(input string channel, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                   input logic [2:0] size, input logic [1:0] burst);
    logic [ADDR_W-1:0] last;
    if (size > BEAT_SHIFT) fail($sformatf("%s size %0d wider than the bus", channel, size));
    if (burst == 2'b11) fail($sformatf("%s reserved burst type", channel));
    if (burst == BURST_WRAP) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) fail($sformatf("%s WRAP length %0d", channel, len));
      if ((addr & ((ADDR_W'(1) << size) - 1)) != 0) fail($sformatf("%s unaligned WRAP at %h", channel, addr));
    end
    if (burst == BURST_INCR) begin
      last = beat_addr(addr, len, size, burst, int'(len));
      if (last[ADDR_W-1:PAGE_SHIFT] != addr[ADDR_W-1:PAGE_SHIFT]) begin
        fail($sformatf("%s burst at %h length %0d crosses 4 KB", channel, addr, len));
      end
    end
  endfunction

  // CHANNEL STATE
  function automatic void clear_writes();
    for (int i = 0; i < MaxWrites; i++) wr_busy[i] = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      wr_fifo_head[i]  = 0;
      wr_fifo_count[i] = 0;
    end
    wr_used = 0;
    b_active = -1;
    w_order_head = 0;
    w_order_count = 0;
    trigger_fired = 1'b0;
    hl_clear();
  endfunction

  function automatic void clear_reads();
    for (int i = 0; i < MaxReads; i++) rd_busy[i] = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      rd_fifo_head[i]  = 0;
      rd_fifo_count[i] = 0;
    end
    rd_used = 0;
    r_active = -1;
    seq_next = 0;
    for (int b = 0; b < PoolBeatsMax; b++) pool_reads[b] = 0;
  endfunction

  // Oldest transaction at the head of its ID whose response is due.
  function automatic int pick_read();
    int best;
    int entry;
    best = -1;
    if (rd_used == 0) return -1;
    for (int id = 0; id < NumIds; id++) begin
      if (rd_fifo_count[id] == 0) continue;
      entry = rd_fifo[id*MaxReads+rd_fifo_head[id]];
      if (rd_time[entry] > cycle_i) continue;
      if (best < 0 || rd_seq[entry] < rd_seq[best]) best = entry;
    end
    return best;
  endfunction

  function automatic int pick_write();
    int best;
    int entry;
    best = -1;
    if (wr_used == 0) return -1;
    for (int id = 0; id < NumIds; id++) begin
      if (wr_fifo_count[id] == 0) continue;
      entry = wr_fifo[id*MaxWrites+wr_fifo_head[id]];
      if (!wr_data_done[entry] || wr_time[entry] > cycle_i) continue;
      if (best < 0 || wr_time[entry] < wr_time[best]) best = entry;
    end
    return best;
  endfunction

  function automatic int free_entry(input bit read);
    for (int i = 0; i < (read ? MaxReads : MaxWrites); i++) begin
      if (read ? !rd_busy[i] : !wr_busy[i]) return i;
    end
    return -1;
  endfunction

  function automatic bit error_addr(input logic [ADDR_W-1:0] addr);
    return err_on && addr >= err_lo && addr < err_hi;
  endfunction

  function automatic void set_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                    input logic [1:0] resp);
    err_on   = 1'b1;
    err_lo   = lo;
    err_hi   = hi;
    err_resp = resp;
  endfunction

  function automatic void clear_error();
    err_on = 1'b0;
  endfunction

  function automatic void inject_write_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                             input int unsigned count);
    inject_lo   = lo;
    inject_hi   = hi;
    inject_left = count;
    inject_store = 1'b0;
  endfunction

  // The same errors, but memory keeps the beats, as after a write that failed in part.
  function automatic void inject_stored_write_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                                    input int unsigned count);
    inject_write_error(lo, hi, count);
    inject_store = 1'b1;
  endfunction

  function automatic void inject_read_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                            input int unsigned count);
    inject_rd_lo   = lo;
    inject_rd_hi   = hi;
    inject_rd_left = count;
    hl_allow_poison = 1'b1;
  endfunction

  function automatic void set_random_read_errors(input logic [IdWidth-1:0] id_lo, input logic [IdWidth-1:0] id_hi,
                                                input int unsigned percent, input int unsigned again);
    rand_rd_id_lo = id_lo;
    rand_rd_id_hi = id_hi;
    rand_rd_pct = percent;
    rand_again_pct = again;
    hl_allow_poison = 1'b1;
  endfunction

  function automatic void set_random_write_errors(input logic [IdWidth-1:0] id_lo, input logic [IdWidth-1:0] id_hi,
                                                 input int unsigned percent, input int unsigned poison,
                                                 input int unsigned store);
    rand_wr_id_lo = id_lo;
    rand_wr_id_hi = id_hi;
    rand_wr_pct = percent;
    rand_poison_pct = poison;
    rand_store_pct = store;
  endfunction

  // The next `count` reads of addr within the random read ID range fail.
  function automatic void mark_read_errors(input logic [ADDR_W-1:0] addr, input int unsigned count);
    int free;
    free = -1;
    for (int i = MaxMarks - 1; i >= 0; i--) begin
      if (mark_left[i] == 0 || mark_addr[i] == addr) free = i;
    end
    if (free < 0) return;
    mark_addr[free] = addr;
    mark_left[free] = count;
  endfunction

  function automatic void clear_marks();
    for (int i = 0; i < MaxMarks; i++) mark_left[i] = 0;
  endfunction

  function automatic bit random_read_error(input logic [IdWidth-1:0] id, input logic [ADDR_W-1:0] addr);
    if (id == rand_refill_id && chance(rand_refill_pct)) begin
      rand_refill_errors++;
      return 1'b1;
    end
    if (id < rand_rd_id_lo || id > rand_rd_id_hi) return 1'b0;
    for (int i = 0; i < MaxMarks; i++) begin
      if (mark_left[i] != 0 && mark_addr[i] == addr) begin
        mark_left[i]--;
        rand_rd_errors++;
        return 1'b1;
      end
    end
    if (!chance(rand_rd_pct)) return 1'b0;
    if (chance(rand_again_pct)) mark_read_errors(addr, 1);
    rand_rd_errors++;
    return 1'b1;
  endfunction

  function automatic void add_cut_range(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi);
    if (cut_ranges == MaxCutRanges) begin
      fail("too many cut ranges");
      return;
    end
    cut_lo[cut_ranges] = lo;
    cut_hi[cut_ranges] = hi;
    cut_ranges++;
  endfunction

  function automatic void arm_cut(input int unsigned writes);
    cut_writes = writes;
    cut_seen = 0;
    cut_on = 1'b1;
    trigger_fired = 1'b0;
  endfunction

  function automatic bit in_cut(input logic [ADDR_W-1:0] addr, input logic [7:0] len, input logic [2:0] size,
                                input logic [1:0] burst);
    logic [ADDR_W-1:0] last;
    last = last_byte(addr, len, size, burst);
    for (int r = 0; r < cut_ranges; r++) begin
      if (addr < cut_hi[r] && last >= cut_lo[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void arm_trigger(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi);
    trigger_lo = lo;
    trigger_hi = hi;
    trigger_armed = 1'b1;
    trigger_fired = 1'b0;
  endfunction

  function automatic void set_backpressure(input int unsigned percent);
    bp_ar = percent;
    bp_aw = percent;
    bp_w  = percent;
    bp_r  = percent;
    bp_b  = percent;
  endfunction

  // CHANNELS
  // The write channels and the read channels are two processes, so the simulator compiles them apart. Each keeps
  // the order of its own channels within a cycle. A read beat and a write beat of the same address in one cycle
  // are unordered, as AXI leaves them.
  rsp_t wr_rsp_q;
  rsp_t wr_rsp_n;
  rsp_t rd_rsp_q;
  rsp_t rd_rsp_n;

  always_comb begin
    rsp_q = wr_rsp_q;
    rsp_q.ar_ready = rd_rsp_q.ar_ready;
    rsp_q.r_valid = rd_rsp_q.r_valid;
    rsp_q.r = rd_rsp_q.r;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    int entry;
    int id;
    int kind;
    int s;
    int sb;
    int index;
    logic [ADDR_W-1:0] addr;
    if (!rst_ni) begin
      // Channel state goes with the block's reset; memory keeps what it has written.
      if (!wr_in_reset) clear_writes();
      wr_in_reset = 1'b1;
      wr_rsp_q <= '0;
    end else begin
      wr_in_reset = 1'b0;
      if (pool_stale) pool_rename();
      if (!seeded) begin
        seed = seed * 7919 + Salt;
        void'($urandom(seed));
        seeded = 1'b1;
      end
      wr_rsp_n = wr_rsp_q;

      // header AW before this edge's responses
      if (req_i.aw_valid && !hdr_aw_checked) begin
        hl_aw_late = 0;
        hl_check_aw(req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst);
        hdr_aw_checked = 1'b1;
      end
      if (req_i.aw_valid && wr_rsp_q.aw_ready) hdr_aw_checked = 1'b0;

      // B
      if (wr_rsp_q.b_valid && req_i.b_ready) begin
        entry = b_active;
        id = int'(wr_id[entry]);
        hl_track(entry, 1'b0, !wr_error[entry]);
        if (trigger_armed && wr_addr[entry] >= trigger_lo && wr_addr[entry] < trigger_hi) begin
          trigger_armed = 1'b0;
          trigger_fired = 1'b1;
        end
        if (cut_on && cut_writes != 0 &&
            in_cut(wr_addr[entry], wr_len[entry], wr_size[entry], wr_burst[entry])) begin
          cut_seen++;
          if (cut_seen == cut_writes) begin
            cut_on = 1'b0;
            cut_ranges = 0;
            trigger_fired = 1'b1;
          end
        end
        wr_fifo_head[id] = (wr_fifo_head[id] + 1) % MaxWrites;
        wr_fifo_count[id]--;
        wr_busy[entry] = 1'b0;
        wr_used--;
        b_active = -1;
        wr_rsp_n.b_valid = 1'b0;
      end
      if (!wr_rsp_n.b_valid) begin
        if (b_active < 0) b_active = pick_write();
        if (b_active >= 0 && !chance(bp_b)) begin
          wr_rsp_n.b_valid = 1'b1;
          wr_rsp_n.b.id = wr_id[b_active];
          wr_rsp_n.b.resp = wr_inject[b_active] ? RESP_SLVERR : wr_error[b_active] ? err_resp : RESP_OKAY;
        end
      end

      // W
      if (req_i.w_valid && wr_rsp_q.w_ready) begin
        entry = w_order[w_order_head];
        addr = beat_addr(wr_addr[entry], wr_len[entry], wr_size[entry], wr_burst[entry], wr_beat[entry]);
        if ((req_i.w.strb & ~lane_mask(addr, wr_size[entry])) != '0) begin
          fail($sformatf("WSTRB %h outside the lanes of beat %h", req_i.w.strb, addr));
        end
        if (wr_beat[entry] < 256) wr_strb[entry*256+wr_beat[entry]] = req_i.w.strb;
        if (addr[ADDR_W-1:BEAT_SHIFT] == watch_beat[ADDR_W-1:BEAT_SHIFT]) begin
          $display("%m: cycle %0d: write beat %0d of burst %h ID %h at %h strobe %h data %h", cycle_i, wr_beat[entry],
                   wr_addr[entry], wr_id[entry], addr, req_i.w.strb, req_i.w.data);
        end
        live_write_check(wr_id[entry], addr, req_i.w.strb);
        pool_write_check(wr_id[entry], addr, req_i.w.strb);
        kind = classify(addr);
        s = cls_surf;
        sb = cls_sb;
        if (kind == KindHdr) hl_old_hdr = peek({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)});
        if (kind == KindHdr && !wr_inject[entry] && wr_id[entry] >= rand_wr_id_lo && wr_id[entry] <= rand_wr_id_hi &&
            !hdr_check_ok(req_i.w.data) && chance(rand_poison_pct)) begin
          wr_inject[entry] = 1'b1;
          wr_store[entry] = chance(rand_store_pct);
          rand_poison_errors++;
        end
        if (error_addr(addr) || wr_inject[entry]) wr_error[entry] = 1'b1;
        if (!error_addr(addr) && (!wr_inject[entry] || wr_store[entry])) begin
          store({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)}, req_i.w.data, req_i.w.strb);
        end
        if (kind == KindHdr) hl_header_data(entry, s, sb, req_i.w.data);
        if (kind == KindHdr && surf_compact[s]) pool_name(s, sb);
        if (req_i.w.last != (wr_beat[entry] == int'(wr_len[entry]))) begin
          fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", req_i.w.last, wr_beat[entry],
                         wr_len[entry] + 1, wr_addr[entry]));
        end
        if (wr_beat[entry] == int'(wr_len[entry])) begin
          wr_data_done[entry] = 1'b1;
          wr_time[entry] = cycle_i + latency + (jitter == 0 ? 0 : $urandom_range(jitter, 0));
          w_order_head = (w_order_head + 1) % MaxWrites;
          w_order_count--;
        end else begin
          wr_beat[entry]++;
        end
      end

      // AW
      if (req_i.aw_valid && wr_rsp_q.aw_ready) begin
        entry = free_entry(1'b0);
        id = int'(req_i.aw.id);
        check_ax("AW", req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst);
        wr_busy[entry] = 1'b1;
        wr_id[entry] = req_i.aw.id;
        wr_addr[entry] = req_i.aw.addr;
        wr_len[entry] = req_i.aw.len;
        wr_size[entry] = req_i.aw.size;
        wr_burst[entry] = req_i.aw.burst;
        wr_data_done[entry] = 1'b0;
        wr_error[entry] = 1'b0;
        wr_inject[entry] = 1'b0;
        wr_store[entry] = inject_store;
        if (inject_left != 0 && req_i.aw.addr < inject_hi &&
            last_byte(req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst) >= inject_lo) begin
          wr_inject[entry] = 1'b1;
          inject_left--;
        end else if (req_i.aw.id >= rand_wr_id_lo && req_i.aw.id <= rand_wr_id_hi && chance(rand_wr_pct)) begin
          wr_inject[entry] = 1'b1;
          wr_store[entry] = chance(rand_store_pct);
          rand_wr_errors++;
        end
        wr_beat[entry] = 0;
        wr_hl_late[entry] = hl_aw_late;
        index = beat_index({req_i.aw.addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)}, 1'b1);
        if (index >= 0) burst_count[index]++;
        wr_fifo[id*MaxWrites+(wr_fifo_head[id]+wr_fifo_count[id])%MaxWrites] = entry;
        wr_fifo_count[id]++;
        w_order[(w_order_head+w_order_count)%MaxWrites] = entry;
        w_order_count++;
        wr_used++;
        aw_open_at = cycle_i + aw_gap;
        hl_track(entry, 1'b1, 1'b1);
      end

      wr_rsp_n.aw_ready = wr_used < MaxWrites && !trigger_fired && !chance(bp_aw) &&
          cycle_i + 1 >= aw_open_at;
      if (cut_on && cut_writes == 0) begin
        // AWREADY rises only for an AW already seen outside the ranges, one handshake at a time.
        wr_rsp_n.aw_ready = wr_rsp_n.aw_ready && req_i.aw_valid && !(wr_rsp_q.aw_ready) &&
            !in_cut(req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst);
        if (req_i.aw_valid && in_cut(req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst)) begin
          cut_on = 1'b0;
          cut_ranges = 0;
          trigger_fired = 1'b1;
        end
      end
      wr_rsp_n.w_ready = w_order_count > 0 && !chance(bp_w);
      wr_rsp_q <= wr_rsp_n;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    int entry;
    int id;
    int kind;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] noise;
    if (!rst_ni) begin
      if (!rd_in_reset) clear_reads();
      rd_in_reset = 1'b1;
      rd_rsp_q <= '0;
    end else begin
      rd_in_reset = 1'b0;
      rd_rsp_n = rd_rsp_q;

      // R
      if (rd_rsp_q.r_valid && req_i.r_ready) begin
        entry = r_active;
        if (rd_rsp_q.r.last) begin
          kind = classify(rd_addr[entry]);
          if (kind == KindBody) body_last_cycle[cls_surf*MaxSb+cls_sb] = longint'(cycle_i);
          if (pool_beat(rd_addr[entry]) >= 0 && pool_owner[pool_beat(rd_addr[entry])] != 0) begin
            body_last_cycle[pool_owner[pool_beat(rd_addr[entry])]-1] = longint'(cycle_i);
          end
          id = int'(rd_id[entry]);
          pool_read_count(entry, -1);
          rd_fifo_head[id] = (rd_fifo_head[id] + 1) % MaxReads;
          rd_fifo_count[id]--;
          rd_busy[entry] = 1'b0;
          rd_used--;
          r_active = -1;
        end else begin
          rd_beat[entry]++;
        end
        rd_rsp_n.r_valid = 1'b0;
      end
      if (!rd_rsp_n.r_valid) begin
        if (r_active < 0) r_active = pick_read();
        if (r_active >= 0 && !chance(bp_r)) begin
          entry = r_active;
          addr = beat_addr(rd_addr[entry], rd_len[entry], rd_size[entry], rd_burst[entry], rd_beat[entry]);
          rd_rsp_n.r_valid = 1'b1;
          rd_rsp_n.r.id = rd_id[entry];
          rd_rsp_n.r.last = rd_beat[entry] == int'(rd_len[entry]);
          if (error_addr(addr) || rd_inject[entry]) begin
            // Error beats carry noise, so a design that forwards them is caught.
            rd_rsp_n.r.resp = rd_inject[entry] ? RESP_SLVERR : err_resp;
            for (int w = 0; w < DATA_W / 32; w++) noise[32*w+:32] = $urandom();
            rd_rsp_n.r.data = noise;
          end else begin
            rd_rsp_n.r.resp = RESP_OKAY;
            rd_rsp_n.r.data = peek({addr[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)});
          end
        end
      end

      // AR
      if (req_i.ar_valid && rd_rsp_q.ar_ready) begin
        entry = free_entry(1'b1);
        id = int'(req_i.ar.id);
        check_ax("AR", req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst);
        rd_busy[entry] = 1'b1;
        rd_id[entry] = req_i.ar.id;
        rd_addr[entry] = req_i.ar.addr;
        rd_len[entry] = req_i.ar.len;
        rd_size[entry] = req_i.ar.size;
        rd_burst[entry] = req_i.ar.burst;
        rd_time[entry] = cycle_i + latency + (jitter == 0 ? 0 : $urandom_range(jitter, 0));
        rd_seq[entry] = seq_next++;
        rd_beat[entry] = 0;
        rd_inject[entry] = 1'b0;
        addr = last_byte(req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst);
        if (inject_rd_left != 0 && req_i.ar.addr < inject_rd_hi && addr >= inject_rd_lo) begin
          rd_inject[entry] = 1'b1;
          inject_rd_left--;
        end else if (random_read_error(req_i.ar.id, req_i.ar.addr)) begin
          rd_inject[entry] = 1'b1;
        end
        rd_fifo[id*MaxReads+(rd_fifo_head[id]+rd_fifo_count[id])%MaxReads] = entry;
        rd_fifo_count[id]++;
        pool_read_count(entry, 1);
        rd_used++;
        ar_open_at = cycle_i + ar_gap;
      end

      rd_rsp_n.ar_ready = rd_used < MaxReads && !chance(bp_ar) && cycle_i + 1 >= ar_open_at;
      rd_rsp_q <= rd_rsp_n;
    end
  end


  // REQUESTS OF THE TESTBENCH
  // The heavier requests of the testbench run in this process, so that each is compiled once rather than into
  // every process that asks for it. The caller sets the arguments and request, then waits for the request to clear.
  localparam int RequestNone = 0;
  localparam int RequestImage = 1;  // check_image(request_path)
  localparam int RequestGather = 2;  // pool_gather(0)
  localparam int RequestInvariant = 3;  // pool_gather(1), then pool_count(request_leak)

  int request = RequestNone;
  string request_path;
  longint unsigned request_leak;
  int request_result;

  initial forever begin
    wait (request != RequestNone);
    if (request == RequestImage) begin
      request_result = check_image(request_path);
    end else begin
      request_result = pool_gather(request == RequestInvariant);
      if (request == RequestInvariant) request_result += pool_count(request_leak);
    end
    request = RequestNone;
  end

  // MASTER MONITOR
  // While mon_on is set, every AR and AW handshake is logged with its ID, QoS and the cycle it was first
  // offered, and every W beat with its cycle and the ID of its write.
  localparam int unsigned MonDepth = 65536;

  bit mon_on = 1'b0;
  bit mon_full = 1'b0;
  int mon_ar_count = 0;
  int mon_aw_count = 0;
  int mon_w_count = 0;
  logic [IdWidth-1:0] mon_ar_id[0:MonDepth-1];
  logic [3:0] mon_ar_qos[0:MonDepth-1];
  longint unsigned mon_ar_offered[0:MonDepth-1];
  longint unsigned mon_ar_cycle[0:MonDepth-1];
  logic [IdWidth-1:0] mon_aw_id[0:MonDepth-1];
  logic [3:0] mon_aw_qos[0:MonDepth-1];
  longint unsigned mon_aw_offered[0:MonDepth-1];
  longint unsigned mon_aw_cycle[0:MonDepth-1];
  logic [IdWidth-1:0] mon_w_id[0:MonDepth-1];
  longint unsigned mon_w_cycle[0:MonDepth-1];

  // writes in AW order with their beats still due
  logic [IdWidth-1:0] mon_order_id[0:MaxWrites-1];
  int mon_order_left[0:MaxWrites-1];
  int mon_order_head = 0;
  int mon_order_count = 0;
  bit mon_ar_waiting = 1'b0;
  bit mon_aw_waiting = 1'b0;
  longint unsigned mon_ar_since = 0;
  longint unsigned mon_aw_since = 0;

  function automatic void monitor_start();
    mon_ar_count = 0;
    mon_aw_count = 0;
    mon_w_count = 0;
    mon_full = 1'b0;
    mon_on = 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_order_head = 0;
      mon_order_count = 0;
      mon_ar_waiting = 1'b0;
      mon_aw_waiting = 1'b0;
    end else begin
      // A W beat of this edge belongs to an AW of an earlier one, so W goes first.
      if (req_i.w_valid && rsp_q.w_ready && mon_order_count > 0) begin
        if (mon_on && mon_w_count < MonDepth) begin
          mon_w_id[mon_w_count] = mon_order_id[mon_order_head];
          mon_w_cycle[mon_w_count] = cycle_i;
          mon_w_count++;
        end else if (mon_on) begin
          mon_full = 1'b1;
        end
        mon_order_left[mon_order_head]--;
        if (mon_order_left[mon_order_head] == 0) begin
          mon_order_head = (mon_order_head + 1) % MaxWrites;
          mon_order_count--;
        end
      end

      if (req_i.aw_valid && !mon_aw_waiting) begin
        mon_aw_since = cycle_i;
        mon_aw_waiting = 1'b1;
      end
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        mon_order_id[(mon_order_head+mon_order_count)%MaxWrites] = req_i.aw.id;
        mon_order_left[(mon_order_head+mon_order_count)%MaxWrites] = int'(req_i.aw.len) + 1;
        mon_order_count++;
        if (mon_on && mon_aw_count < MonDepth) begin
          mon_aw_id[mon_aw_count] = req_i.aw.id;
          mon_aw_qos[mon_aw_count] = req_i.aw.qos;
          mon_aw_offered[mon_aw_count] = mon_aw_since;
          mon_aw_cycle[mon_aw_count] = cycle_i;
          mon_aw_count++;
        end else if (mon_on) begin
          mon_full = 1'b1;
        end
        mon_aw_waiting = 1'b0;
      end

      if (req_i.ar_valid && !mon_ar_waiting) begin
        mon_ar_since = cycle_i;
        mon_ar_waiting = 1'b1;
      end
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        if (mon_on && mon_ar_count < MonDepth) begin
          mon_ar_id[mon_ar_count] = req_i.ar.id;
          mon_ar_qos[mon_ar_count] = req_i.ar.qos;
          mon_ar_offered[mon_ar_count] = mon_ar_since;
          mon_ar_cycle[mon_ar_count] = cycle_i;
          mon_ar_count++;
        end else if (mon_on) begin
          mon_full = 1'b1;
        end
        mon_ar_waiting = 1'b0;
      end
    end
  end

  // Payload must hold while valid waits for ready.
  logic [$bits(req_i.aw)-1:0] aw_hold;
  logic [$bits(req_i.ar)-1:0] ar_hold;
  logic [$bits(req_i.w)-1:0] w_hold;
  bit aw_wait = 1'b0;
  bit ar_wait = 1'b0;
  bit w_wait = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (aw_wait && (!req_i.aw_valid || req_i.aw !== aw_hold)) fail("AW changed before its handshake");
      if (ar_wait && (!req_i.ar_valid || req_i.ar !== ar_hold)) fail("AR changed before its handshake");
      if (w_wait && (!req_i.w_valid || req_i.w !== w_hold)) fail("W changed before its handshake");
      aw_wait = req_i.aw_valid && !rsp_q.aw_ready;
      ar_wait = req_i.ar_valid && !rsp_q.ar_ready;
      w_wait  = req_i.w_valid && !rsp_q.w_ready;
      aw_hold = req_i.aw;
      ar_hold = req_i.ar;
      w_hold  = req_i.w;
    end else begin
      aw_wait = 1'b0;
      ar_wait = 1'b0;
      w_wait  = 1'b0;
    end
  end

endmodule
