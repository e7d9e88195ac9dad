module tb_top #(
    // prefetch queue of the page pool, for builds that run the top with another depth
    parameter int unsigned PoolQueue = skf_pkg::cfg_field(skf_pkg::SKF_CFG_DEFAULT, skf_pkg::CfgPoolQueue)
);
  import skf_pkg::*;
  import skf_tb_pkg::*;

  localparam int unsigned BufBeats = 65536;
  localparam longint unsigned WatchdogCycles = 100000;

  // Pass-through addresses used by the reset test, outside every surface and region
  localparam logic [ADDR_W-1:0] PtWriteAddr = 40'h30_0000_0000;
  localparam logic [ADDR_W-1:0] PtReadAddr = 40'h30_0000_1000;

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

  skf_axi_slv_req_t client_req;
  skf_axi_slv_rsp_t client_rsp;
  skf_axi_slv_req_t loop_req;
  skf_axi_slv_rsp_t loop_rsp;
  skf_axi_slv_req_t tex_client_req;
  skf_axi_slv_rsp_t tex_client_rsp;
  skf_apb_req_t apb_master_req;
  bit loopback = 1'b0;  // client BFM wired straight to a second memory model

  // Ports driven by the test itself in the cycles around a reset. The bus models see idle ports meanwhile.
  bit port_drive = 1'b0;
  skf_axi_slv_req_t port_slv_req = '0;
  skf_axi_slv_req_t port_tex_req = '0;
  skf_apb_req_t port_apb_req = '0;

  assign slv_req = port_drive ? port_slv_req : loopback ? '0 : client_req;
  assign loop_req = loopback ? client_req : '0;
  assign client_rsp = port_drive ? '0 : loopback ? loop_rsp : slv_rsp;
  assign tex_req = port_drive ? port_tex_req : tex_client_req;
  assign tex_client_rsp = port_drive ? '0 : tex_rsp;
  assign apb_req = port_drive ? port_apb_req : apb_master_req;

`ifdef SKF_TB_NETLIST
  // The gate-level netlist takes no type parameters, and its flat ports have the widths of the structs.
  skf_top u_dut (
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
`else
  skf_top #(
    .Cfg      (cfg_set(SKF_CFG_DEFAULT, CfgPoolQueue, PoolQueue)),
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
`endif

  // BUS MODELS
  skf_tb_axi_master #(
    .Salt(11)
  ) u_client (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (client_req),
    .rsp_i  (client_rsp)
  );

  // Texture port client. It stays idle, with RREADY and BREADY high, unless a texture test runs.
  skf_tb_axi_master #(
    .Salt(41)
  ) u_tex_client (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (tex_client_req),
    .rsp_i  (tex_client_rsp)
  );

  skf_tb_dram #(
    .Salt(23)
  ) u_dram (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_i  (mst_req),
    .rsp_o  (mst_rsp)
  );

  skf_tb_dram #(
    .req_t   (skf_axi_slv_req_t),
    .rsp_t   (skf_axi_slv_rsp_t),
    .IdWidth (SLV_ID_W),
    .NumPages(64),
    .Salt    (37)
  ) u_loop_dram (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_i  (loop_req),
    .rsp_o  (loop_rsp)
  );

  skf_tb_apb_master u_apb (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_o (apb_master_req),
    .rsp_i (apb_rsp)
  );

  // RUN STATE
  string case_dir = "";
  string case_name = "";
  string test_name = "ops";
  string run_name = "";
  string current_op = "start";
  int unsigned seed = 1;
  int unsigned dram_latency = 60;  // latency that dram_latency 0 restores
  bit finished = 1'b0;
  bit dry_run = 1'b0;  // parse the case and load its files, no bus traffic
  int target_misses = 0;
  bit targets_advisory = 1'b0;  // TARGET misses are reported only

  // descriptors as programmed (shadow) and as taken by the last FRAME (active)
  bit desc_valid[0:NUM_SURF-1];
  logic [2:0] desc_fmt[0:NUM_SURF-1];
  bit desc_elim[0:NUM_SURF-1];
  bit desc_tile_elim[0:NUM_SURF-1];
  bit desc_compact[0:NUM_SURF-1];
  logic [ADDR_W-1:0] desc_base[0:NUM_SURF-1];
  int unsigned desc_pages[0:NUM_SURF-1];
  logic [ADDR_W-1:0] desc_hdr[0:NUM_SURF-1];
  logic [ADDR_W-1:0] desc_body[0:NUM_SURF-1];
  logic [ADDR_W-1:0] desc_sig[0:NUM_SURF-1];
  int unsigned desc_plane[0:NUM_SURF-1];
  int unsigned plane_written[0:NUM_SURF-1];  // SURF_PLANE as the block holds it, written only on a change
  bit active_valid[0:NUM_SURF-1];
  logic [2:0] active_fmt[0:NUM_SURF-1];
  logic [ADDR_W-1:0] active_base[0:NUM_SURF-1];
  int unsigned active_pages[0:NUM_SURF-1];
  int unsigned active_plane[0:NUM_SURF-1];

  // data of the current write, the expected read, and the first frame written
  logic [DATA_W-1:0] data_buf[0:BufBeats-1];
  logic [DATA_W-1:0] expect_buf[0:BufBeats-1];
  logic [DATA_W-1:0] frame_buf[0:BufBeats-1];
  bit frame_valid = 1'b0;
  logic [ADDR_W-1:0] frame_addr;
  int frame_bytes;

  // test modes
  bit split_strobes = 1'b0;
  int burst_override = 0;
  bit random_reads = 1'b0;
  bit measure_writes = 1'b0;
  bit measure_scan = 1'b0;
  string write_label = "";  // suffixes of the MEASURE names, from measure_write and measure_scan
  string scan_label = "";
  int max_writes_open = 32;
  int max_reads_open = 16;
  int read_ids = 16;
  bit abort_traffic = 1'b0;
  bit writer_done = 1'b0;
  bit apb_done = 1'b0;
  bit apb_slverr = 1'b0;
  logic [31:0] apb_value;
  longint unsigned uncompressed_bytes = 0;

  // open writes and reads of the helpers below
  int wp_tag[0:255];
  int wp_head = 0;
  int wp_count = 0;
  int rp_tag[0:255];
  logic [ADDR_W-1:0] rp_addr[0:255];
  logic [7:0] rp_len[0:255];
  logic [2:0] rp_size[0:255];
  logic [1:0] rp_burst[0:255];
  int rp_buf[0:255];
  int rp_head = 0;
  int rp_count = 0;
  int rp_slot = 0;
  int rp_mismatches = 0;
  int rp_slverr_beats = 0;
  bit rp_allow_slverr = 1'b0;
  bit rp_compare = 1'b1;  // check read data against the expected bytes
  bit rp_by_beat[0:255];  // expected row per beat in expect_buf, from rp_buf on
  bit read_by_beat = 1'b0;
  int rp_err_from[0:255];  // beats from this one on must be SLVERR with zero data, -1 for none
  int read_err_from = -1;

  bit frame_open = 1'b0;  // frame_start given, frame_wait not yet
  longint unsigned count_mark = 0;  // memory write beats at the last count_reset
  bit first_access = 1'b0;  // the next reset is left with an access on every port in its first cycle

  // W beats of an open aw burst that wait for w_rest
  logic [DATA_W-1:0] held_data[0:255];
  logic [STRB_W-1:0] held_strb[0:255];
  int held_next = 0;
  int held_last = 0;
  bit held_open = 1'b0;

  // reset cut by the memory trigger
  bit cut_armed = 1'b0;
  bit cut_busy = 1'b0;
  bit cut_done = 1'b0;
  bit cut_waiting = 1'b0;

  // expected bytes for random reads: the case file from exp_base, or the reference window
  bit exp_from_ref = 1'b0;
  logic [ADDR_W-1:0] exp_base;
  logic [ADDR_W-1:0] ref_base = 40'h00_1234_0000;
  localparam int unsigned RefBytes = 65536;
  byte unsigned ref_mem[0:RefBytes-1];
  bit ref_written[0:RefBytes/BEAT_BYTES-1];

  // FAILURE AND PROGRESS
  function automatic void fail(input string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("FAIL %s %s", run_name, reason);
      $fatal(1, "failed during '%s' at cycle %0d", current_op, cycle);
    end
  endfunction

  longint unsigned last_progress = 0;

  function automatic void note_progress();
    last_progress = cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) last_progress = cycle;
    if ((client_req.aw_valid && client_rsp.aw_ready) || (client_req.w_valid && client_rsp.w_ready) ||
        (client_rsp.b_valid && client_req.b_ready) || (client_req.ar_valid && client_rsp.ar_ready) ||
        (client_rsp.r_valid && client_req.r_ready) || (mst_req.aw_valid && mst_rsp.aw_ready) ||
        (mst_req.w_valid && mst_rsp.w_ready) || (mst_rsp.b_valid && mst_req.b_ready) ||
        (mst_req.ar_valid && mst_rsp.ar_ready) || (mst_rsp.r_valid && mst_req.r_ready) ||
        (tex_req.ar_valid && tex_rsp.ar_ready) || (tex_rsp.r_valid && tex_req.r_ready) ||
        (tex_req.w_valid && tex_rsp.w_ready) || (tex_rsp.b_valid && tex_req.b_ready)) begin
      last_progress = cycle;
    end
    if (cycle > last_progress + WatchdogCycles) begin
      fail($sformatf("watchdog: no progress for %0d cycles during '%s'", WatchdogCycles, current_op));
    end
    if (u_dram.failed) fail({"memory: ", u_dram.fail_msg});
    if (u_loop_dram.failed) fail({"loopback memory: ", u_loop_dram.fail_msg});
    if (u_client.failed) fail({"client: ", u_client.fail_msg});
    if (u_tex_client.failed) fail({"texture client: ", u_tex_client.fail_msg});
  end

  // REGISTER ACCESS
  `include "dv/tb/skf_tb_regs.svh"

  task automatic wait_idle();
    logic [31:0] status;
    status = '0;
    while (status[0] == 1'b0) reg_read(RegStatus, status);
  endtask

  task automatic program_desc(input int s);
    reg_write(RegSurf + 12'(32 * s) + 12'h00, {25'b0, desc_compact[s], desc_tile_elim[s], desc_elim[s], desc_fmt[s], 1'b1});
    reg_write(RegSurf + 12'(32 * s) + 12'h04, 32'(desc_base[s] >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h08, desc_pages[s]);
    reg_write(RegSurf + 12'(32 * s) + 12'h0C, 32'(desc_hdr[s] >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h10, 32'(desc_body[s] >> PAGE_SHIFT));
    reg_write(RegSurf + 12'(32 * s) + 12'h14, 32'(desc_sig[s] >> PAGE_SHIFT));
    if (desc_plane[s] != plane_written[s]) reg_write(RegSurf + 12'(32 * s) + 12'h1C, desc_plane[s]);
    plane_written[s] = desc_plane[s];
  endtask

  // FRAME, then the testbench takes the shadow descriptors as active.
  task automatic frame();
    frame_start();
    frame_wait();
  endtask

  // The CTRL write waits until the client has handed over every open AW and AR, so each of them is
  // accepted under the old descriptors.
  task automatic frame_start();
    while (u_client.aw_q_count != 0 || u_client.ar_q_count != 0) @(posedge clk);
    reg_write(RegCtrl, 32'h1);
  endtask

  task automatic frame_wait();
    wait_frame_done();
    for (int s = 0; s < NUM_SURF; s++) begin
      active_valid[s] = desc_valid[s];
      active_fmt[s]   = desc_fmt[s];
      active_base[s]  = desc_base[s];
      active_pages[s] = desc_pages[s];
      active_plane[s] = desc_plane[s];
      u_dram.set_surface(s, desc_valid[s], desc_fmt[s], desc_pages[s], desc_hdr[s], desc_body[s], desc_sig[s],
                         desc_plane[s], desc_tile_elim[s], desc_compact[s]);
    end
    pool_apply();
  endtask

  // BODY POOL
  // Pool and ring registers as written, and which of them the next FRAME applies to the memory model. After each
  // FRAME the blocks of the rings and headers join the memory model's universe of blocks.
  logic [31:0] pool_base_shadow = '0;
  logic [31:0] pool_pages_shadow = '0;
  logic [31:0] ring_shadow[0:5*NUM_CLASSES-1];
  bit pool_written = 1'b0;
  bit ring_written[0:NUM_CLASSES-1];

  function automatic void pool_reset();
    pool_base_shadow = '0;
    pool_pages_shadow = '0;
    pool_written = 1'b0;
    for (int i = 0; i < 5 * NUM_CLASSES; i++) ring_shadow[i] = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ring_written[c] = 1'b0;
      u_dram.set_ring(c, '0, 0);
    end
    u_dram.set_pool('0, 0);
  endfunction

  function automatic void pool_reg_written(input logic [11:0] addr, input logic [31:0] data);
    if (addr == RegPoolBase || addr == RegPoolPages) begin
      if (addr == RegPoolBase) pool_base_shadow = data;
      else pool_pages_shadow = data;
      pool_written = 1'b1;
    end else if (addr >= RegRing && addr < RegRingEnd && (addr - RegRing) % 32 < 20) begin
      ring_shadow[(addr-RegRing)/32*5+(addr-RegRing)%32/4] = data;
      ring_written[(addr-RegRing)/32] = 1'b1;
    end
  endfunction

  // Live RING_HEAD and RING_TAIL into the memory model
  task automatic pool_pointers();
    logic [31:0] value;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(ring_reg(c, 3), value);
      u_dram.ring_head[c] = value[RING_PTR_W-1:0];
      reg_read(ring_reg(c, 4), value);
      u_dram.ring_tail[c] = value[RING_PTR_W-1:0];
    end
  endtask

  task automatic pool_apply();
    if (pool_written) u_dram.set_pool(pool_base_shadow[PAGE_W-1:0], int'(pool_pages_shadow[POOL_PAGES_W-1:0]));
    pool_written = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (ring_written[c]) begin
        u_dram.set_ring(c, {ring_shadow[5*c+1][7:0], ring_shadow[5*c][31:5], 5'b0}, int'(ring_shadow[5*c+2][4:0]));
      end
      ring_written[c] = 1'b0;
    end
    if (u_dram.pool_on) begin
      pool_pointers();
      u_dram.request = u_dram.RequestGather;
      wait (u_dram.request == u_dram.RequestNone);
      if (u_dram.request_result != 0) fail("the rings and headers hold overlapping blocks");
    end
  endtask

  // Memory and registers that FILE lists are dumped for its checker, which runs on the dump after the simulation
  // and fails the run when it exits nonzero (see sim.mk). Other lines of FILE are skipped.
  int pool_checks = 0;

  task automatic pool_check(input string file);
    int fd;
    int dump_fd;
    int list_fd;
    string line;
    string kind;
    string script;
    string dump;
    logic [63:0] v[0:1];
    logic [31:0] value;
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) fail($sformatf("can't open %s/%s", case_dir, file));
    dump = $sformatf("pool_check_%0d.txt", pool_checks);
    dump_fd = 0;
    if (!dry_run) dump_fd = $fopen(dump, "w");
    if (!dry_run && dump_fd == 0) fail({"can't write ", dump});
    script = "";
    while ($fgets(line, fd) != 0) begin
      kind = "";
      if (tokens(line) == 0 || $sscanf(line, "%s", kind) != 1) continue;
      if (kind == "script") begin
        if (tokens(line) != 2 || $sscanf(line, "%s %s", kind, script) != 2) fail({"bad line in ", file, ": ", line});
      end else if (kind == "reg") begin
        if (tokens(line) != 2 || !hex_fields(line, 0) || $sscanf(line, "%s %h", kind, v[0]) != 2 || v[0] > 12'hFFC ||
            v[0][1:0] != 0) begin
          fail({"bad line in ", file, ": ", line});
        end
        if (!dry_run) begin
          reg_read(v[0][11:0], value);
          $fdisplay(dump_fd, "reg %03h %08h", v[0][11:0], value);
        end
      end else if (kind == "mem") begin
        if (tokens(line) != 3 || !hex_fields(line, 0) || $sscanf(line, "%s %h %h", kind, v[0], v[1]) != 3 ||
            v[0][4:0] != 0 || v[1][4:0] != 0 || v[1] < v[0] || v[1] >> ADDR_W != 0) begin
          fail({"bad line in ", file, ": ", line});
        end
        if (!dry_run) begin
          for (logic [63:0] addr = v[0]; addr < v[1]; addr += BEAT_BYTES) begin
            $fdisplay(dump_fd, "mem %010h %064h", addr[ADDR_W-1:0], u_dram.peek(addr[ADDR_W-1:0]));
          end
        end
      end
    end
    $fclose(fd);
    if (script == "") fail({"no script line in ", file});
    pool_checks++;
    if (dry_run) return;
    $fclose(dump_fd);
    list_fd = $fopen("pool_checks.txt", "a");
    if (list_fd == 0) fail("can't write pool_checks.txt");
    $fdisplay(list_fd, "%s %s/%s %s", script, case_dir, file, dump);
    $fclose(list_fd);
  endtask

  // After a reset: the pool registers written again, and every block of the memory model's universe that no good
  // compacted header names put back in its ring from entry 0, as software rebuilds the rings.
  task automatic pool_rebuild();
    logic [DATA_W-1:0] beat;
    logic [ADDR_W-1:0] base;
    int count;
    if (!u_dram.pool_on) return;
    if (u_dram.pool_stale) u_dram.pool_rename();
    reg_write(RegPoolBase, pool_base_shadow);
    reg_write(RegPoolPages, pool_pages_shadow);
    pool_written = 1'b1;
    for (int c = 0; c < int'(u_dram.ring_classes); c++) begin
      if (u_dram.ring_log[c] == 0) continue;
      base = u_dram.ring_base[c];
      count = 0;
      beat = '0;
      for (int k = 0; k < u_dram.block_count; k++) begin
        if (u_dram.block_class_of[k] != c || u_dram.pool_owner[u_dram.block_first[k]] != 0) continue;
        if (count == 1 << u_dram.ring_log[c]) fail($sformatf("ring %0d can't take back its blocks", c));
        beat[32*(count%RING_BEAT_ENTRIES)+:32] = 32'(u_dram.block_first[k]);
        count++;
        if (count % RING_BEAT_ENTRIES == 0) begin
          u_dram.poke(base + ADDR_W'(BEAT_BYTES * (count / RING_BEAT_ENTRIES - 1)), beat);
          beat = '0;
        end
      end
      if (count % RING_BEAT_ENTRIES != 0) u_dram.poke(base + ADDR_W'(BEAT_BYTES * (count / RING_BEAT_ENTRIES)), beat);
      ring_shadow[5*c+3] = '0;
      ring_shadow[5*c+4] = 32'(count);
      for (int r = 0; r < 5; r++) reg_write(ring_reg(c, r), ring_shadow[5*c+r]);
      ring_written[c] = 1'b1;
    end
  endtask

  // Block invariant at a quiet point, with the listed blocks in software's hands
  task automatic pool_invariant_check(input string held);
    logic [31:0] leak;
    int first;
    int block_class;
    int offset;
    int count;
    u_dram.pool_hold_clear();
    offset = 0;
    while (offset < held.len()) begin
      count = $sscanf(held.substr(offset, held.len() - 1), "%h %h", first, block_class);
      if (count != 2) fail({"bad block list: ", held});
      u_dram.pool_hold(first, block_class);
      for (int k = 0; k < 2; k++) begin
        while (offset < held.len() && held[offset] == " ") offset++;
        while (offset < held.len() && held[offset] != " ") offset++;
      end
      while (offset < held.len() && held[offset] == " ") offset++;
    end
    pool_pointers();
    reg_read(RegPoolLeak, leak);
    u_dram.request_leak = longint'(leak);
    u_dram.request = u_dram.RequestInvariant;
    wait (u_dram.request == u_dram.RequestNone);
    if (u_dram.request_result != 0) fail("block invariant broken");
  endtask

  // SB size of the active surface that holds an address, 0 outside every surface. The surface goes to
  // found_surf and the header index of the SB to found_sb.
  int found_surf;
  int found_sb;

  function automatic int sb_bytes_at(input logic [ADDR_W-1:0] addr);
    skf_sb_fmt_t sb_fmt;
    logic [ADDR_W-1:0] offset;
    logic [ADDR_W-1:0] split;
    int shift;
    for (int s = 0; s < NUM_SURF; s++) begin
      found_surf = s;
      if (active_valid[s] && addr >= active_base[s] &&
          addr < active_base[s] + (ADDR_W'(active_pages[s]) << PAGE_SHIFT)) begin
        offset = addr - active_base[s];
        sb_fmt.format = skf_fmt_e'(active_fmt[s]);
        sb_fmt.plane = 1'b0;
        split = ADDR_W'(active_pages[s]) << PAGE_SHIFT;
        if (fmt_video(sb_fmt.format) && active_plane[s] < active_pages[s]) begin
          split = ADDR_W'(active_plane[s]) << PAGE_SHIFT;
        end
        shift = int'(sb_shift(sb_fmt));
        found_sb = int'(offset >> shift);
        if (offset >= split) begin
          sb_fmt.plane = 1'b1;
          found_sb = int'(split >> shift) + int'((offset - split) >> sb_shift(sb_fmt));
        end
        return 1 << sb_shift(sb_fmt);
      end
    end
    found_surf = -1;
    found_sb = -1;
    return 0;
  endfunction

  // DATA FILES
  // Loads a file of exactly `beats` lines into data_buf (0) or expect_buf (1).
  function automatic void load_hex(input string file, input int beats, input int target);
    load_hex_at(file, beats, target, 0);
  endfunction

  function automatic void load_hex_at(input string file, input int beats, input int target, input int offset);
    int fd;
    int count;
    string line;
    string token;
    logic [DATA_W-1:0] value;
    if (offset + beats > BufBeats) fail($sformatf("%s: %0d beats exceed the testbench buffer", file, beats));
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) fail($sformatf("can't open data file %s/%s", case_dir, file));
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if (tokens(line) == 0) continue;
      if (tokens(line) != 1 || $sscanf(line, "%s", token) != 1) fail($sformatf("%s line %0d not parsed", file, count + 1));
      if (token.len() != 2 * BEAT_BYTES || !hex_fields({"- ", token}, 0) || $sscanf(token, "%h", value) != 1) begin
        fail($sformatf("%s line %0d not parsed", file, count + 1));
      end
      if (count < beats) begin
        if (target == 0) data_buf[offset+count] = value;
        else expect_buf[offset+count] = value;
      end
      count++;
    end
    $fclose(fd);
    if (count != beats) fail($sformatf("%s holds %0d beats, the operation needs %0d", file, count, beats));
  endfunction

  // Loads "STRB DATA" lines into the held beats.
  function automatic void load_beats(input string file, input int beats);
    int fd;
    int count;
    string line;
    string strb_token;
    string data_token;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] value;
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) fail($sformatf("can't open data file %s/%s", case_dir, file));
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if (tokens(line) == 0) continue;
      if (tokens(line) != 2 || !hex_fields({"- ", line}, 0) || $sscanf(line, "%s %s", strb_token, data_token) != 2 ||
          strb_token.len() != STRB_W / 4 || data_token.len() != 2 * BEAT_BYTES ||
          $sscanf(strb_token, "%h", strb) != 1 || $sscanf(data_token, "%h", value) != 1) begin
        fail($sformatf("%s line %0d not parsed", file, count + 1));
      end
      if (count < beats && count < 256) begin
        held_strb[count] = strb;
        held_data[count] = value;
      end
      count++;
    end
    $fclose(fd);
    if (count != beats) fail($sformatf("%s holds %0d beats, the operation needs %0d", file, count, beats));
  endfunction

  // CLIENT WRITES
  function automatic void write_retired(input logic [1:0] resp, input bit abandoned);
    wp_head = (wp_head + 1) % 256;
    wp_count--;
    if (abandoned && !abort_traffic) fail("write abandoned without a reset");
    if (!abandoned && resp != RESP_OKAY) fail($sformatf("write answered with BRESP %0d", resp));
  endfunction

  task automatic retire_write();
    logic [1:0] resp;
    bit abandoned;
    u_client.wait_write(wp_tag[wp_head], resp, abandoned);
    write_retired(resp, abandoned);
  endtask

  task automatic push_write(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [1:0] burst);
    int tag;
    while (wp_count >= max_writes_open) retire_write();
    u_client.write_burst(id, addr, len, size, burst, tag);
    wp_tag[(wp_head+wp_count)%256] = tag;
    wp_count++;
  endtask

  task automatic drain_writes();
    while (wp_count > 0) retire_write();
  endtask

  function automatic logic [DATA_W-1:0] strobed(input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb);
    if (strb == '1) return data;
    return (data & strobe_bits(strb)) | (noise() & ~strobe_bits(strb));
  endfunction

  // Full-beat INCR bursts from data_buf; with split strobes every burst goes twice, each pass carrying the
  // complement of the other's strobes and noise on its idle lanes.
  task automatic client_write(input logic [ADDR_W-1:0] addr, input int nbytes, input int burst_bytes);
    int offset;
    int chunk;
    int beats;
    logic [ADDR_W-1:0] start;
    logic [SLV_ID_W-1:0] id;
    logic [STRB_W-1:0] masks[0:255];
    logic [STRB_W-1:0] strb;
    offset = 0;
    while (offset < nbytes && !abort_traffic) begin
      start = addr + ADDR_W'(offset);
      chunk = burst_bytes;
      if (chunk > nbytes - offset) chunk = nbytes - offset;
      if (chunk > 4096 - int'(start[11:0])) chunk = 4096 - int'(start[11:0]);
      beats = chunk / BEAT_BYTES;
      id = SLV_ID_W'($urandom_range(15, 0));
      for (int b = 0; b < beats; b++) masks[b] = split_strobes ? STRB_W'($urandom()) : '1;
      for (int pass = 0; pass < (split_strobes ? 2 : 1); pass++) begin
        push_write(id, start, 8'(beats - 1), 3'd5, BURST_INCR);
        for (int b = 0; b < beats; b++) begin
          strb = pass == 0 ? masks[b] : ~masks[b];
          u_client.write_beat(strobed(data_buf[offset/BEAT_BYTES+b], strb), strb, b == beats - 1);
        end
      end
      offset += chunk;
    end
    drain_writes();
  endtask

  // CLIENT READS
  function automatic byte unsigned expected_byte(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    if (exp_from_ref) return ref_mem[addr-ref_base];
    offset = addr - exp_base;
    return expect_buf[offset>>BEAT_SHIFT][8*offset[BEAT_SHIFT-1:0]+:8];
  endfunction

  function automatic void check_read(input int slot, input bit abandoned);
    logic [ADDR_W-1:0] beat;
    logic [STRB_W-1:0] lanes;
    logic [DATA_W-1:0] seen;
    logic [DATA_W-1:0] expected;
    logic [7:0] want;
    bit bad;
    int index;
    rp_head = (rp_head + 1) % 256;
    rp_count--;
    if (abandoned) begin
      if (!abort_traffic) fail("read abandoned without a reset");
      return;
    end
    if (!rp_compare) return;
    for (int i = 0; i <= int'(rp_len[slot]); i++) begin
      index = rp_buf[slot] + i;
      beat  = beat_addr(rp_addr[slot], rp_len[slot], rp_size[slot], rp_burst[slot], i);
      lanes = lane_mask(beat, rp_size[slot]);
      seen  = u_client.rdata[index];
      bad   = 1'b0;
      expected = '0;
      if (rp_err_from[slot] >= 0) begin
        if ((u_client.rresp[index] == RESP_SLVERR) != (i >= rp_err_from[slot])) bad = 1'b1;
      end else if (u_client.rresp[index] == RESP_SLVERR && rp_allow_slverr) begin
        rp_slverr_beats++;
      end else if (u_client.rresp[index] != RESP_OKAY) begin
        bad = 1'b1;
      end
      for (int l = 0; l < STRB_W; l++) begin
        if (!lanes[l]) continue;
        if (rp_by_beat[slot]) want = expect_buf[index][8*l+:8];
        else want = expected_byte({beat[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(l)});
        expected[8*l+:8] = want;
        if (u_client.rresp[index] == RESP_SLVERR && (seen[8*l+:8] != 0 || want != 0)) bad = 1'b1;
        if (u_client.rresp[index] == RESP_OKAY && seen[8*l+:8] != want) bad = 1'b1;
      end
      if (bad) begin
        if (rp_mismatches < 8) begin
          $display("read mismatch: burst %h len %0d size %0d burst type %0d, beat %0d at %h, RRESP %0d",
                   rp_addr[slot], rp_len[slot] + 1, rp_size[slot], rp_burst[slot], i, beat,
                   u_client.rresp[index]);
          $display("  lanes    %h", lanes);
          $display("  expected %h", expected);
          $display("  seen     %h", seen);
        end
        rp_mismatches++;
      end
    end
  endfunction

  task automatic retire_read();
    logic [1:0] resp;
    bit abandoned;
    u_client.wait_read(rp_tag[rp_head], resp, abandoned);
    check_read(rp_head, abandoned);
  endtask

  function automatic void read_pushed(input int tag, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst, input int buf_index);
    int slot;
    slot = (rp_head + rp_count) % 256;
    rp_tag[slot] = tag;
    rp_addr[slot] = addr;
    rp_len[slot] = len;
    rp_size[slot] = size;
    rp_burst[slot] = burst;
    rp_buf[slot] = buf_index;
    rp_by_beat[slot] = read_by_beat;
    rp_err_from[slot] = read_err_from;
    rp_count++;
  endfunction

  task automatic push_read(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                           input logic [2:0] size, input logic [1:0] burst, input int buf_index);
    int tag;
    while (rp_count >= max_reads_open) retire_read();
    u_client.read_burst(id, addr, len, size, burst, buf_index, tag);
    read_pushed(tag, addr, len, size, burst, buf_index);
  endtask

  task automatic drain_reads();
    while (rp_count > 0) retire_read();
  endtask

  // Reads in slots of 256 beats, so beats of open reads never overlap.
  task automatic push_read_slot(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                                input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst);
    push_read(id, addr, len, size, burst, (rp_slot % (BufBeats / 256)) * 256);
    rp_slot++;
  endtask

  // Full-beat INCR bursts of a whole range; beat i lands in rdata[i].
  task automatic client_read(input logic [ADDR_W-1:0] addr, input int nbytes, input int burst_bytes);
    int offset;
    int chunk;
    int count;
    logic [ADDR_W-1:0] start;
    offset = 0;
    count  = 0;
    while (offset < nbytes) begin
      start = addr + ADDR_W'(offset);
      chunk = burst_bytes;
      if (chunk > nbytes - offset) chunk = nbytes - offset;
      if (chunk > 4096 - int'(start[11:0])) chunk = 4096 - int'(start[11:0]);
      push_read(SLV_ID_W'(count % read_ids), start, 8'(chunk / BEAT_BYTES - 1), 3'd5, BURST_INCR,
                offset / BEAT_BYTES);
      offset += chunk;
      count++;
    end
    drain_reads();
  endtask

  // RANDOM BURSTS
  localparam int RandomBeatsMax = 64;
  skf_tb_burst_t rb;

  // Sweep of the whole range with random lengths, then narrow, unaligned and WRAP bursts, on all IDs.
  task automatic random_read(input logic [ADDR_W-1:0] addr, input int nbytes);
    int offset;
    int room;
    int beats;
    logic [ADDR_W-1:0] start;
    exp_from_ref = 1'b0;
    exp_base = addr;
    offset = 0;
    while (offset < nbytes) begin
      start = addr + ADDR_W'(offset);
      room  = (4096 - int'(start[11:0])) / BEAT_BYTES;
      if (room > (nbytes - offset) / BEAT_BYTES) room = (nbytes - offset) / BEAT_BYTES;
      if (room > 64) room = 64;
      beats = $urandom_range(room, 1);
      push_read_slot(SLV_ID_W'($urandom_range(15, 0)), start, 8'(beats - 1), 3'd5, BURST_INCR);
      offset += beats * BEAT_BYTES;
    end
    for (int i = 0; i < 96; i++) begin
      rb = pick_burst(addr, addr + ADDR_W'(nbytes), $urandom_range(3, 1), RandomBeatsMax);
      push_read_slot(SLV_ID_W'($urandom_range(15, 0)), rb.addr, rb.len, rb.size, rb.burst);
    end
    drain_reads();
  endtask

  // COUNTERS
  // SAVED_LO is read first, so SAVED_HI returns the high bits that this read took.
  task automatic read_counters(input int s, output logic [47:0] saved, output logic [31:0] elim);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(RegCount + 12'(16 * s), low);
    reg_read(RegCount + 12'(16 * s) + 12'h4, high);
    reg_read(RegCount + 12'(16 * s) + 12'h8, elim);
    if (high[31:16] != 0) fail($sformatf("SAVED_HI(%0d) reads %h, bits 31:16 set", s, high));
    saved = {high[15:0], low};
  endtask

  task automatic expect_counters(input int s, input logic [47:0] saved, input logic [31:0] elim);
    logic [47:0] seen_saved;
    logic [31:0] seen_elim;
    read_counters(s, seen_saved, seen_elim);
    if (seen_saved != saved || seen_elim != elim) begin
      fail($sformatf("surface %0d reads SAVED %0d and ELIM %0d, the model counts %0d and %0d", s, seen_saved,
                     seen_elim, saved, elim));
    end
  endtask

  task automatic expect_tile_elim(input int s, input logic [31:0] tiles);
    logic [31:0] seen;
    reg_read(RegCount + 12'(16 * s) + 12'hC, seen);
    if (seen != tiles) fail($sformatf("surface %0d reads TILE_ELIM %0d, the model counts %0d", s, seen, tiles));
  endtask

  // Polls SAVED and ELIM of one surface while other operations run. A torn SAVED would be off by a multiple
  // of 2^32, so every value must lie between the model's counts before and after, and never go back.
  localparam int unsigned WatchDepth = 65536;
  bit watch_on = 1'b0;
  bit watch_busy = 1'b0;
  int watch_surf = 0;
  int watch_reads = 0;
  logic [47:0] watch_low_saved;
  logic [31:0] watch_low_elim;
  logic [47:0] watch_saved[0:WatchDepth-1];
  logic [31:0] watch_elim[0:WatchDepth-1];

  task automatic watch_counters();
    logic [47:0] saved;
    logic [31:0] elim;
    logic [47:0] last_saved;
    logic [31:0] last_elim;
    last_saved = watch_low_saved;
    last_elim = watch_low_elim;
    while (watch_on) begin
      read_counters(watch_surf, saved, elim);
      if (saved < last_saved || elim < last_elim) begin
        fail($sformatf("surface %0d counters went back from SAVED %0d ELIM %0d to SAVED %0d ELIM %0d", watch_surf,
                       last_saved, last_elim, saved, elim));
      end
      if (watch_reads < WatchDepth) begin
        watch_saved[watch_reads] = saved;
        watch_elim[watch_reads] = elim;
      end
      watch_reads++;
      last_saved = saved;
      last_elim = elim;

      // The APB model hands the bus to whoever asks first after a transfer, so the watch waits two edges
      // to let the player's own accesses in.
      repeat (2) @(posedge clk);
    end
    watch_busy = 1'b0;
  endtask

  task automatic watch_start(input int s, input logic [47:0] saved, input logic [31:0] elim);
    if (watch_on) fail("watch while a watch is running");
    watch_surf = s;
    watch_low_saved = saved;
    watch_low_elim = elim;
    watch_reads = 0;
    watch_on = 1'b1;
    watch_busy = 1'b1;
    fork
      watch_counters();
    join_none
  endtask

  task automatic watch_stop(input logic [47:0] saved, input logic [31:0] elim);
    int between;
    int kept;
    if (!watch_on) fail("unwatch with no watch running");
    watch_on = 1'b0;
    wait (!watch_busy);
    if (saved < watch_low_saved || elim < watch_low_elim) fail("unwatch bounds below the watch bounds");
    between = 0;
    kept = watch_reads < WatchDepth ? watch_reads : WatchDepth;
    for (int i = 0; i < kept; i++) begin
      if (watch_saved[i] > saved || watch_elim[i] > elim) begin
        fail($sformatf("surface %0d read %0d: SAVED %0d ELIM %0d, above the model's %0d and %0d", watch_surf, i,
                       watch_saved[i], watch_elim[i], saved, elim));
      end
      if (watch_saved[i] > watch_low_saved && watch_saved[i] < saved) between++;
    end
    $display("watch of surface %0d: %0d reads, %0d between SAVED %0d and %0d", watch_surf, watch_reads, between,
             watch_low_saved, saved);
    if (between == 0) fail("no SAVED read fell between the counts before and after the traffic");
  endtask

  // QOS AND THE WRITE FLOOR
  localparam logic [ADDR_W-1:0] PtQosAddr = 40'h30_0002_0000;
  localparam int PtQosBuf = 60000;  // read buffer index of the pass-through beats
  localparam int QosSlack = 8;  // cycles from a commit beat or window start to the AWQOS that shows it
  localparam int MonCycles = 262144;

  logic [15:0] qos_value = 16'h4C08;
  int floor_window = 1024;
  int floor_beats = 0;
  logic [3:0] pt_aw_qos = '0;
  logic [3:0] pt_ar_qos = '0;
  longint unsigned mon_start;
  longint unsigned mon_end;
  int commit_before[0:MonCycles];  // commit W beats before each cycle from mon_start on
  int window_cycles = 1024;  // window length the checks assume, WFLOOR.window
  int first_miss;  // results of qos_misses, best_phase and floor_misses
  int phase_misses;
  int floor_windows;
  int floor_least;

  // Commit writes at the arbiter. The floor only gives waiting commit writes priority, so a window below it
  // is a miss when a commit write was offered in every urgent cycle, or an urgent commit AW lost to a
  // pass-through AW.
  bit commit_idle[0:MonCycles];
  bit commit_passed[0:MonCycles];
`ifndef SKF_TB_NETLIST
  always @(posedge clk) begin
    if (u_dram.mon_on && cycle - mon_start < MonCycles) begin
      commit_idle[cycle-mon_start] <= !u_dut.u_mst_arb.commit_aw_valid_i && !u_dut.u_mst_arb.commit_w_valid_i;
      commit_passed[cycle-mon_start] <= u_dut.u_mst_arb.under_floor && u_dut.u_mst_arb.commit_aw_valid_i &&
          u_dut.u_mst_arb.pt_aw_ready_o;
    end
  end
`endif

  function automatic int beats_between(input longint unsigned from, input longint unsigned to);
    if (from < mon_start) from = mon_start;
    if (to < mon_start) to = mon_start;
    if (from > mon_end) from = mon_end;
    if (to > mon_end) to = mon_end;
    return commit_before[to-mon_start] - commit_before[from-mon_start];
  endfunction

  function automatic longint unsigned window_start(input longint unsigned at, input int phase);
    return at - (at + longint'(window_cycles - phase)) % longint'(window_cycles);
  endfunction

  function automatic bit urgent_at(input longint unsigned at, input int phase);
    return beats_between(window_start(at, phase), at) < floor_beats;
  endfunction

  // Commit AWs whose QoS no urgency between their grant and their first offer explains. Up to two granted AWs
  // wait in front of the master AW channel, so an AW is granted no earlier than the handshake of the AW two places
  // ahead of it, less the slack.
  function automatic int qos_misses(input int phase);
    int misses;
    bit urgent;
    bit matched;
    longint unsigned at;
    longint unsigned span;
    misses = 0;
    first_miss = -1;
    for (int i = 0; i < u_dram.mon_aw_count; i++) begin
      if (u_dram.mon_aw_id[i][5:4] != 2'd1) continue;
      urgent  = u_dram.mon_aw_qos[i] == qos_value[11:8];
      matched = 1'b0;
      span    = QosSlack;
      if (i >= 2 && u_dram.mon_aw_cycle[i-2] < u_dram.mon_aw_offered[i]) begin
        span += u_dram.mon_aw_offered[i] - u_dram.mon_aw_cycle[i-2];
      end
      for (longint unsigned d = 0; d <= span && d <= u_dram.mon_aw_offered[i] && !matched; d++) begin
        at = u_dram.mon_aw_offered[i] - d;
        if (urgent_at(at, phase) == urgent) matched = 1'b1;
      end
      if (!matched) begin
        if (first_miss < 0) first_miss = i;
        misses++;
      end
    end
    return misses;
  endfunction

  function automatic bit floor_applied(input longint unsigned opening, input int phase);
    bit waiting = 1'b1;
    for (longint unsigned at = opening; at < opening + longint'(window_cycles); at++) begin
      if (commit_passed[at-mon_start]) return 1'b1;
      if (urgent_at(at, phase) && commit_idle[at-mon_start]) waiting = 1'b0;
    end
    return waiting;
  endfunction

  // Windows wholly inside [from, to) that hold fewer commit beats than the floor although it applied.
  function automatic int floor_misses(input int phase, input longint unsigned from, input longint unsigned to);
    int misses;
    int count;
    longint unsigned opening;
    misses = 0;
    floor_windows = 0;
    floor_least = -1;
    opening = window_start(from, phase);
    if (opening < from) opening += longint'(window_cycles);
    for (; opening + longint'(window_cycles) <= to; opening += longint'(window_cycles)) begin
      count = beats_between(opening, opening + longint'(window_cycles));
      floor_windows++;
      if (floor_least < 0 || count < floor_least) floor_least = count;
      if (count < floor_beats && floor_applied(opening, phase)) misses++;
    end
    return misses;
  endfunction

  // Phase with the fewest commit AWs unexplained (phase_misses), preferring one that meets the floor.
  function automatic int best_phase(input longint unsigned from, input longint unsigned to);
    int best;
    int count;
    bit floor_met;
    best = 0;
    phase_misses = -1;
    floor_met = 1'b0;
    for (int p = 0; p < window_cycles; p++) begin
      count = qos_misses(p);
      if (phase_misses >= 0 && count > phase_misses) continue;
      if (phase_misses < 0 || count < phase_misses) begin
        phase_misses = count;
        best = p;
        floor_met = floor_misses(p, from, to) == 0;
      end else if (!floor_met && floor_misses(p, from, to) == 0) begin
        best = p;
        floor_met = 1'b1;
      end
    end
    return best;
  endfunction

  // Pass-through bursts beside the surface traffic, each read back after its B.
  task automatic pt_traffic(input int bursts);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] sent[0:3];
    logic [1:0] resp;
    bit abandoned;
    int tag;
    for (int i = 0; i < bursts; i++) begin
      repeat (256) @(posedge clk);
      addr = PtQosAddr + ADDR_W'(128 * i);
      u_client.write_burst(4'hF, addr, 8'd3, 3'd5, BURST_INCR, tag);
      for (int b = 0; b < 4; b++) begin
        sent[b] = noise();
        u_client.write_beat(sent[b], '1, b == 3);
      end
      u_client.wait_write(tag, resp, abandoned);
      if (abandoned || resp != RESP_OKAY) fail($sformatf("pass-through write at %h answered %0d", addr, resp));
      u_client.read_burst(4'hF, addr, 8'd3, 3'd5, BURST_INCR, PtQosBuf, tag);
      u_client.wait_read(tag, resp, abandoned);
      for (int b = 0; b < 4; b++) begin
        if (u_client.rresp[PtQosBuf+b] != RESP_OKAY || u_client.rdata[PtQosBuf+b] != sent[b]) begin
          fail($sformatf("pass-through read at %h beat %0d differs from the write", addr, b));
        end
      end
    end
  endtask

  // Checks the AxQOS of every master request against its class.
  task automatic check_qos_classes();
    logic [MST_ID_W-1:0] id;
    logic [3:0] qos;
    logic [3:0] want;
    int seen[0:5];  // display, write-side, pass-through AR; commit, urgent, pass-through AW
    for (int c = 0; c < 6; c++) seen[c] = 0;
    for (int i = 0; i < u_dram.mon_ar_count; i++) begin
      id  = u_dram.mon_ar_id[i];
      qos = u_dram.mon_ar_qos[i];
      if ((id[5:4] == 2'd0 && id[3:0] < 8) || id == 6'h10) begin
        want = qos_value[3:0];
        seen[0]++;
      end else if (id[5:4] == 2'd2 && id[3:0] < 8) begin
        want = qos_value[15:12];
        seen[1]++;
      end else if (id[5:4] == 2'd3) begin
        want = pt_ar_qos;
        seen[2]++;
      end else begin
        fail($sformatf("AR with ID %h outside the master ID map", id));
      end
      if (qos != want) fail($sformatf("AR %0d with ID %h carries ARQOS %h, its class has %h", i, id, qos, want));
    end
    for (int i = 0; i < u_dram.mon_aw_count; i++) begin
      id  = u_dram.mon_aw_id[i];
      qos = u_dram.mon_aw_qos[i];
      if (id[5:4] == 2'd1 && id[3:0] < 8) begin
        if (qos == qos_value[7:4]) seen[3]++;
        else if (qos == qos_value[11:8]) seen[4]++;
        else fail($sformatf("commit AW %0d with ID %h carries AWQOS %h, neither commit nor urgent", i, id, qos));
      end else if (id[5:4] == 2'd3) begin
        if (qos != pt_aw_qos) begin
          fail($sformatf("AW %0d with ID %h carries AWQOS %h, the client sent %h", i, id, qos, pt_aw_qos));
        end
        seen[5]++;
      end else begin
        fail($sformatf("AW with ID %h outside the master ID map", id));
      end
    end
    $display("QoS classes: AR display %0d, write-side %0d, pass-through %0d", seen[0], seen[1], seen[2]);
    $display("QoS classes: AW commit %0d, urgent %0d, pass-through %0d", seen[3], seen[4], seen[5]);
    for (int c = 0; c < 6; c++) if (seen[c] == 0) fail($sformatf("QoS class %0d never seen, its check did not run", c));
  endtask

  // The master monitor stops once the block is idle, and commit_before counts the commit W beats before each cycle.
  task automatic stop_monitor();
    wait_idle();
    u_dram.mon_on = 1'b0;
    mon_end = cycle;
    if (u_dram.mon_full) fail("the master monitor overflowed");
    if (mon_end - mon_start >= MonCycles) fail("the run is too long for the master monitor");
    for (int c = 0; c <= MonCycles; c++) commit_before[c] = 0;
    for (int i = 0; i < u_dram.mon_w_count; i++) begin
      if (u_dram.mon_w_id[i][5:4] == 2'd1) commit_before[u_dram.mon_w_cycle[i]-mon_start+1]++;
    end
    for (int c = 1; c <= MonCycles; c++) commit_before[c] += commit_before[c-1];
  endtask

  // A linear scan of one surface beside full-SB writes to another and a little pass-through traffic, under
  // the QoS and floor of the last floor operation, then the master QoS, priority and floor checks.
  task automatic scan_write(input logic [ADDR_W-1:0] read_addr, input int read_bytes, input int read_burst,
                            input logic [ADDR_W-1:0] write_addr, input int write_bytes, input int write_burst);
    longint unsigned write_from;
    longint unsigned write_to;
    longint unsigned scan_from;
    longint unsigned scan_to;
    longint unsigned both_to;
    longint unsigned at;
    int misses;
    int phase;
    int errors;
    int calm[0:1];  // display and write-side AR grants while the floor is met
    int urgent[0:1];
    int side;
    real scan_pct;
    real commit_rate;

    // no commit may fall into the first window from an earlier operation
    repeat (floor_window) @(posedge clk);
    rp_mismatches = 0;
    rp_allow_slverr = 1'b0;
    exp_from_ref = 1'b0;
    exp_base = read_addr;
    mon_start = cycle;
    u_dram.monitor_start();
    write_from = cycle;
    fork
      begin
        client_read(read_addr, read_bytes, read_burst);
      end
      begin
        client_write(write_addr, write_bytes, write_burst);
        write_to = cycle;
      end
      pt_traffic(16);
    join
    uncompressed_bytes += longint'(write_bytes);
    stop_monitor();
    if (rp_mismatches != 0) fail($sformatf("%0d scan beats differ from the model", rp_mismatches));

    check_qos_classes();

    // The window phase is not given, so every phase is tried. Of those that explain the most commit AWs, the
    // first that also meets the floor is kept for the checks below.
    errors = 0;
    phase = best_phase(write_from, write_to);
    if (phase_misses != 0) begin
      $display("check failed: %0d commit AWs carry a QoS that no urgency within %0d cycles explains", phase_misses,
               QosSlack);
      $display("  in windows of %0d cycles (best phase %0d)", floor_window, phase);
      void'(qos_misses(phase));
      $display("  first of them: AW %0d with ID %h offered at cycle %0d", first_miss, u_dram.mon_aw_id[first_miss],
               u_dram.mon_aw_offered[first_miss]);
      window_cycles = floor_window + 1;
      void'(best_phase(write_from, write_to));
      $display("  with windows of %0d cycles the best phase leaves %0d", window_cycles, phase_misses);
      window_cycles = floor_window;
      errors++;
    end
    misses = floor_misses(phase, write_from, write_to);
    $display("floor: phase %0d gives %0d windows of the writes, the least holds %0d commit beats", phase,
             floor_windows, floor_least);
    if (floor_windows == 0) begin
      $display("check failed: no whole window while the writes ran");
      errors++;
    end
    if (misses != 0) begin
      $display("check failed: %0d windows hold fewer than %0d commit beats with commit writes refused or always waiting",
               misses, floor_beats);
      errors++;
    end

    // AR grants while both the scan and the writes were running
    scan_from = longint'(u_client.rtime[0]);
    scan_to = scan_from;
    for (int b = 0; b < read_bytes / BEAT_BYTES; b++) begin
      if (longint'(u_client.rtime[b]) < scan_from) scan_from = longint'(u_client.rtime[b]);
      if (longint'(u_client.rtime[b]) > scan_to) scan_to = longint'(u_client.rtime[b]);
    end
    both_to = scan_to < write_to ? scan_to : write_to;
    for (int c = 0; c < 2; c++) begin
      calm[c] = 0;
      urgent[c] = 0;
    end
    for (int i = 0; i < u_dram.mon_ar_count; i++) begin
      at = u_dram.mon_ar_cycle[i];
      if (at < write_from || at > both_to || u_dram.mon_ar_id[i][5:4] == 2'd3) continue;
      side = u_dram.mon_ar_id[i][5:4] == 2'd2;
      if (urgent_at(at, phase)) urgent[side]++;
      else calm[side]++;
    end
    $display("AR grants with the floor met: display %0d, write-side %0d; below the floor: display %0d, write-side %0d",
             calm[0], calm[1], urgent[0], urgent[1]);

    // Display has no read waiting at some arbitrations, so only the shares in the two states are compared.
    if (calm[0] + calm[1] == 0 || urgent[0] + urgent[1] == 0) begin
      $display("check failed: the floor was not both met and missed while the scan and the writes ran");
      errors++;
    end else if (calm[0] * (urgent[0] + urgent[1]) <= urgent[0] * (calm[0] + calm[1])) begin
      $display("check failed: display reads take no larger share of the AR grants with the floor met than below it");
      errors++;
    end

    scan_pct = 100.0 * real'(read_bytes / BEAT_BYTES) / real'(scan_to - scan_from + 1);
    commit_rate = real'(beats_between(scan_from, scan_to + 1)) * real'(floor_window) / real'(scan_to - scan_from + 1);
    $display("MEASURE qos_scan_bytes_per_cycle_pct %0.2f", scan_pct);
    $display("MEASURE qos_commit_beats_per_window %0.2f", commit_rate);
    if (errors != 0) fail($sformatf("%0d of the QoS and floor checks failed", errors));
  endtask

  // WRITE FLOOR WINDOWS
  // Commit AWQOS against the window timeline that runs from reset, across WFLOOR writes that keep the length,
  // shorten a window that has already lasted the new length, and lengthen the window in progress. Two other
  // timelines, windows restarted by every WFLOOR write and new lengths taken only at the next window, must each
  // leave commit AWs unexplained, or the traffic did not tell them apart.
  localparam int FwEvents = 4;
  localparam logic [3:0] FwUrgentQos = 4'hC;  // QOS reset value
  longint unsigned reset_release = 0;
  bit reset_seen_low = 1'b1;
  longint unsigned fw_cycle[0:FwEvents-1];
  int fw_len[0:FwEvents-1];
  int fw_floor[0:FwEvents-1];
  int fw_count = 0;
  longint unsigned fw_start[0:MonCycles];
  int fw_floor_at[0:MonCycles];
  int fw_last_len;
  bit fw_writing = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_low = 1'b1;
    else if (reset_seen_low) begin
      reset_release = cycle;
      reset_seen_low = 1'b0;
    end
  end

  // model 0 as specified, 1 restart at every write, 2 a new length from the next window on
  function automatic void fw_timeline(input int model);
    longint unsigned start;
    int len;
    int pending;
    int floor_now;
    int e;
    start = reset_release;
    len = 1024;
    pending = -1;
    floor_now = 0;
    e = 0;
    for (longint unsigned c = reset_release; c <= mon_end; c++) begin
      while (e < fw_count && fw_cycle[e] == c) begin
        floor_now = fw_floor[e];
        if (model == 2) begin
          pending = fw_len[e] == 0 ? 1 : fw_len[e];
        end else begin
          len = fw_len[e] == 0 ? 1 : fw_len[e];
          if (model == 1) start = c;
        end
        e++;
      end
      if (c - start >= longint'(len)) begin
        start = c;
        if (pending > 0) len = pending;
        pending = -1;
      end
      if (c >= mon_start) begin
        fw_start[c-mon_start] = start;
        fw_floor_at[c-mon_start] = floor_now;
      end
    end
    fw_last_len = len;
  endfunction

  function automatic bit fw_urgent(input longint unsigned at);
    return fw_floor_at[at-mon_start] > 0 && beats_between(fw_start[at-mon_start], at) < fw_floor_at[at-mon_start];
  endfunction

  function automatic int fw_misses(input int model, input bit report);
    int misses;
    bit urgent;
    bit matched;
    longint unsigned span;
    longint unsigned at;
    fw_timeline(model);
    misses = 0;
    for (int i = 0; i < u_dram.mon_aw_count; i++) begin
      if (u_dram.mon_aw_id[i][5:4] != 2'd1) continue;
      urgent = u_dram.mon_aw_qos[i] == FwUrgentQos;
      matched = 1'b0;
      span = QosSlack;
      if (i >= 2 && u_dram.mon_aw_cycle[i-2] < u_dram.mon_aw_offered[i]) begin
        span += u_dram.mon_aw_offered[i] - u_dram.mon_aw_cycle[i-2];
      end
      for (longint unsigned d = 0; d <= span && u_dram.mon_aw_offered[i] >= mon_start + d && !matched; d++) begin
        at = u_dram.mon_aw_offered[i] - d;
        if (fw_urgent(at) == urgent) matched = 1'b1;
      end
      if (!matched) begin
        if (report && misses < 8) begin
          $display("  commit AW %0d (ID %h, AWQOS %h) offered at cycle %0d, %0d cycles into its window", i,
                   u_dram.mon_aw_id[i], u_dram.mon_aw_qos[i], u_dram.mon_aw_offered[i],
                   u_dram.mon_aw_offered[i] - fw_start[u_dram.mon_aw_offered[i]-mon_start]);
        end
        misses++;
      end
    end
    return misses;
  endfunction

  // WFLOOR written once the window in progress under the specified timeline is `age` cycles old
  task automatic fw_write(input int window, input int beats, input int age, input int after);
    longint unsigned start;
    repeat (after) @(posedge clk);
    mon_end = cycle;
    fw_timeline(0);
    start = fw_start[cycle-mon_start];
    while ((cycle - start) % longint'(fw_last_len) != longint'(age)) @(posedge clk);
    reg_write(RegWfloor, {16'(beats), 16'(window)});
    fw_cycle[fw_count] = cycle - 1;
    fw_len[fw_count] = window;
    fw_floor[fw_count] = beats;
    fw_count++;
    $display("cycle %0d: WFLOOR window %0d floor %0d written %0d cycles into a window", cycle - 1, window, beats, age);
  endtask

  task automatic floor_timeline_check(input logic [ADDR_W-1:0] addr, input int nbytes);
    int urgent;
    int commit;
    int misses[0:2];
    int offset;
    repeat (64) @(posedge clk);
    mon_start = cycle;
    u_dram.monitor_start();
    fw_count = 0;
    fw_writing = 1'b1;
    fork
      begin
        offset = 0;
        while (fw_writing) begin
          push_write(SLV_ID_W'(offset / 1024 % 16), addr + ADDR_W'(offset), 8'd31, 3'd5, BURST_INCR);
          for (int b = 0; b < 32; b++) u_client.write_beat(noise(), '1, b == 31);
          offset = (offset + 1024) % nbytes;
          repeat (40) @(posedge clk);
        end
        drain_writes();
      end
      begin
        fw_write(1024, 1, 512, 1500);
        fw_write(300, 1, 700, 3000);
        fw_write(700, 1, 100, 3000);
        repeat (2800) @(posedge clk);
        fw_writing = 1'b0;
      end
    join
    stop_monitor();
    urgent = 0;
    commit = 0;
    for (int i = 0; i < u_dram.mon_aw_count; i++) begin
      if (u_dram.mon_aw_id[i][5:4] != 2'd1) continue;
      if (u_dram.mon_aw_qos[i] == FwUrgentQos) urgent++;
      else if (u_dram.mon_aw_qos[i] == 4'h0) commit++;
      else fail($sformatf("commit AW %0d carries AWQOS %h, neither commit nor urgent", i, u_dram.mon_aw_qos[i]));
    end
    $display("floor windows: %0d commit AWs, %0d urgent, reset released at cycle %0d", commit + urgent, urgent,
             reset_release);
    for (int m = 0; m < 3; m++) misses[m] = fw_misses(m, 1'b0);
    $display("MEASURE floor_windows_misses_reset_timeline %0d", misses[0]);
    $display("MEASURE floor_windows_misses_restart_timeline %0d", misses[1]);
    $display("MEASURE floor_windows_misses_next_window_timeline %0d", misses[2]);
    if (misses[0] != 0) begin
      void'(fw_misses(0, 1'b1));
      fail($sformatf("%0d commit AWs carry a QoS that the window timeline from reset does not explain", misses[0]));
    end
    if (misses[1] == 0 || misses[2] == 0) fail("the traffic does not tell the window timelines apart");
  endtask

  // Operations of the counter and QoS tests; done is clear for any other operation.
  task automatic counter_qos_op(input string line, output bit done);
    int fields;
    string name;
    string read_file;
    string write_file;
    logic [63:0] v[0:7];
    done = 1'b1;
    if ($sscanf(line, "%s", name) != 1) name = "";
    if (name == "counters") begin
      v[3] = 0;
      if (tokens(line) == 5) fields = $sscanf(line, "%s %h %h %h %h", name, v[0], v[1], v[2], v[3]);
      else fields = $sscanf(line, "%s %h %h %h", name, v[0], v[1], v[2]);
      if (!hex_fields(line, 0) || !(tokens(line) == 4 || tokens(line) == 5) || fields != tokens(line) ||
          v[0] >= NUM_SURF || v[1] >> 48 != 0 || v[2] >> 32 != 0 || v[3] >> 32 != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) expect_counters(int'(v[0]), v[1][47:0], v[2][31:0]);
      if (!dry_run && tokens(line) == 5) expect_tile_elim(int'(v[0]), v[3][31:0]);
    end else if (name == "watch") begin
      if (!hex_fields(line, 0) || tokens(line) != 4 || $sscanf(line, "%s %h %h %h", name, v[0], v[1], v[2]) != 4 ||
          v[0] >= NUM_SURF || v[1] >> 48 != 0 || v[2] >> 32 != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) watch_start(int'(v[0]), v[1][47:0], v[2][31:0]);
    end else if (name == "unwatch") begin
      if (!hex_fields(line, 0) || tokens(line) != 3 || $sscanf(line, "%s %h %h", name, v[0], v[1]) != 3 ||
          v[0] >> 48 != 0 || v[1] >> 32 != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) watch_stop(v[0][47:0], v[1][31:0]);
    end else if (name == "floor") begin
      if (!hex_fields(line, 0) || tokens(line) != 6 ||
          $sscanf(line, "%s %h %h %h %h %h", name, v[0], v[1], v[2], v[3], v[4]) != 6 || v[0] >> 16 != 0 ||
          v[1] >> 32 != 0 || v[1][15:0] == 0 || v[1][31:16] == 0 || v[4] >> 8 != 0) begin
        fail({"bad operation: ", line});
      end
      qos_value = v[0][15:0];
      floor_window = int'(v[1][15:0]);
      window_cycles = floor_window;
      floor_beats = int'(v[1][31:16]);
      pt_aw_qos = v[4][7:4];
      pt_ar_qos = v[4][3:0];
      if (!dry_run) begin
        reg_write(RegQos, {16'h0, qos_value});
        reg_write(RegWfloor, v[1][31:0]);
        u_dram.bp_ar = 0;
        u_dram.bp_aw = 0;
        u_dram.ar_gap = int'(v[2]);
        u_dram.aw_gap = int'(v[3]);
        u_client.aw_qos = pt_aw_qos;
        u_client.ar_qos = pt_ar_qos;
      end
    end else if (name == "floor_windows") begin
      if (!hex_fields(line, 0) || tokens(line) != 3 || $sscanf(line, "%s %h %h", name, v[0], v[1]) != 3 ||
          v[0][9:0] != 0 || v[1] == 0 || v[1][9:0] != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) floor_timeline_check(v[0][ADDR_W-1:0], int'(v[1]));
    end else if (name == "scan_write") begin
      if (!hex_fields(line, 32'h110) || tokens(line) != 9 ||
          $sscanf(line, "%s %h %h %h %s %h %h %h %s", name, v[0], v[1], v[2], read_file, v[3], v[4], v[5],
                  write_file) != 9 || v[0][4:0] != 0 || v[3][4:0] != 0 || v[1] == 0 || v[4] == 0 ||
          v[1] % v[2] != 0 || v[4] % v[5] != 0 || v[2] % BEAT_BYTES != 0 || v[5] % BEAT_BYTES != 0) begin
        fail({"bad operation: ", line});
      end
      load_hex(read_file, int'(v[1]) / BEAT_BYTES, 1);
      load_hex(write_file, int'(v[4]) / BEAT_BYTES, 0);
      if (!dry_run) scan_write(v[0][ADDR_W-1:0], int'(v[1]), int'(v[2]), v[3][ADDR_W-1:0], int'(v[4]), int'(v[5]));
    end else begin
      done = 1'b0;
    end
  endtask

  // OPERATIONS PLAYER
  // Tokens after the first must be hex numbers, except those flagged as file names.
  function automatic bit hex_fields(input string line, input int unsigned file_mask);
    int unsigned count;
    bit in_token;
    bit digit;
    count = 0;
    in_token = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == 8'd9 || line[i] == "\n" || line[i] == 8'd13) begin
        in_token = 1'b0;
      end else begin
        if (!in_token) count++;
        in_token = 1'b1;
        digit = (line[i] >= "0" && line[i] <= "9") || (line[i] >= "a" && line[i] <= "f") ||
            (line[i] >= "A" && line[i] <= "F");
        if (count > 1 && ((file_mask >> (count - 1)) & 1) == 0 && !digit) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int tokens(input string line);
    int count;
    bit in_token;
    count  = 0;
    in_token = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == 8'd9 || line[i] == "\n" || line[i] == 8'd13) begin
        in_token = 1'b0;
      end else if (!in_token) begin
        in_token = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  task automatic op_write(input logic [ADDR_W-1:0] addr, input int nbytes, input int burst_bytes,
                          input string file);
    real percent;
    if (addr[4:0] != 0 || nbytes % BEAT_BYTES != 0 || nbytes == 0 || burst_bytes % BEAT_BYTES != 0 ||
        burst_bytes == 0) begin
      fail("write operation not in whole beats");
    end
    load_hex(file, nbytes / BEAT_BYTES, 0);
    if (!frame_valid) begin
      for (int i = 0; i < nbytes / BEAT_BYTES; i++) frame_buf[i] = data_buf[i];
      frame_valid = 1'b1;
      frame_addr  = addr;
      frame_bytes = nbytes;
    end
    if (burst_override != 0) burst_bytes = burst_override;
    if (measure_writes) u_client.measure_reset();
    client_write(addr, nbytes, burst_bytes);
    uncompressed_bytes += longint'(nbytes);
    if (measure_writes) begin
      measure_writes = 1'b0;
      percent = 100.0 * real'(u_client.w_beats) / real'(u_client.last_w_cycle - u_client.first_aw_cycle + 1);
      $display("MEASURE write_accept_pct%s %0.2f", write_label, percent);
      target({"write_accept_pct", write_label}, percent, 95.0, 1'b1);
    end
  endtask

  task automatic op_read(input logic [ADDR_W-1:0] addr, input int nbytes, input int burst_bytes,
                         input string file, input int resp);
    if (addr[4:0] != 0 || nbytes % BEAT_BYTES != 0 || nbytes == 0 || burst_bytes % BEAT_BYTES != 0 ||
        burst_bytes == 0) begin
      fail("read operation not in whole beats");
    end
    if (resp != 0 && resp != 2) fail($sformatf("read operation with response %0d", resp));
    load_hex(file, nbytes / BEAT_BYTES, 1);
    rp_mismatches = 0;
    rp_slverr_beats = 0;
    rp_allow_slverr = resp == 2;
    exp_from_ref = 1'b0;
    exp_base = addr;
    if (random_reads) begin
      random_read(addr, nbytes);
    end else if (measure_scan) begin
      measure_scan = 1'b0;
      scan(addr, nbytes, burst_bytes);
    end else begin
      client_read(addr, nbytes, burst_bytes);
    end
    if (rp_mismatches != 0) fail($sformatf("%0d read beats differ from %s", rp_mismatches, file));
    if (resp == 2 && rp_slverr_beats == 0) fail($sformatf("read of %s expected SLVERR and saw none", file));
  endtask

  // RREADY low for a number of cycles, beside the operations that follow
  int r_holds = 0;
  int unsigned rready_saved;

  task automatic hold_r(input int cycles);
    if (r_holds == 0) rready_saved = u_client.rready_low;
    r_holds++;
    u_client.rready_low = 100;
    fork
      begin
        repeat (cycles) @(posedge clk);
        r_holds--;
        if (r_holds == 0) u_client.rready_low = rready_saved;
      end
    join_none
  endtask

  // OPERATION PROCESSES
  // Each group of operations runs in a process of its own, so the simulator compiles the groups apart and the
  // build spreads them over its jobs. The player hands one line at a time to the group that owns it and waits
  // until the group has finished it.
  localparam int OpNone = 0;
  localparam int OpControl = 1;
  localparam int OpReset = 2;
  localparam int OpTraffic = 3;
  localparam int OpEither = 4;
  localparam int OpBurst = 5;
  localparam int OpMemory = 6;
  localparam int OpCounter = 7;
  localparam int OpTexture = 8;

  int op_group = OpNone;  // group working on op_line
  string op_line;
  string op_name;

  `include "dv/tb/skf_tb_tex_ops.svh"

  // PREFIX FLOOR
  // A read of one SB on either port shows the image after some prefix of the W beats of the write in flight, which
  // writes the SB in row order. data_buf holds the rows before the write and expect_buf those after it. The rows
  // seen bound the prefix to [low, high], and a read accepted after an earlier one has returned data must allow
  // a prefix at or above the earlier read's low bound.
  localparam int PrefixBuf = BufBeats - 256;
  localparam int PrefixSbs = 64;
  logic [ADDR_W-1:0] prefix_sb[0:PrefixSbs-1];
  int prefix_floor[0:PrefixSbs-1];
  int prefix_count = 0;

  task automatic read_prefix(input bit texture, input logic [ADDR_W-1:0] addr, input int beats, input int row0);
    logic [DATA_W-1:0] seen;
    logic [1:0] resp;
    logic [ADDR_W-1:0] sb;
    bit abandoned;
    int entry;
    bit is_old;
    bit is_new;
    int tag;
    int low;
    int high;
    int floor_now;
    if (rp_count != 0 || tx_issued != tx_retired) fail("read_prefix with other reads open");
    if (texture) begin
      u_tex_client.read_burst(4'h6, addr, 8'(beats - 1), 3'd5, BURST_INCR, PrefixBuf, tag);
      u_tex_client.wait_read(tag, resp, abandoned);
    end else begin
      u_client.read_burst(4'h6, addr, 8'(beats - 1), 3'd5, BURST_INCR, PrefixBuf, tag);
      u_client.wait_read(tag, resp, abandoned);
    end
    if (abandoned) fail("read_prefix read abandoned");
    low = 0;
    high = 256;
    for (int i = 0; i < beats; i++) begin
      seen = texture ? u_tex_client.rdata[PrefixBuf+i] : u_client.rdata[PrefixBuf+i];
      resp = texture ? u_tex_client.rresp[PrefixBuf+i] : u_client.rresp[PrefixBuf+i];
      is_old = seen == data_buf[i];
      is_new = seen == expect_buf[i];
      if (resp != RESP_OKAY || !(is_old || is_new)) begin
        $display("read_prefix beat %0d (row %0d): RRESP %0d, neither the old nor the new row", i, row0 + i, resp);
        $display("  seen %h", seen);
        $display("  old  %h", data_buf[i]);
        $display("  new  %h", expect_buf[i]);
        fail($sformatf("%s read at %h returned a row of no write prefix", texture ? "texture" : "display", addr));
      end
      if (is_new && !is_old && row0 + i + 1 > low) low = row0 + i + 1;
      if (is_old && !is_new && row0 + i < high) high = row0 + i;
    end
    sb = addr - ADDR_W'(32 * row0);
    entry = -1;
    for (int e = 0; e < prefix_count; e++) if (prefix_sb[e] == sb) entry = e;
    if (entry < 0) begin
      if (prefix_count == PrefixSbs) fail("read_prefix on too many SBs");
      entry = prefix_count;
      prefix_sb[entry] = sb;
      prefix_floor[entry] = 0;
      prefix_count++;
    end
    floor_now = prefix_floor[entry];
    $display("read_prefix: %s read at %h shows a prefix in [%0d, %0d], floor %0d", texture ? "texture" : "display",
             addr, low, high, floor_now);
    if (low > high) fail($sformatf("read at %h shows new rows above old ones", addr));
    if (high < floor_now) begin
      fail($sformatf("%s read at %h shows at most %0d W beats of its SB, an earlier read showed %0d",
                     texture ? "texture" : "display", addr, high, floor_now));
    end
    if (low > floor_now) prefix_floor[entry] = low;
  endtask

  // String compares rather than a case on the name, which Icarus Verilog does not match.
  function automatic int group_of(input string op);
    if (op == "desc") return OpControl;
    if (op == "frame") return OpControl;
    if (op == "frame_start") return OpControl;
    if (op == "frame_wait") return OpControl;
    if (op == "hold_r") return OpControl;
    if (op == "measure_write") return OpControl;
    if (op == "measure_scan") return OpControl;
    if (op == "inval") return OpControl;
    if (op == "idle") return OpControl;
    if (op == "expect_irq") return OpControl;
    if (op == "first_access") return OpControl;
    if (op == "expect_status") return OpControl;
    if (op == "wait") return OpControl;
    if (op == "backpressure") return OpControl;
    if (op == "wreg") return OpControl;
    if (op == "rreg") return OpControl;
    if (op == "apb_err") return OpControl;
    if (op == "dram_latency") return OpControl;
    if (op == "reset") return OpReset;
    if (op == "reset_after_b") return OpReset;
    if (op == "wait_reset") return OpReset;
    if (op == "cut_range") return OpReset;
    if (op == "reset_at_write") return OpReset;
    if (op == "write") return OpTraffic;
    if (op == "read") return OpTraffic;
    if (op == "read_either") return OpEither;
    if (op == "read_either_err") return OpEither;
    if (op == "read_either_prefix") return OpEither;
    if (op == "read_lost") return OpEither;
    if (op == "pt_read_rates") return OpEither;
    if (op == "aw") return OpBurst;
    if (op == "w_rest") return OpBurst;
    if (op == "ar") return OpBurst;
    if (op == "ar_err") return OpBurst;
    if (op == "read_prefix") return OpEither;
    if (op == "floor_windows") return OpCounter;
    if (op == "sync") return OpBurst;
    if (op == "check") return OpMemory;
    if (op == "region") return OpMemory;
    if (op == "poke") return OpMemory;
    if (op == "count_writes") return OpMemory;
    if (op == "count_bursts") return OpMemory;
    if (op == "count_reset") return OpMemory;
    if (op == "measure_bytes") return OpMemory;
    if (op == "inject_write_error") return OpMemory;
    if (op == "inject_read_error") return OpMemory;
    if (op == "inject_write_error_stored") return OpMemory;
    if (op == "pool_check") return OpMemory;
    if (op == "pool_invariant") return OpMemory;
    if (op == "counters") return OpCounter;
    if (op == "watch") return OpCounter;
    if (op == "unwatch") return OpCounter;
    if (op == "floor") return OpCounter;
    if (op == "scan_write") return OpCounter;
    if (tex_op(op)) return OpTexture;
    return OpNone;
  endfunction

  task automatic run_ops();
    int fd;
    int line_number;
    int ops;
    int group;
    string line;
    string op;
    fd = $fopen({case_dir, "/ops.txt"}, "r");
    if (fd == 0) fail($sformatf("can't open %s/ops.txt", case_dir));
    line_number = 0;
    ops = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      op = "";
      if (tokens(line) == 0 || $sscanf(line, "%s", op) != 1 || op[0] == "#") continue;
      while (line.len() > 0 && (line[line.len() - 1] == "\n" || line[line.len() - 1] == 8'd13)) begin
        line = line.substr(0, line.len() - 2);
      end
      current_op = $sformatf("ops.txt line %0d: %s", line_number, line);
      ops++;
      group = group_of(op);
      if (group == OpNone) fail({"unknown operation: ", line});
      if (group != OpCounter && group != OpTexture &&
          !hex_fields(line, op == "check" ? 32'h2 : (op == "write" || op == "read") ? 32'h10 :
                      (op == "aw" || op == "ar" || op == "ar_err") ? 32'h40 :
                      op == "read_prefix" ? 32'h60 :
                      (op == "read_either" || op == "read_either_err" || op == "read_either_prefix" ||
                       op == "read_lost") ? 32'h60 :
                      op == "pt_read_rates" ? 32'h8 : op == "pool_check" ? 32'h2 :
                      (op == "measure_write" || op == "measure_scan" || op == "measure_bytes") ? 32'h2 : 32'h0)) begin
        fail({"bad number in operation: ", line});
      end
      op_line = line;
      op_name = op;
      op_group = group;
      wait (op_group == OpNone);
      note_progress();
    end
    $fclose(fd);
    if (ops == 0) fail("ops.txt holds no operation");
    if (cut_armed) fail("ops.txt ends with a reset armed");
    if (frame_open) fail("ops.txt ends with a FRAME open");
    if (held_open || rp_count != 0 || wp_count != 0) fail("ops.txt ends with bursts open, sync missing");
    if (tx_loaded != tx_retired || tw_count != 0) fail("ops.txt ends with texture bursts open, tex_sync missing");
    current_op = "end of ops.txt";
  endtask

  task automatic ops_control(input string line, input string op);
    int fields;
    string token;
    logic [63:0] v[0:8];
    logic [31:0] status;
    bit slverr;
    longint unsigned count;
    if (op == "desc") begin
      v[8] = 0;
      fields = tokens(line) == 9 ? $sscanf(line, "%s %h %h %h %h %h %h %h %h", op, v[0], v[1], v[2], v[3], v[4],
                                           v[5], v[6], v[7]) :
          tokens(line) == 10 ? $sscanf(line, "%s %h %h %h %h %h %h %h %h %h", op, v[0], v[1], v[2], v[3], v[4],
                                       v[5], v[6], v[7], v[8]) - 1 : 0;
      if (fields != 9 || v[0] >= NUM_SURF || v[1] > 7 || v[2] > 7 || v[4] == 0 || v[4] >> SIZE_W != 0 ||
          v[8] >> SIZE_W != 0) begin
        fail({"bad operation: ", line});
      end
      for (int i = 3; i < 8; i++) begin
        if (i != 4 && (v[i][PAGE_SHIFT-1:0] != 0 || v[i] >> ADDR_W != 0)) fail({"unaligned address: ", line});
      end
      desc_valid[v[0]] = 1'b1;
      desc_fmt[v[0]] = v[1][2:0];
      desc_elim[v[0]] = v[2][0];
      desc_tile_elim[v[0]] = v[2][1];
      desc_compact[v[0]] = v[2][2];
      desc_base[v[0]] = v[3][ADDR_W-1:0];
      desc_pages[v[0]] = v[4];
      desc_hdr[v[0]] = v[5][ADDR_W-1:0];
      desc_body[v[0]] = v[6][ADDR_W-1:0];
      desc_sig[v[0]] = v[7][ADDR_W-1:0];
      desc_plane[v[0]] = int'(v[8]);
      if (!dry_run) program_desc(int'(v[0]));
    end else if (op == "frame" || op == "frame_start" || op == "frame_wait") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (op == "frame_start" && frame_open) fail("frame_start while another FRAME is open");
      if (op == "frame_wait" && !frame_open) fail("frame_wait with no FRAME open");
      if (op != "frame") frame_open = op == "frame_start";
      if (!dry_run && op != "frame_wait") frame_start();
      if (!dry_run && op != "frame_start") frame_wait();
    end else if (op == "hold_r") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) hold_r(int'(v[0]));
    end else if (op == "measure_write" || op == "measure_scan") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %s", op, token) != 2) fail({"bad operation: ", line});
      if (op == "measure_write") write_label = {"_", token};
      else scan_label = {"_", token};
      if (op == "measure_write" && test_name == "write_throughput") measure_writes = 1'b1;
      if (op == "measure_scan" && test_name == "scan_throughput") measure_scan = 1'b1;
    end else if (op == "inval") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) begin
        reg_write(RegInvalMask, v[0][31:0]);
        reg_write(RegCtrl, 32'h2);
        wait_frame_done();
      end
    end else if (op == "idle") begin
      if (tokens(line) != 1 || $sscanf(line, "%s", op) != 1) fail({"bad operation: ", line});
      if (!dry_run) wait_idle();
    end else if (op == "expect_irq") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) begin
        reg_read(RegIrqStatus, status);
        if ((status & v[0][31:0]) != v[0][31:0]) fail($sformatf("IRQ_STATUS %h lacks %h", status, v[0][31:0]));
        reg_write(RegIrqStatus, v[0][31:0]);
      end
    end else if (op == "first_access") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      first_access = 1'b1;
    end else if (op == "expect_status") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4) fail({"bad operation: ", line});
      if (!dry_run) begin
        count = cycle + v[2];
        do begin
          reg_read(RegStatus, status);
          if ((status & v[0][31:0]) != v[1][31:0]) begin
            fail($sformatf("STATUS %h, expected %h under mask %h", status, v[1][31:0], v[0][31:0]));
          end
        end while (cycle < count);
      end
    end else if (op == "wait") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) repeat (int'(v[0])) @(posedge clk);
    end else if (op == "backpressure") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3 || v[0] > 100 || v[1] > 100) begin
        fail({"bad operation: ", line});
      end
      u_client.set_backpressure(int'(v[0]), int'(v[0]) / 2);
      u_dram.set_backpressure(int'(v[1]));
    end else if (op == "wreg") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3 || v[0] > 12'hFFC || v[0][1:0] != 0 ||
          v[1] >> 32 != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) reg_write(v[0][11:0], v[1][31:0]);
      pool_reg_written(v[0][11:0], v[1][31:0]);
    end else if (op == "rreg") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4 || v[0] > 12'hFFC ||
          v[0][1:0] != 0 || v[1] >> 32 != 0 || v[2] >> 32 != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) begin
        reg_read(v[0][11:0], status);
        if ((status & v[1][31:0]) != v[2][31:0]) begin
          fail($sformatf("register %h reads %h, expected %h under mask %h", v[0][11:0], status, v[2][31:0], v[1][31:0]));
        end
      end
    end else if (op == "apb_err") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2 || v[0] > 12'hFFC || v[0][1:0] != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) begin
        u_apb.write(v[0][11:0], '0, 4'hF, slverr);
        if (!slverr) fail($sformatf("write of register %h without PSLVERR", v[0][11:0]));
        u_apb.read(v[0][11:0], status, slverr);
        if (!slverr || status != '0) fail($sformatf("read of register %h: PSLVERR %0d, data %h", v[0][11:0], slverr, status));
      end
    end else if (op == "dram_latency") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2 || v[0] >> 16 != 0) fail({"bad operation: ", line});
      u_dram.latency = v[0] == 0 ? dram_latency : int'(v[0]);
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_reset(input string line, input string op);
    logic [63:0] v[0:8];
    if (op == "reset") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (!dry_run) block_reset(1'b0);
    end else if (op == "reset_after_b") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3) fail({"bad operation: ", line});
      if (cut_armed) fail("a reset is already armed");
      cut_armed = 1'b1;
      if (!dry_run) u_dram.arm_trigger(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0]);
    end else if (op == "wait_reset") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (!cut_armed) fail("wait_reset with no reset armed");
      if (!dry_run) begin
        cut_waiting = 1'b1;
        wait (cut_done);
        cut_waiting = 1'b0;
        cut_done = 1'b0;
      end
      cut_armed = 1'b0;
    end else if (op == "cut_range") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3) fail({"bad operation: ", line});
      if (!dry_run) u_dram.add_cut_range(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0]);
    end else if (op == "reset_at_write") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (cut_armed) fail("a reset is already armed");
      cut_armed = 1'b1;
      if (!dry_run) u_dram.arm_cut(int'(v[0]));
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_traffic(input string line, input string op);
    string file;
    logic [63:0] v[0:8];
    if (op == "write") begin
      if (tokens(line) != 5 || $sscanf(line, "%s %h %h %h %s", op, v[0], v[1], v[2], file) != 5) begin
        fail({"bad operation: ", line});
      end
      if (dry_run) load_hex(file, int'(v[1]) / BEAT_BYTES, 0);
      else op_write(v[0][ADDR_W-1:0], int'(v[1]), int'(v[2]), file);
    end else if (op == "read") begin
      if (tokens(line) != 6 || $sscanf(line, "%s %h %h %h %s %h", op, v[0], v[1], v[2], file, v[3]) != 6) begin
        fail({"bad operation: ", line});
      end
      if (dry_run) load_hex(file, int'(v[1]) / BEAT_BYTES, 1);
      else op_read(v[0][ADDR_W-1:0], int'(v[1]), int'(v[2]), file, int'(v[3]));
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_either(input string line, input string op);
    string file;
    string token;
    logic [63:0] v[0:8];
    if (op == "read_either" || op == "read_either_err" || op == "read_either_prefix" || op == "read_lost") begin
      v[4] = '0;
      if (op == "read_either_prefix" || op == "read_lost") begin
        if (tokens(line) != 8 ||
            $sscanf(line, "%s %h %h %h %h %s %s %h", op, v[0], v[1], v[2], v[3], file, token, v[4]) != 8) begin
          fail({"bad operation: ", line});
        end
      end else if (tokens(line) != 7 ||
                   $sscanf(line, "%s %h %h %h %h %s %s", op, v[0], v[1], v[2], v[3], file, token) != 7) begin
        fail({"bad operation: ", line});
      end
      if (v[0][4:0] != 0 || v[1] == 0 || v[3] == 0 || v[1] % v[3] != 0 || v[3] % BEAT_BYTES != 0 ||
          v[2] % BEAT_BYTES != 0 || op != "read_lost" && v[1] / v[3] < 64 && v[4] >> (v[1] / v[3]) != 0 ||
          op == "read_lost" && (v[1] / v[3] > 64 || v[4] >> 20 != 0)) begin
        fail({"bad operation: ", line});
      end
      load_hex(file, int'(v[1]) / BEAT_BYTES, 0);
      load_hex(token, int'(v[1]) / BEAT_BYTES, 1);
      if (!dry_run) begin
        rp_compare = 1'b0;
        client_read(v[0][ADDR_W-1:0], int'(v[1]), int'(v[2]));
        rp_compare = 1'b1;
        if (op == "read_lost") check_lost(int'(v[1]), int'(v[3]), v[4][19:0]);
        else if (op != "read_either_err") check_either(int'(v[1]), int'(v[3]), v[4]);
        else check_either_err(int'(v[1]), int'(v[3]));
      end
    end else if (op == "read_prefix") begin
      if (tokens(line) != 7 || $sscanf(line, "%s %h %h %h %h %s %s", op, v[0], v[1], v[2], v[3], file, token) != 7 ||
          v[0] > 1 || v[1][4:0] != 0 || v[2] == 0 || v[2] > 256 || v[3] + v[2] > 256) begin
        fail({"bad operation: ", line});
      end
      load_hex(file, int'(v[2]), 0);
      load_hex(token, int'(v[2]), 1);
      if (!dry_run) read_prefix(v[0][0], v[1][ADDR_W-1:0], int'(v[2]), int'(v[3]));
    end else if (op == "pt_read_rates") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %s", op, v[0], v[1], file) != 4 || v[0][8:0] != 0 ||
          v[1] == 0 || v[1] % 512 != 0) begin
        fail({"bad operation: ", line});
      end
      load_hex(file, int'(v[1]) / BEAT_BYTES, 1);
      if (!dry_run) pt_read_rates(v[0][ADDR_W-1:0], int'(v[1]));
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_burst(input string line, input string op);
    int buf_index;
    string file;
    logic [63:0] v[0:8];
    if (op == "aw") begin
      if (tokens(line) != 8 || $sscanf(line, "%s %h %h %h %h %h %s %h", op, v[0], v[1], v[2], v[3], v[4], file,
                                        v[5]) != 8 || v[0] >> SLV_ID_W != 0 || v[2] > 255 || v[3] > BEAT_SHIFT ||
          v[4] > 2 || v[5] > v[2] + 1) begin
        fail({"bad operation: ", line});
      end
      if (held_open) fail("aw while the W beats of another burst are held");
      load_beats(file, int'(v[2]) + 1);
      if (!dry_run) begin
        push_write(SLV_ID_W'(v[0]), v[1][ADDR_W-1:0], v[2][7:0], v[3][2:0], v[4][1:0]);
        held_last = int'(v[2]);
        for (int b = 0; b < int'(v[5]); b++) u_client.write_beat(held_data[b], held_strb[b], b == held_last);
        held_next = int'(v[5]);
        held_open = held_next <= held_last;
      end
    end else if (op == "w_rest") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (!dry_run) begin
        if (!held_open) fail("w_rest with no beats held");
        for (int b = held_next; b <= held_last; b++) u_client.write_beat(held_data[b], held_strb[b], b == held_last);
        held_open = 1'b0;
      end
    end else if (op == "ar" || op == "ar_err") begin
      v[5] = '1;
      if (op == "ar" && (tokens(line) != 7 ||
                         $sscanf(line, "%s %h %h %h %h %h %s", op, v[0], v[1], v[2], v[3], v[4], file) != 7) ||
          op == "ar_err" && (tokens(line) != 8 ||
                             $sscanf(line, "%s %h %h %h %h %h %s %h", op, v[0], v[1], v[2], v[3], v[4], file,
                                     v[5]) != 8 || v[5] > v[2]) ||
          v[0] >> SLV_ID_W != 0 || v[2] > 255 || v[3] > BEAT_SHIFT || v[4] > 2) begin
        fail({"bad operation: ", line});
      end
      buf_index = (rp_slot % (BufBeats / 256)) * 256;
      load_hex_at(file, int'(v[2]) + 1, 1, buf_index);
      if (!dry_run) begin
        rp_allow_slverr = 1'b0;
        read_by_beat = 1'b1;
        read_err_from = op == "ar_err" ? int'(v[5]) : -1;
        push_read(SLV_ID_W'(v[0]), v[1][ADDR_W-1:0], v[2][7:0], v[3][2:0], v[4][1:0], buf_index);
        read_by_beat = 1'b0;
        read_err_from = -1;
      end
      rp_slot++;
    end else if (op == "sync") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (held_open) fail("sync while W beats are held");
      if (!dry_run) begin
        rp_allow_slverr = 1'b0;
        drain_reads();
        drain_writes();
        if (rp_mismatches != 0) fail($sformatf("%0d read beats differ from their files", rp_mismatches));
        rp_mismatches = 0;
      end
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_memory(input string line, input string op);
    int fields;
    int errors;
    string file;
    string token;
    logic [63:0] v[0:8];
    logic [DATA_W-1:0] data;
    longint unsigned count;
    if (op == "check") begin
      case (tokens(line))
        2: fields = $sscanf(line, "%s %s", op, file);
        4: fields = $sscanf(line, "%s %s %h %h", op, file, v[0], v[1]);
        6: fields = $sscanf(line, "%s %s %h %h %h %h", op, file, v[0], v[1], v[2], v[3]);
        8: fields = $sscanf(line, "%s %s %h %h %h %h %h %h", op, file, v[0], v[1], v[2], v[3], v[4], v[5]);
        10: fields = $sscanf(line, "%s %s %h %h %h %h %h %h %h %h", op, file, v[0], v[1], v[2], v[3], v[4], v[5],
                             v[6], v[7]);
        default: fields = 0;
      endcase
      if (fields != tokens(line)) fail({"bad operation: ", line});
      u_dram.window_count = (fields - 2) / 2;
      for (int w = 0; w < u_dram.window_count; w++) begin
        u_dram.window_lo[w] = v[2*w][ADDR_W-1:0];
        u_dram.window_hi[w] = v[2*w+1][ADDR_W-1:0];
      end
      u_dram.request_path = {case_dir, "/", file};
      u_dram.request = u_dram.RequestImage;
      wait (u_dram.request == u_dram.RequestNone);
      errors = u_dram.request_result;
      u_dram.window_count = 0;
      if (errors < 0 || u_dram.image_parse_errors != 0 || (errors != 0 && !dry_run)) fail($sformatf("memory image differs from %s in %0d beats", file, errors));
    end else if (op == "region") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3) fail({"bad operation: ", line});
      u_dram.add_region(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0]);
    end else if (op == "poke") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %s", op, v[0], token) != 3 || token.len() != 2 * BEAT_BYTES ||
          $sscanf(token, "%h", data) != 1 || v[0][4:0] != 0) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) u_dram.poke(v[0][ADDR_W-1:0], data);
    end else if (op == "count_writes" || op == "count_bursts") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4) fail({"bad operation: ", line});
      count = u_dram.count_range(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0], op == "count_bursts");
      if (count != v[2] && !dry_run) begin
        fail($sformatf("%0d write %s in [%h, %h), the model gives %0d", count,
                       op == "count_bursts" ? "bursts start" : "beats land", v[0], v[1], v[2]));
      end
    end else if (op == "count_reset") begin
      if (tokens(line) != 1 || $sscanf(line, "%s", op) != 1) fail({"bad operation: ", line});
      u_dram.count_reset();
      count_mark = u_dram.total_write_beats;
    end else if (op == "measure_bytes") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %s %h", op, token, v[0]) != 3) fail({"bad operation: ", line});
      count = (u_dram.total_write_beats - count_mark) * BEAT_BYTES;
      $display("MEASURE dram_write_bytes_%s %0d (model %0d)", token, count, v[0]);
      if (count != v[0] && !dry_run) begin
        fail($sformatf("%0d bytes written since count_reset, the model wrote %0d", count, v[0]));
      end
    end else if (op == "inject_write_error") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4) fail({"bad operation: ", line});
      if (!dry_run) u_dram.inject_write_error(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0], int'(v[2]));
    end else if (op == "inject_read_error" || op == "inject_write_error_stored") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run && op == "inject_read_error") begin
        u_dram.inject_read_error(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0], int'(v[2]));
      end else if (!dry_run) begin
        u_dram.inject_stored_write_error(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0], int'(v[2]));
      end
    end else if (op == "pool_check") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %s", op, file) != 2) fail({"bad operation: ", line});
      pool_check(file);
    end else if (op == "pool_invariant") begin
      if (tokens(line) % 2 != 1) fail({"bad operation: ", line});
      if (!dry_run) pool_invariant_check(line.substr(op.len(), line.len() - 1));
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  task automatic ops_counter(input string line, input string op);
    bit done;
    counter_qos_op(line, done);
    if (!done) fail({"unknown operation: ", line});
  endtask

  initial forever begin
    wait (op_group == OpControl);
    ops_control(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpReset);
    ops_reset(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpTraffic);
    ops_traffic(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpEither);
    ops_either(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpBurst);
    ops_burst(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpMemory);
    ops_memory(op_line, op_name);
    op_group = OpNone;
  end

  initial forever begin
    wait (op_group == OpCounter);
    ops_counter(op_line, op_name);
    op_group = OpNone;
  end

  // MEASUREMENTS
  task automatic target(input string name, input real value, input real limit, input bit at_least);
    bit pass;
    pass = at_least ? value >= limit : value <= limit;
    if (pass) $display("TARGET %s %0.2f %0.2f PASS", name, value, limit);
    else if (targets_advisory) $display("TARGET %s %0.2f %0.2f MISS (advisory)", name, value, limit);
    else $display("TARGET %s %0.2f %0.2f MISS", name, value, limit);
    if (!pass && !targets_advisory) target_misses++;
  endtask

  function automatic longint signed body_time(input int s, input int sb);
    return u_dram.body_last_cycle[s*4096+sb];
  endfunction

  // Linear scan of a surface: bytes a cycle from the first to the last R beat, and for every SB with a body
  // the cycles from its last body beat on the master to its first beat on the slave.
  task automatic scan(input logic [ADDR_W-1:0] addr, input int nbytes, input int burst_bytes);
    int s;
    int sb_bytes;
    int sb;
    longint signed latency;
    longint signed worst;
    real percent;
    u_client.measure_reset();
    u_dram.body_times_reset();
    client_read(addr, nbytes, burst_bytes);
    percent = 100.0 * real'(u_client.r_beats) / real'(u_client.last_r_cycle - u_client.first_r_cycle + 1);
    $display("MEASURE scan_bytes_per_cycle_pct%s %0.2f", scan_label, percent);
    target({"scan_bytes_per_cycle_pct", scan_label}, percent, 90.0, 1'b1);
    if (sb_bytes_at(addr) == 0) fail("scan outside every surface");
    s = found_surf;
    worst = -1000000;
    for (int offset = 0; offset < nbytes; offset += sb_bytes) begin
      sb_bytes = sb_bytes_at(addr + ADDR_W'(offset));
      sb = found_sb;
      if (found_surf != s) fail("scan leaves its surface");
      if (body_time(s, sb) < 0) continue;
      latency = longint'(u_client.rtime[offset/BEAT_BYTES]) - body_time(s, sb);
      if (latency > worst) worst = latency;
    end
    if (worst == -1000000) fail("scan fetched no body");
    $display("MEASURE first_data_latency_max%s %0d", scan_label, worst);
    target({"first_data_latency_max", scan_label}, real'(worst), 14.0, 1'b0);
  endtask

  // Pass-through reads of 16-beat INCR bursts over one range, first on one ID and then on four IDs that take
  // turns burst by burst. Each rate is R beats a cycle from the first to the last beat.
  task automatic pt_read_rates(input logic [ADDR_W-1:0] addr, input int nbytes);
    real rate;
    real one_id;
    real four_ids;
    if (sb_bytes_at(addr) != 0) fail("pass-through rate range inside a surface");
    exp_from_ref = 1'b0;
    exp_base = addr;
    rp_mismatches = 0;
    rp_allow_slverr = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      read_ids = pass == 0 ? 1 : 4;
      u_client.measure_reset();
      client_read(addr, nbytes, 16 * BEAT_BYTES);
      rate = 100.0 * real'(u_client.r_beats) / real'(u_client.last_r_cycle - u_client.first_r_cycle + 1);
      if (pass == 0) one_id = rate;
      else four_ids = rate;
    end
    read_ids = 16;
    if (rp_mismatches != 0) fail($sformatf("%0d pass-through read beats differ from memory", rp_mismatches));
    $display("MEASURE pt_read_one_id_pct %0.2f", one_id);
    $display("MEASURE pt_read_four_ids_pct %0.2f", four_ids);
    target("pt_read_four_ids_pct", four_ids, one_id - 3.0, 1'b1);
  endtask

  // RESET
  // Outputs that are not low, of those that stay low in reset and up to the first rising edge after it
  function automatic string reset_outputs_high();
    string high;
    high = "";
    if (slv_rsp.aw_ready !== 1'b0) high = {high, " slave AWREADY"};
    if (slv_rsp.w_ready !== 1'b0) high = {high, " slave WREADY"};
    if (slv_rsp.ar_ready !== 1'b0) high = {high, " slave ARREADY"};
    if (slv_rsp.b_valid !== 1'b0) high = {high, " slave BVALID"};
    if (slv_rsp.r_valid !== 1'b0) high = {high, " slave RVALID"};
    if (tex_rsp.aw_ready !== 1'b0) high = {high, " texture AWREADY"};
    if (tex_rsp.w_ready !== 1'b0) high = {high, " texture WREADY"};
    if (tex_rsp.ar_ready !== 1'b0) high = {high, " texture ARREADY"};
    if (tex_rsp.b_valid !== 1'b0) high = {high, " texture BVALID"};
    if (tex_rsp.r_valid !== 1'b0) high = {high, " texture RVALID"};
    if (mst_req.aw_valid !== 1'b0) high = {high, " master AWVALID"};
    if (mst_req.w_valid !== 1'b0) high = {high, " master WVALID"};
    if (mst_req.ar_valid !== 1'b0) high = {high, " master ARVALID"};
    if (apb_rsp.pready !== 1'b0) high = {high, " PREADY"};
    if (irq !== 1'b0) high = {high, " irq_o"};
    return high;
  endfunction

  task automatic reset_block(input int cycles);
    @(posedge clk);
    #2 rst_n = 1'b0;
    for (int s = 0; s < NUM_SURF; s++) plane_written[s] = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (reset_outputs_high() != "") fail({"high in reset:", reset_outputs_high()});
    end
    @(negedge clk) rst_n = 1'b1;
  endtask

  // Reset of the block in the ops player. Open client transfers are abandoned, and the descriptors
  // return to their reset values. A reset cut by the memory trigger holds rst_ni low until the
  // player has left the operation it cut.
  task automatic block_reset(input bit cut);
    abort_traffic = 1'b1;
    u_client.gate = 1'b0;
    if (!cut) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (5) begin
      @(posedge clk);
      if (reset_outputs_high() != "") fail({"high in reset:", reset_outputs_high()});
    end
    if (cut) wait (cut_waiting);
    for (int s = 0; s < NUM_SURF; s++) begin
      desc_valid[s]   = 1'b0;
      active_valid[s] = 1'b0;
      plane_written[s] = 0;
      u_dram.set_surface(s, 1'b0, 3'd0, 1, '0, '0, '0);
    end
    pool_reset();
    held_open = 1'b0;
    u_client.gate = 1'b1;
    abort_traffic = 1'b0;
    if (first_access) begin
      first_access = 1'b0;
      release_with_accesses();
    end else begin
      @(negedge clk) rst_n = 1'b1;
    end
    note_progress();
  endtask

  // Reset release with a pass-through write, a pass-through read and an APB read already waiting, so each
  // port sees an access in the first cycle after reset.
  task automatic release_with_accesses();
    logic [DATA_W-1:0] pattern;
    logic [DATA_W-1:0] marker;
    logic [1:0] resp;
    bit abandoned;
    int write_tag;
    int read_tag;
    pattern = noise();
    marker = noise();
    u_dram.poke(PtReadAddr, pattern);
    u_client.write_burst(4'h3, PtWriteAddr, 8'd0, 3'd5, BURST_INCR, write_tag);
    u_client.write_beat(marker, '1, 1'b1);
    u_client.read_burst(4'h5, PtReadAddr, 8'd0, 3'd5, BURST_INCR, 0, read_tag);
    apb_done = 1'b0;
    @(negedge clk) rst_n = 1'b1;
    fork
      begin
        u_apb.read(RegId, apb_value, apb_slverr);
        apb_done = 1'b1;
      end
    join_none
    u_client.wait_write(write_tag, resp, abandoned);
    if (abandoned || resp != RESP_OKAY) fail("pass-through write after reset failed");
    u_client.wait_read(read_tag, resp, abandoned);
    if (abandoned || resp != RESP_OKAY) fail("pass-through read after reset failed");
    wait (apb_done);
    check_first_accesses(pattern, marker, apb_value, apb_slverr);
    $display("first cycle after reset: pass-through write, pass-through read and APB read answered");
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (u_dram.trigger_fired && !cut_busy) begin
        cut_busy = 1'b1;
        $display("reset at cycle %0d, after a write B in the armed range", cycle);
        block_reset(1'b1);
        cut_done = 1'b1;
        cut_busy = 1'b0;
      end
    end
  end

  // Every SB of the last read must be wholly old (data_buf) or wholly new (expect_buf). An SB whose bit is set
  // in prefix_mask may also read new up to some beat and old from there on, as a commit of a prefix of its W beats
  // leaves it.
  function automatic void check_either(input int nbytes, input int sb_bytes, input logic [63:0] prefix_mask);
    int sb_beats;
    int old_count;
    int new_count;
    int prefix_count;
    int split;
    bit is_old;
    bit is_new;
    bit is_prefix;
    sb_beats = sb_bytes / BEAT_BYTES;
    old_count = 0;
    new_count = 0;
    prefix_count = 0;
    for (int k = 0; k < nbytes / sb_bytes; k++) begin
      is_old = 1'b1;
      is_new = 1'b1;
      split = -1;
      for (int b = k * sb_beats; b < (k + 1) * sb_beats; b++) begin
        if (u_client.rresp[b] != RESP_OKAY) fail($sformatf("SB %0d read with RRESP %0d", k, u_client.rresp[b]));
        if (u_client.rdata[b] != data_buf[b]) is_old = 1'b0;
        if (u_client.rdata[b] != expect_buf[b]) begin
          is_new = 1'b0;
          if (split < 0) split = b;
        end
      end

      // longest new prefix, then old to the end
      is_prefix = prefix_mask[k];
      if (split >= 0) begin
        for (int b = split; b < (k + 1) * sb_beats; b++) begin
          if (u_client.rdata[b] != data_buf[b]) is_prefix = 1'b0;
        end
      end

      if (is_new) new_count++;
      else if (is_old) old_count++;
      else if (is_prefix) begin
        prefix_count++;
        $display("SB %0d reads new in beats 0 to %0d and old from there on", k, split - k * sb_beats - 1);
      end else if (prefix_mask[k]) begin
        fail($sformatf("SB %0d reads back neither the old nor the new image nor a prefix of the write", k));
      end else begin
        fail($sformatf("SB %0d reads back neither the old nor the new image", k));
      end
    end
    $display("read_either: %0d SBs old, %0d SBs new, %0d SBs a prefix of the write", old_count, new_count,
             prefix_count);
  endfunction

  // Every beat of the last read must hold its new row (expect_buf) or its old row (data_buf), and the case makes
  // the two differ. An old row is a beat of a write part that was lost, which only a failed allocation may do, so
  // POOL_EMPTY must be set and POOL_LOG must name one of the SBs with old rows, cause 0. first_j is the header
  // index of the first SB read. Without an old row POOL_EMPTY must be clear.
  task automatic check_lost(input int nbytes, input int sb_bytes, input logic [19:0] first_j);
    int sb_beats;
    int lost_sbs;
    int lost_beats;
    int old_rows;
    int first_old;
    int last_old;
    bit lost_sb[0:63];
    logic [31:0] status;
    logic [31:0] pool_log;
    sb_beats = sb_bytes / BEAT_BYTES;
    lost_sbs = 0;
    lost_beats = 0;
    for (int k = 0; k < nbytes / sb_bytes; k++) begin
      old_rows = 0;
      first_old = -1;
      last_old = -1;
      for (int b = k * sb_beats; b < (k + 1) * sb_beats; b++) begin
        if (u_client.rresp[b] != RESP_OKAY) fail($sformatf("SB %0d read with RRESP %0d", k, u_client.rresp[b]));
        if (u_client.rdata[b] == expect_buf[b]) continue;
        if (u_client.rdata[b] != data_buf[b]) begin
          fail($sformatf("SB %0d beat %0d holds neither its old nor its new row", k, b - k * sb_beats));
        end
        if (first_old < 0) first_old = b - k * sb_beats;
        last_old = b - k * sb_beats;
        old_rows++;
      end
      lost_sb[k] = old_rows != 0;
      if (old_rows != 0) begin
        $display("SB %0d keeps %0d old beats, from beat %0d to %0d", int'(first_j) + k, old_rows, first_old,
                 last_old);
        lost_sbs++;
        lost_beats += old_rows;
      end
    end
    reg_read(RegIrqStatus, status);
    reg_read(RegPoolLog, pool_log);
    $display("read_lost: %0d SBs with %0d old beats, IRQ_STATUS %h, POOL_LOG %h", lost_sbs, lost_beats, status,
             pool_log);
    if (lost_sbs != 0) begin
      if (!status[6]) fail($sformatf("%0d beats of %0d SBs lost without POOL_EMPTY", lost_beats, lost_sbs));
      if (!pool_log[31] || pool_log[29:28] != 2'd0 || pool_log[19:0] < first_j ||
          pool_log[19:0] - first_j >= 20'(nbytes / sb_bytes) || !lost_sb[pool_log[19:0] - first_j]) begin
        fail($sformatf("beats lost, POOL_LOG %h names no SB that lost them", pool_log));
      end
      reg_write(RegIrqStatus, 32'h40);
    end else if (status[6]) begin
      fail("POOL_EMPTY set while every beat reads new");
    end
  endtask

  // Every SB of the last read must be wholly old (data_buf), wholly new (expect_buf), or SLVERR with zero data
  // on all its beats, in which case RD_HDR_ERR must be set.
  task automatic check_either_err(input int nbytes, input int sb_bytes);
    int sb_beats;
    int old_count;
    int new_count;
    int err_count;
    int same_count;
    bit is_old;
    bit is_new;
    bit is_err;
    logic [31:0] status;
    sb_beats = sb_bytes / BEAT_BYTES;
    old_count = 0;
    new_count = 0;
    err_count = 0;
    same_count = 0;
    for (int k = 0; k < nbytes / sb_bytes; k++) begin
      is_old = 1'b1;
      is_new = 1'b1;
      is_err = 1'b1;
      for (int b = k * sb_beats; b < (k + 1) * sb_beats; b++) begin
        if (u_client.rresp[b] != RESP_SLVERR || u_client.rdata[b] != '0) is_err = 1'b0;
        if (u_client.rresp[b] != RESP_OKAY || u_client.rdata[b] != data_buf[b]) is_old = 1'b0;
        if (u_client.rresp[b] != RESP_OKAY || u_client.rdata[b] != expect_buf[b]) is_new = 1'b0;
      end
      if (is_new && is_old) same_count++;
      else if (is_new) new_count++;
      else if (is_old) old_count++;
      else if (is_err) err_count++;
      else fail($sformatf("SB %0d reads back neither the old nor the new image nor an error", k));
    end
    $display("read_either_err: %0d SBs unchanged, %0d old, %0d new, %0d SLVERR", same_count, old_count, new_count,
             err_count);
    if (err_count != 0) begin
      reg_read(RegIrqStatus, status);
      if (status[0] != 1'b1) fail($sformatf("SBs read with SLVERR but IRQ_STATUS %h lacks RD_HDR_ERR", status));
      reg_write(RegIrqStatus, 32'h1);
    end
  endtask

  // TEST: RESET IN MID-TRAFFIC
  // Frame B holds the client bytes of SB k+1 in SB k.
  task automatic load_frame_b(input int sb_bytes);
    int beats;
    int sb_beats;
    beats = frame_bytes / BEAT_BYTES;
    sb_beats = sb_bytes / BEAT_BYTES;
    for (int i = 0; i < beats; i++) data_buf[i] = frame_buf[(i+sb_beats)%beats];
  endtask

  // Every SB must read back wholly as frame A or wholly as frame B.
  function automatic void check_old_or_new(input int sb_bytes, input bit new_only);
    int sb_beats;
    int old_count;
    int new_count;
    bit is_old;
    bit is_new;
    sb_beats = sb_bytes / BEAT_BYTES;
    old_count = 0;
    new_count = 0;
    for (int k = 0; k < frame_bytes / sb_bytes; k++) begin
      is_old = 1'b1;
      is_new = 1'b1;
      for (int b = 0; b < sb_beats; b++) begin
        if (u_client.rresp[k*sb_beats+b] != RESP_OKAY) fail($sformatf("SB %0d read with an error", k));
        if (u_client.rdata[k*sb_beats+b] != frame_buf[k*sb_beats+b]) is_old = 1'b0;
        if (u_client.rdata[k*sb_beats+b] != data_buf[k*sb_beats+b]) is_new = 1'b0;
      end
      if (is_new) new_count++;
      else if (is_old && !new_only) old_count++;
      else if (new_only) fail($sformatf("SB %0d does not read back the new image", k));
      else fail($sformatf("SB %0d reads back neither the old nor the new image", k));
    end
    $display("reset test: %0d SBs old, %0d SBs new", old_count, new_count);
  endfunction

  function automatic void check_first_accesses(input logic [DATA_W-1:0] pattern, input logic [DATA_W-1:0] marker,
                                               input logic [31:0] id_value, input bit slverr);
    if (u_client.rdata[0] != pattern) fail("pass-through read after reset returned other data");
    if (slverr || id_value != 32'h534B_4601) fail($sformatf("ID read %h after reset", id_value));
    if (u_dram.peek(PtWriteAddr) != marker) fail("pass-through write after reset did not reach memory");
  endfunction

  // Frame B is written twice over the case's frame A: first cut by a reset at a random point, then in full,
  // followed by FRAME, IDLE and a controlled reset.
  task automatic test_reset_mid_traffic();
    int s;
    int sb_bytes;
    int delay;

    if (!frame_valid) fail("the case writes no frame");
    sb_bytes = sb_bytes_at(frame_addr);
    s = found_surf;
    if (sb_bytes == 0) fail("the first write of the case is outside every surface");
    load_frame_b(sb_bytes);

    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 0) current_op = "reset in mid-traffic";
      else current_op = "controlled reset";
      abort_traffic = 1'b0;
      writer_done = 1'b0;
      fork
        begin
          client_write(frame_addr, frame_bytes, 1024);
          writer_done = 1'b1;
        end
      join_none

      if (phase == 0) begin
        delay = $urandom_range(frame_bytes / BEAT_BYTES, 64);
        repeat (delay) @(posedge clk);
        abort_traffic = 1'b1;
        u_client.gate = 1'b0;
      end else begin
        wait (writer_done);
        reg_write(RegCtrl, 32'h1);
        wait_frame_done();
        wait_idle();
      end
      @(posedge clk);
      #2 rst_n = 1'b0;
      for (int s = 0; s < NUM_SURF; s++) plane_written[s] = 0;
      repeat (5) begin
        @(posedge clk);
        if (reset_outputs_high() != "") fail({"high in reset:", reset_outputs_high()});
      end
      wait (writer_done);
      u_client.gate = 1'b1;
      abort_traffic = 1'b0;

      current_op = "first cycle after reset";
      release_with_accesses();

      // read back
      current_op = "read back after reset";
      pool_rebuild();
      for (int d = 0; d < NUM_SURF; d++) if (desc_valid[d]) program_desc(d);
      frame();
      read_ids = 4;
      rp_compare = 1'b0;
      client_read(frame_addr, frame_bytes, 1024);
      rp_compare = 1'b1;
      check_old_or_new(sb_bytes, phase == 1);
    end
  endtask

  // TEST: REGISTERS
  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] seen;
    reg_read(addr, seen);
    if (seen != value) fail($sformatf("register %h reads %h, expected %h", addr, seen, value));
  endtask

  task automatic expect_unmapped(input logic [11:0] addr);
    logic [31:0] seen;
    bit slverr;
    u_apb.write(addr, 32'hFFFF_FFFF, 4'hF, slverr);
    if (!slverr) fail($sformatf("no PSLVERR on write to unmapped %h", addr));
    u_apb.read(addr, seen, slverr);
    if (!slverr || seen != 0) fail($sformatf("unmapped %h reads %h with PSLVERR %0d", addr, seen, slverr));
  endtask

  function automatic logic [31:0] cfg_value(input int s);
    return {25'b0, 1'(s % 4 == 1), 1'(s % 3 == 0), 1'(s / 2), 3'(s % 8), 1'(s)};
  endfunction

  task automatic test_apb_regs();
    logic [31:0] value;
    bit slverr;
    current_op = "register reset values";
    expect_reg(RegId, 32'h534B_4601);
    expect_reg(RegCtrl, 32'h0);
    expect_reg(RegInvalMask, 32'h0);
    expect_reg(RegStatus, 32'h1);
    expect_reg(RegIrqStatus, 32'h0);
    expect_reg(RegIrqEnable, 32'h0);
    expect_reg(RegErrLog, 32'h0);
    expect_reg(RegQos, 32'h0000_4C08);
    expect_reg(RegWfloor, 32'h0000_0400);
    expect_reg(RegFetchLead, 32'h0000_0040);
    expect_reg(RegTexFetchLead, 32'h0000_0040);
    expect_reg(RegTexArAge, 32'h0000_0010);
    for (int s = 0; s < NUM_SURF; s++) begin
      for (int r = 0; r < 8; r++) expect_reg(RegSurf + 12'(32 * s + 4 * r), 32'h0);
      for (int r = 0; r < 4; r++) expect_reg(RegCount + 12'(16 * s + 4 * r), 32'h0);
    end
    for (int r = 0; r < 4; r++) expect_reg(RegPoolBase + 12'(4 * r), 32'h0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int r = 0; r < 5; r++) expect_reg(ring_reg(c, r), 32'h0);
    end
    note_progress();

    // read-write fields and byte strobes
    current_op = "register fields";
    reg_write(RegInvalMask, 32'hFFFF_FFFF);
    expect_reg(RegInvalMask, 32'h0000_FFFF);
    reg_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'h0000_00FF);
    reg_write(RegQos, 32'hFFFF_FFFF);
    expect_reg(RegQos, 32'h000F_FFFF);
    reg_write(RegWfloor, 32'h1234_5678);
    expect_reg(RegWfloor, 32'h1234_5678);
    reg_write(RegFetchLead, 32'hFFFF_FF55);
    expect_reg(RegFetchLead, 32'h0000_0055);
    u_apb.write(RegWfloor, 32'hAABB_CCDD, 4'b0101, slverr);
    if (slverr) fail("PSLVERR on a strobed write");
    expect_reg(RegWfloor, 32'h12BB_56DD);
    u_apb.write(RegQos, 32'h0000_0000, 4'b0010, slverr);
    expect_reg(RegQos, 32'h000F_00FF);
    reg_write(RegQos, 32'h0000_4C08);
    reg_write(RegTexFetchLead, 32'hFFFF_FF21);
    expect_reg(RegTexFetchLead, 32'h0000_0021);
    reg_write(RegTexArAge, 32'hFFFF_FF07);
    expect_reg(RegTexArAge, 32'h0000_0007);
    reg_write(RegTexFetchLead, 32'h0000_0040);
    reg_write(RegTexArAge, 32'h0000_0010);
    reg_write(RegInvalMask, 32'h0);
    reg_write(RegIrqEnable, 32'h0);
    note_progress();

    // shadow descriptors: read back, and only FRAME moves the epoch of a changed surface
    current_op = "shadow descriptors";
    for (int s = 0; s < NUM_SURF; s++) begin
      reg_write(RegSurf + 12'(32 * s) + 12'h00, 32'hFFFF_FF80 | cfg_value(s));
      reg_write(RegSurf + 12'(32 * s) + 12'h04, 32'hF000_0000 | 32'(s + 1));
      reg_write(RegSurf + 12'(32 * s) + 12'h08, 32'hFFFF_0000 | 32'(s + 2));
      reg_write(RegSurf + 12'(32 * s) + 12'h0C, 32'hF000_0000 | 32'(s + 3));
      reg_write(RegSurf + 12'(32 * s) + 12'h10, 32'hF000_0000 | 32'(s + 4));
      reg_write(RegSurf + 12'(32 * s) + 12'h14, 32'hF000_0000 | 32'(s + 5));
      reg_write(RegSurf + 12'(32 * s) + 12'h1C, 32'hFFFF_0000 | 32'(s + 6));
    end
    for (int s = 0; s < NUM_SURF; s++) begin
      expect_reg(RegSurf + 12'(32 * s) + 12'h00, cfg_value(s));
      expect_reg(RegSurf + 12'(32 * s) + 12'h04, 32'(s + 1));
      expect_reg(RegSurf + 12'(32 * s) + 12'h08, 32'(s + 2));
      expect_reg(RegSurf + 12'(32 * s) + 12'h0C, 32'(s + 3));
      expect_reg(RegSurf + 12'(32 * s) + 12'h10, 32'(s + 4));
      expect_reg(RegSurf + 12'(32 * s) + 12'h14, 32'(s + 5));
      expect_reg(RegSurf + 12'(32 * s) + 12'h18, 32'h0);
      expect_reg(RegSurf + 12'(32 * s) + 12'h1C, 32'(s + 6));
    end
    note_progress();

    // every surface changed; the odd ones are enabled over pages that see no traffic
    reg_write(RegIrqEnable, IrqFrameDone);
    reg_write(RegCtrl, 32'h1);
    value = '0;
    while ((value & IrqFrameDone) == 0) reg_read(RegIrqStatus, value);
    if (irq !== 1'b1) fail("irq_o low with FRAME_DONE set and enabled");
    expect_reg(RegCtrl, 32'h0);
    reg_write(RegIrqStatus, IrqFrameDone);
    expect_reg(RegIrqStatus, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high after FRAME_DONE was cleared");
    for (int s = 0; s < NUM_SURF; s++) expect_reg(RegSurf + 12'(32 * s) + 12'h18, 32'h1);
    note_progress();

    // Unchanged surfaces keep their epoch, and so does surface 3, whose plane offset is ignored for RGBA8.
    // Surface 7 is YUV420_10, so its plane offset change moves the epoch.
    reg_write(RegSurf + 12'(32 * 5) + 12'h08, 32'(5 + 9));
    reg_write(RegSurf + 12'(32 * 3) + 12'h1C, 32'h1);
    reg_write(RegSurf + 12'(32 * 7) + 12'h1C, 32'h1);
    reg_write(RegCtrl, 32'h1);
    wait_frame_done();
    for (int s = 0; s < NUM_SURF; s++) begin
      expect_reg(RegSurf + 12'(32 * s) + 12'h18, s == 5 || s == 7 ? 32'h2 : 32'h1);
    end
    expect_reg(RegSurf + 12'(32 * 3) + 12'h1C, 32'h1);
    reg_write(RegIrqEnable, 32'h0);
    note_progress();

    // unmapped addresses
    current_op = "unmapped registers";
    expect_unmapped(12'h040);
    expect_unmapped(12'h0FC);
    expect_unmapped(ring_reg(0, 5));
    expect_unmapped(ring_reg(9, 7));
    expect_unmapped(RegRingEnd);
    expect_unmapped(12'h300);
    reg_write(RegCount + 12'h0C, 32'hFFFF_FFFF);
    expect_reg(RegCount + 12'h0C, 32'h0);
    expect_unmapped(12'h500);
    expect_unmapped(12'hFFC);
    expect_reg(RegSurf + 12'h00, cfg_value(0));
    expect_reg(RegInvalMask, 32'h0);
    expect_reg(RegId, 32'h534B_4601);
    note_progress();
  endtask

  // TEST: PORTS AROUND RESET
  // The test drives the ports itself. rst_ni falls and rises just after a rising edge of clk_i, as a reset
  // synchronizer on that clock drives it, and each case leaves requests waiting at the ports from inside reset or
  // from the release on. Mismatches are listed and the test fails at its end, so one run shows every case.
  localparam logic [31:0] IdValue = 32'h534B_4601;
  localparam logic [31:0] QosReset = 32'h0000_4C08;
  localparam logic [31:0] WfloorReset = 32'h0000_0400;
  localparam logic [ADDR_W-1:0] PtTexAddr = 40'h30_0000_2000;
  localparam int unsigned PortResetEdges = 6;
  localparam int unsigned PortTimeout = 2000;  // edges a case may take after the release
  localparam int unsigned PortApbMax = 4;
  localparam int unsigned PortApbWaits = 16;  // wait states before an access is given up
  int unsigned port_reset_edges = PortResetEdges;  // rising edges with rst_ni low in each case
  int unsigned port_reset_delay = 2;  // time from a rising edge to the fall of rst_ni, less than a clock period
  bit port_requests_early = 1'b0;  // with axi, requests presented before rst_ni falls

  string port_case = "";
  int port_errors = 0;
  logic [DATA_W-1:0] port_pattern[0:2];  // two slave read beats, then the texture read beat
  logic [DATA_W-1:0] port_marker;

  // APB accesses of a case, back to back from the first cycle after reset
  int port_apb_count = 0;
  bit port_apb_write[0:PortApbMax-1];
  logic [11:0] port_apb_addr[0:PortApbMax-1];
  logic [31:0] port_apb_data[0:PortApbMax-1];  // write data, or the expected read data
  bit port_apb_slverr[0:PortApbMax-1];

  function automatic void port_error(input string msg);
    port_errors++;
    $display("MISMATCH %s: %s", port_case, msg);
  endfunction

  function automatic void port_apb_add(input bit write, input logic [11:0] addr, input logic [31:0] data,
                                       input bit slverr);
    port_apb_write[port_apb_count] = write;
    port_apb_addr[port_apb_count] = addr;
    port_apb_data[port_apb_count] = data;
    port_apb_slverr[port_apb_count] = slverr;
    port_apb_count++;
  endfunction

  function automatic void port_apb_setup(input int index);
    port_apb_req = '0;
    port_apb_req.psel = 1'b1;
    port_apb_req.pwrite = port_apb_write[index];
    port_apb_req.paddr = port_apb_addr[index];
    if (port_apb_write[index]) begin
      port_apb_req.pwdata = port_apb_data[index];
      port_apb_req.pstrb = '1;
    end
  endfunction

  // Access phase of access index, sampled before the edge that ends it
  function automatic void port_apb_check(input int index, input int edge_count);
    string what;
    what = port_apb_write[index] ? "write" : "read";
    what = $sformatf("%s of %h set up in cycle %0d after the release", what, port_apb_addr[index], edge_count - 1);
    if (!port_apb_write[index] && apb_rsp.prdata !== port_apb_data[index]) begin
      port_error($sformatf("%s: PRDATA %h, expected %h", what, apb_rsp.prdata, port_apb_data[index]));
    end
    if (apb_rsp.pslverr !== port_apb_slverr[index]) begin
      port_error($sformatf("%s: PSLVERR %0d, expected %0d", what, apb_rsp.pslverr, port_apb_slverr[index]));
    end
  endfunction

  function automatic void port_axi_setup();
    port_slv_req.ar_valid = 1'b1;
    port_slv_req.ar.id = 4'h5;
    port_slv_req.ar.addr = PtReadAddr;
    port_slv_req.ar.len = 8'd1;
    port_slv_req.ar.size = 3'd5;
    port_slv_req.ar.burst = BURST_INCR;
    port_tex_req.ar_valid = 1'b1;
    port_tex_req.ar.id = 4'h9;
    port_tex_req.ar.addr = PtTexAddr;
    port_tex_req.ar.size = 3'd5;
    port_tex_req.ar.burst = BURST_INCR;
    port_slv_req.aw_valid = 1'b1;
    port_slv_req.aw.id = 4'h3;
    port_slv_req.aw.addr = PtWriteAddr;
    port_slv_req.aw.size = 3'd5;
    port_slv_req.aw.burst = BURST_INCR;
    port_slv_req.w_valid = 1'b1;
    port_slv_req.w.data = port_marker;
    port_slv_req.w.strb = '1;
    port_slv_req.w.last = 1'b1;
  endfunction

  function automatic void port_check_r(input string port, input logic [SLV_ID_W-1:0] id, input int beat,
                                       input int beats, input logic [DATA_W-1:0] data);
    skf_axi_slv_rsp_t rsp;
    rsp = port == "slave" ? slv_rsp : tex_rsp;
    if (beat >= beats) begin
      port_error($sformatf("%s port: R beat %0d of a %0d-beat read", port, beat, beats));
      return;
    end
    if (rsp.r.id !== id || rsp.r.resp !== RESP_OKAY || rsp.r.last !== (beat == beats - 1) || rsp.r.data !== data) begin
      port_error($sformatf("%s port: R beat %0d: ID %h, RRESP %0d, RLAST %0d, data %s memory (expected ID %h)",
                           port, beat, rsp.r.id, rsp.r.resp, rsp.r.last, rsp.r.data === data ? "as in" : "other than",
                           id));
    end
  endfunction

  function automatic void port_handshake(input string what, input int edge_count);
    if (edge_count != 2) begin
      port_error($sformatf("%s presented in reset accepted at rising edge %0d after the release, expected 2", what,
                           edge_count));
    end
  endfunction

  // One reset. With axi set, a read waits on each read port and a write with its beat on the slave port from the
  // second reset cycle on (or from before the fall of rst_ni with port_requests_early), all outside every surface,
  // and every response is taken at once. The APB accesses follow each other without an idle cycle, the first set
  // up in the first cycle after reset.
  task automatic port_case_run(input string name, input bit axi);
    string high;
    int slv_beats;
    int tex_beats;
    int b_edge;
    int w_edge;
    int apb_index;
    int apb_waits;
    bit done;
    bit slv_ar_taken;
    bit tex_ar_taken;
    bit aw_taken;
    bit w_taken;
    bit apb_taken;
    int last_edge;
    int high_cycles;
    string first_high;

    port_case = name;
    current_op = {"reset_ports: ", name};
    for (int i = 0; i < 3; i++) port_pattern[i] = noise();
    port_marker = noise();
    u_dram.poke(PtReadAddr, port_pattern[0]);
    u_dram.poke(PtReadAddr + ADDR_W'(BEAT_BYTES), port_pattern[1]);
    u_dram.poke(PtTexAddr, port_pattern[2]);
    u_dram.poke(PtWriteAddr, '0);

    // reset, requests from its second cycle on
    port_slv_req = '0;
    port_tex_req = '0;
    port_apb_req = '0;
    port_slv_req.r_ready = 1'b1;
    port_slv_req.b_ready = 1'b1;
    port_tex_req.r_ready = 1'b1;
    port_tex_req.b_ready = 1'b1;
    @(posedge clk);
    #1;
    if (axi && port_requests_early) port_axi_setup();
    repeat (port_reset_delay - 1) #1;
    rst_n = 1'b0;
    #1;
    high = reset_outputs_high();
    if (high != "") port_error({"high just after rst_ni fell:", high});
    high_cycles = 0;
    for (int e = 1; e <= int'(port_reset_edges); e++) begin
      @(negedge clk);
      high = reset_outputs_high();
      if (high != "") begin
        if (high_cycles == 0) first_high = high;
        high_cycles++;
      end
      @(posedge clk);
      #1;
      if (axi && e == 1 && !port_requests_early) port_axi_setup();
    end
    if (high_cycles != 0) begin
      port_error($sformatf("high in %0d of %0d reset cycles:%s", high_cycles, port_reset_edges, first_high));
    end

    // release just after the edge, with the first APB setup phase
    rst_n = 1'b1;
    if (port_apb_count > 0) port_apb_setup(0);
    slv_beats = 0;
    tex_beats = 0;
    b_edge = 0;
    w_edge = 0;
    apb_index = 0;
    apb_waits = 0;
    done = 1'b0;
    for (int k = 1; k <= PortTimeout && !done; k++) begin
      @(negedge clk);
      if (k == 1) begin
        high = reset_outputs_high();
        if (high != "") port_error({"high in the cycle after the release, before the first rising edge:", high});
      end
      if (k == 2 && apb_rsp.pready !== 1'b1) port_error("PREADY low after the first rising edge after the release");

      // handshakes and beats of rising edge k
      slv_ar_taken = port_slv_req.ar_valid && slv_rsp.ar_ready;
      tex_ar_taken = port_tex_req.ar_valid && tex_rsp.ar_ready;
      aw_taken = port_slv_req.aw_valid && slv_rsp.aw_ready;
      w_taken = port_slv_req.w_valid && slv_rsp.w_ready;
      apb_taken = 1'b0;
      if (slv_rsp.r_valid) begin
        port_check_r("slave", 4'h5, slv_beats, 2, port_pattern[slv_beats < 2 ? slv_beats : 1]);
        slv_beats++;
      end
      if (tex_rsp.r_valid) begin
        port_check_r("texture", 4'h9, tex_beats, 1, port_pattern[2]);
        tex_beats++;
      end
      if (slv_rsp.b_valid) begin
        if (b_edge != 0) port_error("second B on the slave port");
        if (slv_rsp.b.id !== 4'h3 || slv_rsp.b.resp !== RESP_OKAY) begin
          port_error($sformatf("slave port: B with ID %h and BRESP %0d, expected ID 3 and OKAY", slv_rsp.b.id,
                               slv_rsp.b.resp));
        end
        b_edge = k;
      end
      if (tex_rsp.b_valid) port_error("B on the texture port, which has no write");
      if (port_apb_req.psel && port_apb_req.penable) begin
        if (apb_rsp.pready === 1'b1) begin
          port_apb_check(apb_index, k);
          apb_taken = 1'b1;
        end else if (apb_waits == 0) begin
          port_error($sformatf("wait state on the access to %h", port_apb_addr[apb_index]));
        end
      end

      @(posedge clk);
      #1;
      if (slv_ar_taken) begin
        port_handshake("slave AR", k);
        port_slv_req.ar_valid = 1'b0;
      end
      if (tex_ar_taken) begin
        port_handshake("texture AR", k);
        port_tex_req.ar_valid = 1'b0;
      end
      if (aw_taken) begin
        port_handshake("slave AW", k);
        port_slv_req.aw_valid = 1'b0;
      end
      if (w_taken) begin
        w_edge = k;
        port_slv_req.w_valid = 1'b0;
      end

      // next APB phase
      if (apb_taken) begin
        apb_index++;
        apb_waits = 0;
        if (apb_index < port_apb_count) port_apb_setup(apb_index);
        else port_apb_req = '0;
      end else if (port_apb_req.psel && !port_apb_req.penable) begin
        port_apb_req.penable = 1'b1;
      end else if (port_apb_req.psel) begin
        apb_waits++;
        if (apb_waits > PortApbWaits) begin
          port_error($sformatf("no PREADY on the access to %h", port_apb_addr[apb_index]));
          apb_index = port_apb_count;
          port_apb_req = '0;
        end
      end

      last_edge = k;
      done = k >= 2 && apb_index >= port_apb_count &&
          (!axi || (slv_beats >= 2 && tex_beats >= 1 && b_edge != 0));
    end

    // what is missing
    if (axi) begin
      if (port_slv_req.ar_valid || slv_beats < 2) port_error($sformatf("slave read: %0d of 2 beats", slv_beats));
      if (port_tex_req.ar_valid || tex_beats < 1) port_error("texture read not answered");
      if (port_slv_req.aw_valid || w_edge == 0 || b_edge == 0) port_error("slave write not answered");
      else if (u_dram.peek(PtWriteAddr) != port_marker) port_error("slave write did not reach memory");
    end
    if (apb_index < port_apb_count) port_error("APB accesses not finished");
    $display("%s: done at rising edge %0d after the release", name, done ? last_edge : 0);
    port_slv_req = '0;
    port_tex_req = '0;
    port_apb_req = '0;
    port_apb_count = 0;
    repeat (4) @(posedge clk);
    note_progress();
  endtask

  task automatic test_reset_ports();
    port_drive = 1'b1;

    // every ready low through reset and the cycle after it
    port_case_run("idle reset", 1'b0);

    // requests held from reset on both read ports and the slave write channels, and an APB read at release
    port_apb_add(1'b0, RegId, IdValue, 1'b0);
    port_case_run("requests held from reset", 1'b1);

    // APB accesses set up in the first cycle after reset
    port_apb_add(1'b0, RegId, IdValue, 1'b0);
    port_case_run("ID read at release", 1'b0);
    port_apb_add(1'b0, RegQos, QosReset, 1'b0);
    port_apb_add(1'b0, RegWfloor, WfloorReset, 1'b0);
    port_case_run("QOS read at release", 1'b0);
    port_apb_add(1'b0, RegCount, 32'h0, 1'b0);
    port_apb_add(1'b0, RegCount + 12'h004, 32'h0, 1'b0);
    port_apb_add(1'b0, RegCount + 12'(16 * (NUM_SURF - 1)), 32'h0, 1'b0);
    port_apb_add(1'b0, RegCount + 12'(16 * (NUM_SURF - 1) + 4), 32'h0, 1'b0);
    port_case_run("SAVED_LO and SAVED_HI read at release", 1'b0);
    port_apb_add(1'b1, RegInvalMask, 32'h1234_A5C3, 1'b0);
    port_apb_add(1'b0, RegInvalMask, 32'h0000_A5C3, 1'b0);
    port_case_run("INVAL_MASK write at release", 1'b0);
    port_apb_add(1'b0, 12'h040, 32'h0, 1'b1);
    port_apb_add(1'b0, RegId, IdValue, 1'b0);
    port_case_run("unmapped read at release", 1'b0);

    port_drive = 1'b0;
    if (port_errors != 0) fail($sformatf("%0d mismatches at the ports around reset", port_errors));
    $display("ports around reset: 7 cases, every ready low through reset and the first cycle after it");
  endtask

  `include "dv/tb/skf_tb_reset_sweep.svh"

  // TEST: BUS MODEL SELF-TEST
  // The client BFM drives the loopback memory model; a byte-wide reference of one window checks both.
  task automatic selftest_write(input int kind, input bit random_strobes);
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] beat;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [STRB_W-1:0] lanes;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
    int offset;
    rb = pick_burst(ref_base, ref_base + RefBytes, kind, RandomBeatsMax);
    addr = rb.addr;
    len = rb.len;
    size = rb.size;
    burst = rb.burst;
    push_write(SLV_ID_W'($urandom_range(15, 0)), addr, len, size, burst);
    for (int i = 0; i <= int'(len); i++) begin
      beat  = beat_addr(addr, len, size, burst, i);
      lanes = lane_mask(beat, size);
      strb  = random_strobes ? lanes & STRB_W'($urandom()) : lanes;
      data  = noise();
      for (int l = 0; l < STRB_W; l++) begin
        if (!strb[l]) continue;
        offset = int'({beat[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(l)} - ref_base);
        ref_mem[offset] = data[8*l+:8];
        ref_written[offset/BEAT_BYTES] = 1'b1;
      end
      u_client.write_beat(data, strb, i == int'(len));
    end
  endtask

  task automatic selftest_image(input string path, input int corrupt, input int omit, output int errors);
    int fd;
    logic [DATA_W-1:0] data;
    fd = $fopen(path, "w");
    if (fd == 0) fail({"can't write ", path});
    for (int b = 0; b < RefBytes / BEAT_BYTES; b++) begin
      for (int l = 0; l < BEAT_BYTES; l++) data[8*l+:8] = ref_mem[b*BEAT_BYTES+l];
      if (b == corrupt) data[0] = ~data[0];
      if (b != omit && (ref_written[b] || data != 0)) $fdisplay(fd, "%010h %064h", ref_base + ADDR_W'(b * BEAT_BYTES), data);
    end
    $fclose(fd);
    u_loop_dram.request_path = path;
    u_loop_dram.request = u_loop_dram.RequestImage;
    wait (u_loop_dram.request == u_loop_dram.RequestNone);
    errors = u_loop_dram.request_result;
  endtask

  // One beat of noise at addr with the given strobes
  task automatic selftest_body(input logic [ADDR_W-1:0] addr, input logic [STRB_W-1:0] strb);
    push_write(4'h2, addr, 8'd0, 3'd5, BURST_INCR);
    u_client.write_beat(noise(), strb, 1'b1);
    drain_writes();
  endtask

  // Three-region RGBA8 header of two-byte reservations over the signatures in memory
  task automatic selftest_header(input logic [ADDR_W-1:0] addr, input int region, input logic [15:0] delta);
    logic [DATA_W-1:0] data;
    data = '0;
    data[1:0] = 2'(MODE_COMP);
    data[4:2] = 3'(FMT_RGBA8);
    data[5] = 1'b1;
    data[6] = region[0];
    data[236] = region[1];
    data[237] = 1'b1;
    for (int t = 0; t < NUM_TILES; t++) data[16+8*t+:8] = 8'd2;
    data[144+:32] = u_loop_dram.sig_digest(1, 0);
    data[176+:16] = delta;
    data[240+:16] = u_loop_dram.hdr_crc(data);
    push_write(4'h1, addr, 8'd0, 3'd5, BURST_INCR);
    u_client.write_beat(data, '1, 1'b1);
    drain_writes();
  endtask

  task automatic test_bfm_selftest();
    logic [ADDR_W-1:0] hdr;
    logic [ADDR_W-1:0] body;
    logic [ADDR_W-1:0] sig;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    skf_hdr_t header;
    bit abandoned;
    int errors;
    int tag;
    int kind;
    longint unsigned count;

    for (int i = 0; i < RefBytes; i++) ref_mem[i] = 0;
    for (int i = 0; i < RefBytes / BEAT_BYTES; i++) ref_written[i] = 1'b0;
    u_loop_dram.latency = 20;
    u_loop_dram.jitter = 12;
    u_loop_dram.set_backpressure(30);
    u_client.set_backpressure(30, 20);
    u_loop_dram.add_region(ref_base, ref_base + RefBytes);

    // random writes: INCR and WRAP, narrow and unaligned, full and random strobes
    current_op = "self-test writes";
    for (int i = 0; i < 300; i++) selftest_write($urandom_range(3, 0), $urandom_range(1, 0));
    drain_writes();
    note_progress();

    // split strobes: the same beats twice with complementary strobes
    current_op = "self-test split strobes";
    for (int i = 0; i < 20; i++) begin
      rb = pick_burst(ref_base, ref_base + RefBytes, 0, RandomBeatsMax);
      addr = rb.addr;
      len = rb.len;
      size = rb.size;
      burst = rb.burst;
      for (int pass = 0; pass < 2; pass++) begin
        push_write(4'(i), addr, len, size, burst);
        for (int b = 0; b <= int'(len); b++) begin
          data = noise();
          u_client.write_beat(data, pass == 0 ? 32'h5555_5555 : 32'hAAAA_AAAA, b == int'(len));
          for (int l = pass; l < STRB_W; l += 2) begin
            ref_mem[int'(addr-ref_base)+32*b+l] = data[8*l+:8];
            ref_written[int'(addr-ref_base)/32+b] = 1'b1;
          end
        end
      end
    end
    drain_writes();
    note_progress();

    // random reads on 16 IDs, many open, every byte lane checked against the reference
    current_op = "self-test reads";
    exp_from_ref = 1'b1;
    rp_mismatches = 0;
    rp_allow_slverr = 1'b0;
    max_reads_open = 12;
    for (int i = 0; i < 400; i++) begin
      rb = pick_burst(ref_base, ref_base + RefBytes, $urandom_range(3, 0), RandomBeatsMax);
      addr = rb.addr;
      len = rb.len;
      size = rb.size;
      burst = rb.burst;
      push_read_slot(SLV_ID_W'($urandom_range(15, 0)), addr, len, size, burst);
    end
    drain_reads();
    if (rp_mismatches != 0) fail($sformatf("%0d self-test read beats differ", rp_mismatches));
    for (int b = 0; b < RefBytes / BEAT_BYTES; b++) begin
      for (int l = 0; l < BEAT_BYTES; l++) data[8*l+:8] = ref_mem[b*BEAT_BYTES+l];
      if (u_loop_dram.peek(ref_base + ADDR_W'(b * BEAT_BYTES)) != data) begin
        fail($sformatf("memory beat %0d differs from the reference", b));
      end
    end
    note_progress();

    // image compare: clean, a wrong beat, an unlisted beat
    current_op = "self-test image";
    selftest_image("selftest.img", -1, -1, errors);
    if (errors != 0) fail($sformatf("clean image reports %0d differences", errors));
    selftest_image("selftest.img", 7, -1, errors);
    if (errors != 1) fail($sformatf("image with one wrong beat reports %0d differences", errors));
    data = noise();
    u_loop_dram.poke(ref_base + RefBytes - 32, data);
    for (int l = 0; l < BEAT_BYTES; l++) ref_mem[RefBytes-32+l] = data[8*l+:8];
    ref_written[RefBytes/BEAT_BYTES-1] = 1'b1;
    selftest_image("selftest.img", -1, RefBytes / BEAT_BYTES - 1, errors);
    if (errors != 1) fail($sformatf("image without a poked beat reports %0d differences", errors));
    note_progress();

    // write beat counters
    current_op = "self-test counters";
    u_loop_dram.count_reset();
    push_write(4'h2, ref_base + 40'h4000, 8'd9, 3'd5, BURST_INCR);
    for (int b = 0; b < 10; b++) u_client.write_beat('0, '1, b == 9);
    push_write(4'h2, ref_base + 40'h4100, 8'd1, 3'd5, BURST_INCR);
    for (int b = 0; b < 2; b++) u_client.write_beat('0, '1, b == 1);
    drain_writes();
    for (int i = 0; i < 10; i++) begin
      for (int l = 0; l < 32; l++) ref_mem['h4000+32*i+l] = 0;
      ref_written['h4000/32+i] = 1'b1;
    end
    count = u_loop_dram.count_range(ref_base + 40'h4000, ref_base + 40'h4140, 1'b0);
    if (count != 12) fail($sformatf("counted %0d write beats, wrote 12 (two overlap)", count));
    count = u_loop_dram.count_range(ref_base, ref_base + 40'h4000, 1'b0);
    if (count != 0) fail($sformatf("counted %0d write beats where none went", count));
    note_progress();

    // error injection on reads and writes
    current_op = "self-test errors";
    u_loop_dram.set_error(ref_base + 40'h2040, ref_base + 40'h2080, RESP_SLVERR);
    u_client.read_burst(4'h9, ref_base + 40'h2000, 8'd5, 3'd5, BURST_INCR, 0, tag);
    u_client.wait_read(tag, resp, abandoned);
    for (int b = 0; b < 6; b++) begin
      if (u_client.rresp[b] != ((b == 2 || b == 3) ? RESP_SLVERR : RESP_OKAY)) fail("error range on reads");
    end
    push_write(4'h9, ref_base + 40'h2000, 8'd3, 3'd5, BURST_INCR);
    for (int b = 0; b < 4; b++) u_client.write_beat('1, '1, b == 3);
    u_client.wait_write(wp_tag[wp_head], resp, abandoned);
    wp_head = (wp_head + 1) % 256;
    wp_count--;
    if (resp != RESP_SLVERR) fail("write into the error range answered OKAY");
    for (int l = 0; l < 64; l++) ref_mem['h2000+l] = 8'hFF;
    ref_written['h2000/32] = 1'b1;
    ref_written['h2000/32+1] = 1'b1;
    u_loop_dram.clear_error();
    note_progress();

    // header-last check: body, signatures, then header, and two violations
    current_op = "self-test header-last";
    hdr  = 40'h00_2000_0000;
    body = 40'h00_2100_0000;
    sig  = 40'h00_2200_0000;
    u_loop_dram.set_surface(0, 1'b1, 3'(FMT_RGBA8), 1, hdr, body, sig);
    push_write(4'h1, body + 40'd3072, 8'd2, 3'd5, BURST_INCR);
    for (int b = 0; b < 3; b++) u_client.write_beat(noise(), '1, b == 2);
    push_write(4'h4, sig + 40'd64, 8'd1, 3'd5, BURST_INCR);
    for (int b = 0; b < 2; b++) u_client.write_beat(noise(), '1, b == 1);
    drain_writes();
    header = '0;
    header.mode = MODE_COMP;
    header.half = 1'b1;
    header.len = {{6{8'd0}}, {10{8'd7}}};
    push_write(4'h1, hdr + 40'd32, 8'd0, 3'd5, BURST_INCR);
    u_client.write_beat(header, '1, 1'b1);
    drain_writes();
    if (u_loop_dram.hl_violations != 0) fail("header-last check flags a correct commit");
    u_loop_dram.hl_fatal = 1'b0;
    push_write(4'h1, hdr + 40'd64, 8'd0, 3'd5, BURST_INCR);
    u_client.write_beat('0, '1, 1'b1);
    drain_writes();
    if (u_loop_dram.hl_violations != 1) fail("header-last check misses a header without signatures");
    push_write(4'h4, sig + 40'd192, 8'd1, 3'd5, BURST_INCR);
    for (int b = 0; b < 2; b++) u_client.write_beat(noise(), '1, b == 1);
    drain_writes();
    push_write(4'h1, hdr + 40'd96, 8'd0, 3'd5, BURST_INCR);
    header.half = 1'b0;
    u_client.write_beat(header, '1, 1'b1);
    drain_writes();
    if (u_loop_dram.hl_violations != 2) fail("header-last check misses a header without its body");
    u_loop_dram.hl_fatal = 1'b1;

    // three-region surface: a full commit, a partial one, a write over live bytes and a header before its tile
    current_op = "self-test three-region header-last";
    u_loop_dram.set_surface(1, 1'b1, 3'(FMT_RGBA8), 1, hdr + 40'h1000, body + 40'h1_0000, sig + 40'h1000, 0, 1'b1);
    selftest_body(body + 40'h1_0000 + 40'd2048, '1);
    selftest_body(sig + 40'h1000, '1);
    selftest_body(sig + 40'h1020, '1);
    selftest_header(hdr + 40'h1000, 2, 16'h0000);
    if (u_loop_dram.hl_violations != 2 || u_loop_dram.live_violations != 0) fail("three-region full commit flagged");
    u_loop_dram.hl_fatal = 1'b0;
    selftest_body(body + 40'h1_0000 + 40'd2048, 32'h0000_00F0);
    if (u_loop_dram.live_violations != 1) fail("write over a live tile not flagged");
    selftest_body(body + 40'h1_0000, 32'h0000_000C);
    selftest_body(sig + 40'h1000, 32'h0000_00F0);
    selftest_header(hdr + 40'h1000, 2, 16'h0002);
    if (u_loop_dram.hl_violations != 2 || u_loop_dram.live_violations != 1) fail("partial commit flagged");
    selftest_body(sig + 40'h1000, 32'h0000_F000);
    selftest_header(hdr + 40'h1000, 2, 16'h000A);
    if (u_loop_dram.hl_violations != 3) fail("header before its tile burst not flagged");
    u_loop_dram.hl_fatal = 1'b1;

    // body read time stamp
    u_loop_dram.body_times_reset();
    u_client.read_burst(4'h6, body + 40'd3072, 8'd2, 3'd5, BURST_INCR, 0, tag);
    u_client.wait_read(tag, resp, abandoned);
    if (u_loop_dram.body_last_cycle[1] != longint'(u_client.rtime[2])) fail("body read time stamp");
    note_progress();

    // reset in mid-traffic: open transactions are abandoned, memory stays
    current_op = "self-test reset";
    abort_traffic = 1'b1;
    for (int i = 0; i < 8; i++) begin
      rb = pick_burst(ref_base, ref_base + 40'h1000, 0, RandomBeatsMax);
      addr = rb.addr;
      len = rb.len;
      size = rb.size;
      burst = rb.burst;
      push_read_slot(SLV_ID_W'(i), addr, len, size, burst);
    end
    for (int i = 0; i < 4; i++) begin
      push_write(SLV_ID_W'(i), ref_base + 40'h8000 + ADDR_W'(i * 256), 8'd7, 3'd5, BURST_INCR);
      for (int b = 0; b < 8; b++) u_client.write_beat('0, '1, b == 7);
    end
    repeat (3) @(posedge clk);
    u_client.gate = 1'b0;
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    drain_reads();
    drain_writes();
    u_client.gate = 1'b1;
    abort_traffic = 1'b0;
    @(negedge clk) rst_n = 1'b1;
    for (int b = 0; b < RefBytes / BEAT_BYTES; b++) begin
      data = u_loop_dram.peek(ref_base + ADDR_W'(b * BEAT_BYTES));
      if (b >= 'h8000 / 32 && b < 'h8400 / 32) begin
        // the writes cut by the reset may have landed in part
        for (int l = 0; l < BEAT_BYTES; l++) ref_mem[b*BEAT_BYTES+l] = data[8*l+:8];
        continue;
      end
      for (int l = 0; l < BEAT_BYTES; l++) begin
        if (data[8*l+:8] != ref_mem[b*BEAT_BYTES+l]) fail("memory lost data at reset");
      end
    end

    // traffic resumes after reset
    for (int i = 0; i < 100; i++) selftest_write($urandom_range(3, 0), 1'b1);
    drain_writes();
    rp_mismatches = 0;
    for (int i = 0; i < 100; i++) begin
      kind = $urandom_range(3, 0);
      rb = pick_burst(ref_base, ref_base + RefBytes, kind, RandomBeatsMax);
      addr = rb.addr;
      len = rb.len;
      size = rb.size;
      burst = rb.burst;
      push_read_slot(SLV_ID_W'($urandom_range(15, 0)), addr, len, size, burst);
    end
    drain_reads();
    if (rp_mismatches != 0) fail($sformatf("%0d read beats differ after reset", rp_mismatches));
    note_progress();
  endtask

  // TEXTURE PORT READS
  // Reads on the texture port are queued, up to 64 open, and checked in order against expected_byte, so the
  // expected bytes come from the case like those of the slave port. A read may be told to expect SLVERR, which
  // carries zero data.
  localparam int TexReadSlots = 64;
  int tp_tag[0:TexReadSlots-1];
  logic [ADDR_W-1:0] tp_addr[0:TexReadSlots-1];
  logic [7:0] tp_len[0:TexReadSlots-1];
  logic [2:0] tp_size[0:TexReadSlots-1];
  logic [1:0] tp_burst[0:TexReadSlots-1];
  int tp_buf[0:TexReadSlots-1];
  logic [1:0] tp_resp[0:TexReadSlots-1];
  int tp_head = 0;
  int tp_count = 0;
  int tp_slot = 0;
  int tex_mismatches = 0;
  int tex_beats = 0;

  task automatic tex_retire_read();
    logic [1:0] resp;
    bit abandoned;
    logic [ADDR_W-1:0] beat;
    logic [STRB_W-1:0] lanes;
    logic [DATA_W-1:0] seen;
    logic [7:0] want;
    bit bad;
    int slot;
    int index;
    slot = tp_head;
    u_tex_client.wait_read(tp_tag[slot], resp, abandoned);
    tp_head = (tp_head + 1) % TexReadSlots;
    tp_count--;
    if (abandoned) begin
      if (!abort_traffic) fail("texture read abandoned without a reset");
      return;
    end
    for (int i = 0; i <= int'(tp_len[slot]); i++) begin
      index = tp_buf[slot] + i;
      beat  = beat_addr(tp_addr[slot], tp_len[slot], tp_size[slot], tp_burst[slot], i);
      lanes = lane_mask(beat, tp_size[slot]);
      seen  = u_tex_client.rdata[index];
      bad   = u_tex_client.rresp[index] != tp_resp[slot];
      for (int l = 0; l < STRB_W; l++) begin
        if (!lanes[l]) continue;
        want = tp_resp[slot] == RESP_OKAY ? expected_byte({beat[ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(l)}) : 8'h00;
        if (seen[8*l+:8] != want) bad = 1'b1;
      end
      tex_beats++;
      if (bad) begin
        if (tex_mismatches < 8) begin
          $display("texture read mismatch: burst %h len %0d size %0d, beat %0d at %h, RRESP %0d, expected %0d",
                   tp_addr[slot], tp_len[slot] + 1, tp_size[slot], i, beat, u_tex_client.rresp[index],
                   tp_resp[slot]);
          $display("  lanes %h", lanes);
          $display("  seen  %h", seen);
        end
        tex_mismatches++;
      end
    end
  endtask

  // Each open read has 256 beats of the client's read buffer to itself.
  task automatic tex_push_read(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                               input logic [2:0] size, input logic [1:0] burst, input logic [1:0] resp);
    int slot;
    int tag;
    while (tp_count >= TexReadSlots) tex_retire_read();
    slot = (tp_head + tp_count) % TexReadSlots;
    u_tex_client.read_burst(id, addr, len, size, burst, (tp_slot % TexReadSlots) * 256, tag);
    tp_tag[slot] = tag;
    tp_addr[slot] = addr;
    tp_len[slot] = len;
    tp_size[slot] = size;
    tp_burst[slot] = burst;
    tp_buf[slot] = (tp_slot % TexReadSlots) * 256;
    tp_resp[slot] = resp;
    tp_count++;
    tp_slot++;
  endtask

  task automatic tex_drain_reads();
    while (tp_count > 0) tex_retire_read();
  endtask

  // TEST: TEXTURE PORT SMOKE TEST
  // After the case's ops, the frame that its last read checked is read again on the texture port: 64-byte lines,
  // 1 KB bursts, then a write, which must end in SLVERR and ILLEGAL and leave memory alone.
  task automatic test_tex_smoke();
    logic [ADDR_W-1:0] lines[8];
    logic [1:0] resp;
    bit abandoned;
    int tag;
    logic [31:0] status;
    current_op = "texture reads";
    if (exp_from_ref) fail("texture smoke test after a case whose reads come from the reference image");
    lines = '{40'h0, 40'h40, 40'h3C0, 40'h1040, 40'h2A80, 40'h7FC0, 40'h9020, 40'hC000};
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);
    tex_mismatches = 0;
    foreach (lines[i]) tex_push_read(SLV_ID_W'(i), exp_base + lines[i], 8'd1, 3'd5, BURST_INCR, RESP_OKAY);
    tex_drain_reads();
    // one line per ID, all open at once
    foreach (lines[i]) tex_push_read(SLV_ID_W'(15 - i), exp_base + lines[i], 8'd1, 3'd5, BURST_INCR, RESP_OKAY);
    tex_push_read(4'h3, exp_base + 40'h4000, 8'd31, 3'd5, BURST_INCR, RESP_OKAY);
    tex_push_read(4'h3, exp_base + 40'h8200, 8'd31, 3'd5, BURST_INCR, RESP_OKAY);
    tex_push_read(4'h9, exp_base + 40'h1_0000, 8'd31, 3'd5, BURST_INCR, RESP_OKAY);
    tex_drain_reads();
    $display("texture reads: %0d beats checked, %0d differ", tex_beats, tex_mismatches);
    if (tex_mismatches != 0) fail($sformatf("%0d texture read beats differ from the frame", tex_mismatches));
    note_progress();

    current_op = "texture write";
    u_tex_client.write_burst(4'h6, exp_base + 40'h40, 8'd1, 3'd5, BURST_INCR, tag);
    u_tex_client.write_beat(noise(), '1, 1'b0);
    u_tex_client.write_beat(noise(), '1, 1'b1);
    u_tex_client.wait_write(tag, resp, abandoned);
    if (abandoned || resp != RESP_SLVERR) fail($sformatf("texture write ended with BRESP %0d", resp));
    reg_read(RegIrqStatus, status);
    if ((status & IrqIllegal) == 0) fail("no ILLEGAL after a texture write");
    tex_push_read(4'h6, exp_base + 40'h40, 8'd1, 3'd5, BURST_INCR, RESP_OKAY);
    tex_drain_reads();
    if (tex_mismatches != 0) fail("the texture write changed memory");
    wait_idle();
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);
    note_progress();
  endtask

  // TEST PROCESSES
  // Each test is a process of its own, so the simulator compiles the tests apart and the build spreads them over
  // its jobs. The main process resets the block, starts them and checks the result.
  bit test_go = 1'b0;
  bit ops_done = 1'b0;
  bit test_done = 1'b0;

  initial begin : run_case
    wait (test_go);
    if (!test_without_case()) begin
      run_ops();
      if (measure_writes) fail("the case writes nothing to measure");
      if (measure_scan) fail("the case reads nothing to measure");
      ops_done = 1'b1;
      if (test_name != "reset_mid_traffic" && test_name != "tex_smoke") test_done = 1'b1;
    end
  end

  `define SKF_TB_TEST_PROCESS(LABEL, START, NAME, TEST) \
  initial begin : LABEL \
    wait (START); \
    if (test_name == NAME) begin \
      TEST(); \
      test_done = 1'b1; \
    end \
  end

  `SKF_TB_TEST_PROCESS(run_tex_smoke, ops_done, "tex_smoke", test_tex_smoke)
  `SKF_TB_TEST_PROCESS(run_reset_mid_traffic, ops_done, "reset_mid_traffic", test_reset_mid_traffic)
  `SKF_TB_TEST_PROCESS(run_apb_regs, test_go, "apb_regs", test_apb_regs)
  `SKF_TB_TEST_PROCESS(run_reset_ports, test_go, "reset_ports", test_reset_ports)
  `SKF_TB_TEST_PROCESS(run_bfm_selftest, test_go, "bfm_selftest", test_bfm_selftest)

  `undef SKF_TB_TEST_PROCESS

  initial begin : run_reset_sweep
    wait (test_go);
    if (test_name == "reset_sweep" || test_name == "reset_status") begin
      test_reset_sweep();
      test_done = 1'b1;
    end
  end

  // MAIN
  function automatic bit test_without_case();
    return test_name == "apb_regs" || test_name == "bfm_selftest" || test_name == "reset_ports" ||
        test_name == "reset_sweep" || test_name == "reset_status";
  endfunction

  initial begin
    string value;
    int unsigned number;
    if ($value$plusargs("seed=%d", number)) seed = number;
    void'($urandom(seed));
    if ($value$plusargs("test=%s", value)) test_name = value;
    if ($value$plusargs("case=%s", value)) case_dir = value;
    case_name = case_dir;
    for (int i = case_dir.len() - 1; i >= 0; i--) begin
      if (case_dir[i] == "/") begin
        case_name = case_dir.substr(i + 1, case_dir.len() - 1);
        break;
      end
    end
    if (test_name == "ops") run_name = case_name;
    else if (case_name == "") run_name = test_name;
    else run_name = {test_name, ".", case_name};
    for (int s = 0; s < NUM_SURF; s++) begin
      desc_valid[s]   = 1'b0;
      active_valid[s] = 1'b0;
      desc_plane[s] = 0;
      plane_written[s] = 0;
    end

    dram_latency = u_dram.latency;
    for (int c = 0; c < NUM_CLASSES; c++) ring_written[c] = 1'b0;

    // default backpressure outside the throughput tests
    if (!$value$plusargs("dram_bp=%d", number)) u_dram.set_backpressure(10);
    if ($value$plusargs("client_bp=%d", number)) u_client.set_backpressure(number, number / 2);
    else u_client.set_backpressure(10, 5);
    if (test_name == "write_throughput" || test_name == "scan_throughput") begin
      u_dram.set_backpressure(0);
      u_dram.jitter = 0;
      u_client.set_backpressure(0, 0);
    end
    if (test_name == "bfm_selftest") loopback = 1'b1;
    // The texture client draws no random numbers in the other tests, so their traffic does not change.
    u_tex_client.set_backpressure(0, 0);
    if (test_name != "tex_smoke") u_tex_client.seeded = 1'b1;
    if ($test$plusargs("dry_run")) dry_run = 1'b1;
    if ($test$plusargs("targets_advisory")) targets_advisory = 1'b1;
    if (!test_without_case() && case_dir == "") fail("no +case=DIR given");

    current_op = "reset";
    repeat (10) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    note_progress();

    if (test_name == "split_strobe") begin
      split_strobes = 1'b1;
      u_client.set_backpressure(0, 0);
    end else if (test_name == "burst4k") begin
      burst_override = 4096;
    end else if (test_name == "random_reads") begin
      random_reads = 1'b1;
      u_client.set_backpressure(30, 10);
    end else if (test_name == "write_throughput") begin
      measure_writes = 1'b1;
    end else if (test_name == "scan_throughput") begin
      measure_scan = 1'b1;
      read_ids = 4;
    end else if (test_name == "tex_smoke") begin
      u_tex_client.set_backpressure(10, 5);
    end else if (test_name != "ops" && test_name != "reset_mid_traffic" && !test_without_case()) begin
      fail({"unknown test ", test_name});
    end
    test_go = 1'b1;
    wait (test_done);

    if (!test_without_case()) begin
      $display("memory checks: %0d headers after their writes, %0d of partial commits, %0d commit beats beside %s",
               u_dram.headers_checked, u_dram.partial_headers, u_dram.live_beats, "live bytes");
      $display("MEASURE dram_write_bytes %0d", u_dram.total_write_beats * BEAT_BYTES);
      $display("MEASURE uncompressed_bytes %0d", uncompressed_bytes);
      // header waits
      if (tx_hdr_waits != 0) begin
        $display("header waits: %0d measured, each within its bound, longest %0d cycles", tx_hdr_waits,
                 tx_hdr_wait_max);
      end
      if ($value$plusargs("target_dram_pct=%d", number)) begin
        if (uncompressed_bytes == 0) fail("no client bytes written for the memory traffic target");
        target("dram_write_pct", 100.0 * real'(u_dram.total_write_beats * BEAT_BYTES) / real'(uncompressed_bytes),
               real'(number), 1'b0);
      end
    end
    if (target_misses != 0) fail($sformatf("%0d targets missed", target_misses));
    finished = 1'b1;
    if (dry_run) $display("PARSED %s", run_name);
    else $display("PASS %s", run_name);
    $finish;
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  property hold_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  slv_b_hold : assert property (hold_until_ready(slv_rsp.b_valid, slv_req.b_ready, slv_rsp.b));
  slv_r_hold : assert property (hold_until_ready(slv_rsp.r_valid, slv_req.r_ready, slv_rsp.r));
  tex_b_hold : assert property (hold_until_ready(tex_rsp.b_valid, tex_req.b_ready, tex_rsp.b));
  tex_r_hold : assert property (hold_until_ready(tex_rsp.r_valid, tex_req.r_ready, tex_rsp.r));
  mst_aw_hold : assert property (hold_until_ready(mst_req.aw_valid, mst_rsp.aw_ready, mst_req.aw));
  mst_ar_hold : assert property (hold_until_ready(mst_req.ar_valid, mst_rsp.ar_ready, mst_req.ar));
  mst_w_hold : assert property (hold_until_ready(mst_req.w_valid, mst_rsp.w_ready, mst_req.w));
  irq_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

  // Out of reset every valid, ready and APB response flag is known, also in a netlist that starts from X.
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slv_rsp.aw_ready, slv_rsp.w_ready, slv_rsp.b_valid, slv_rsp.ar_ready, slv_rsp.r_valid, mst_req.aw_valid,
       mst_req.w_valid, mst_req.b_ready, mst_req.ar_valid, mst_req.r_ready, apb_rsp.pready, apb_rsp.pslverr, irq,
       tex_rsp.aw_ready, tex_rsp.w_ready, tex_rsp.b_valid, tex_rsp.ar_ready, tex_rsp.r_valid}
  ))
  else fail("a valid, ready, PREADY, PSLVERR or irq_o output is X or Z out of reset");
`endif

endmodule
