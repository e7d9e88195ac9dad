  // TEXTURE CLIENT
  // Texture reads run beside the operations of a random test while its RREADY stretches run, so they pause at the
  // quiet points and before a reset. They are small: 64-byte lines, single beats and short INCR and WRAP bursts
  // inside one window or across windows and SBs, mostly of the working SBs, on all 16 IDs.
  localparam int TexOpenMax = 24;
  localparam int TexNumBase = 1000000;  // texture reads are reported as read TexNumBase + n
  localparam logic [MST_ID_W-1:0] TexBodyReadId = {ID_BODY, TEX_BODY_READ_INDEX};

  bit tex_on = 1'b0;
  int tex_rready_base = 20;
  int tex_issued = 0;
  int tex_tag_ring[0:255];
  int tex_tag_head = 0;
  int tex_tag_count = 0;
  int stat_tex_reads = 0;
  int stat_tex_pieces = 0;
  int stat_tex_lines = 0;
  int stat_tex_cross = 0;
  int stat_tex_wraps = 0;
  int stat_tex_pt = 0;
  int stat_tex_errors = 0;

  skf_tb_axi_master #(
    .Salt(47)
  ) u_tex_client (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (tex_req),
    .rsp_i  (tex_rsp)
  );

  initial begin : tex_reap
    logic [1:0] resp;
    bit abandoned;
    forever begin
      if (tex_tag_count > 0) begin
        u_tex_client.wait_read(tex_tag_ring[tex_tag_head], resp, abandoned);
        tex_tag_head = (tex_tag_head + 1) % 256;
        tex_tag_count--;
      end else begin
        @(posedge clk);
      end
    end
  end

  // Address range of a texture read: one SB, or a run of SBs of its surface when the burst may cross.
  logic [ADDR_W-1:0] tex_lo;
  logic [ADDR_W-1:0] tex_hi;
  skf_tb_burst_t tex_rb;

  function automatic void tex_range(input bit across);
    int u;
    int area;
    if (tile_work > 0 && chance(70)) begin
      u = work_unit(pick_work());
    end else begin
      area = $urandom_range(video_on ? 2 : 1, 0);
      if (area == 0) u = bank_issue() * Surf0Sbs + $urandom_range(Surf0Sbs - 1, 0);
      else if (area == 1) u = UnitS1 + $urandom_range(Surf1Sbs - 1, 0);
      else u = vid_first(vid_issue_range()) + $urandom_range(video_units() - 1, 0);
    end
    tex_lo = unit_addr(u);
    tex_hi = tex_lo + ADDR_W'(BEAT_BYTES * unit_beats(u));
    if (!across) return;
    if (u < UnitS1 && u % Surf0Sbs < Surf0Sbs - 1) tex_hi = tex_hi + ADDR_W'(BEAT_BYTES * unit_beats(u));
    else if (u >= UnitS1 && u < UnitPt - 1) tex_hi = tex_hi + ADDR_W'(BEAT_BYTES * unit_beats(u));
  endfunction

  task automatic tex_issue();
    int choice;
    int tag;
    logic [SLV_ID_W-1:0] id;
    choice = $urandom_range(99, 0);
    id = SLV_ID_W'($urandom_range(15, 0));
    tex_range(choice >= 55 && choice < 80);
    if (choice < 35) begin
      // one 64-byte line
      tex_rb.addr = tex_lo + ADDR_W'(64 * $urandom_range(int'((tex_hi - tex_lo) / 64) - 1, 0));
      tex_rb.len = 8'd1;
      tex_rb.size = 3'd5;
      tex_rb.burst = BURST_INCR;
      stat_tex_lines++;
    end else if (choice < 55) begin
      tex_rb = pick_burst(tex_lo, tex_hi, $urandom_range(2, 0), 1);
    end else if (choice < 80) begin
      tex_rb = pick_burst(tex_lo, tex_hi, $urandom_range(2, 0), 8);
    end else if (choice < 95) begin
      tex_rb = pick_burst(tex_lo, tex_hi, 3, 16);
      stat_tex_wraps++;
    end else begin
      tex_rb = pick_burst(PtBase, PtBase + ADDR_W'(PtUnits * 32), $urandom_range(3, 0), 4);
      stat_tex_pt++;
    end
    u_tex_client.read_burst(id, tex_rb.addr, tex_rb.len, tex_rb.size, tex_rb.burst, (tex_issued % 200) * 256, tag);
    tex_issued++;
    if (tag >= 0) begin
      tex_tag_ring[(tex_tag_head+tex_tag_count)%256] = tag;
      tex_tag_count++;
    end
  endtask

  // Reads go out at random gaps while the test's stretches run, at most TexOpenMax open.
  initial begin : tex_client
    forever begin
      @(posedge clk);
      if (!tex_on || !stretch_on || !rst_n || u_tex_client.reads_open >= TexOpenMax || tex_tag_count >= 200) continue;
      if (u_tex_client.ar_q_count > 2 || chance(70)) continue;
      tex_issue();
    end
  end

  // RREADY of the texture port: a base rate, with stretches held low while the test's stretches run.
  initial begin : tex_rready
    forever begin
      if (tex_on && stretch_on && chance(2)) begin
        u_tex_client.rready_low = 100;
        repeat ($urandom_range(300, 20)) @(posedge clk);
      end
      if (tex_on) begin
        u_tex_client.rready_low = tex_rready_base;
        repeat ($urandom_range(200, 20)) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  end

  // TEXTURE MONITOR
  // Texture reads take the read slots from Slots on, so the shared checks (check_read, open_floor) see them as they
  // see display reads. Each window piece takes its own hazard check, so a piece is a run of beats in one window of
  // one unit. The bounds are taken from the scoreboard as it stood at the falling edge before the handshake, which
  // puts a texture AR ahead of a B of its own cycle and a texture R beat ahead of a W beat of its own cycle, as the
  // display monitor orders them.
  int snap_floor[0:NumUnits-1];
  int snap_tail[0:NumUnits-1];
  int tx_next = 0;
  int tx_fifo[0:16*Slots-1];
  int tx_fifo_head[0:15];
  int tx_fifo_count[0:15];
  int tx_burst_id = -1;  // ID of the burst whose beats are being returned
  logic [ADDR_W-1:0] tx_body_lo[0:MaxBodyReads-1];  // texture body reads in flight, in order
  logic [ADDR_W-1:0] tx_body_hi[0:MaxBodyReads-1];
  int tx_body_head = 0;
  int tx_body_count = 0;

  always @(negedge clk) begin
    for (int u = 0; u < NumUnits; u++) begin
      snap_floor[u] = unit_floor[u];
      snap_tail[u]  = unit_tail[u];
    end
  end

  function automatic void tex_monitor_reset();
    for (int r = Slots; r < ReadSlots; r++) mr_open[r] = 1'b0;
    for (int i = 0; i < 16; i++) begin
      tx_fifo_head[i]  = 0;
      tx_fifo_count[i] = 0;
    end
    tx_burst_id = -1;
    tx_body_head = 0;
    tx_body_count = 0;
  endfunction

  initial tex_monitor_reset();

  function automatic void tex_ar();
    int slot;
    int key;
    int u;
    int window;
    int found;
    int last_window;
    logic [ADDR_W-1:0] addr;
    slot = Slots + tx_next % Slots;
    if (mr_open[slot]) fail("testbench: too many texture reads open in the monitor");
    mr_open[slot] = 1'b1;
    mr_num[slot] = TexNumBase + tx_next;
    mr_id[slot] = tex_req.ar.id;
    mr_addr[slot] = tex_req.ar.addr;
    mr_len[slot] = tex_req.ar.len;
    mr_size[slot] = tex_req.ar.size;
    mr_burst[slot] = tex_req.ar.burst;
    mr_accept[slot] = cycle;
    mr_beat[slot] = 0;
    mr_pcount[slot] = 0;
    last_window = -1;
    for (int i = 0; i <= int'(tex_req.ar.len); i++) begin
      addr = beat_addr(tex_req.ar.addr, tex_req.ar.len, tex_req.ar.size, tex_req.ar.burst, i);
      key = unit_key(addr, bank_at(cycle), vid_range_at(cycle));
      if (key < 0) fail($sformatf("testbench: texture read beat at %h is outside the scoreboard", addr));
      u = key / UnitBeatsMax;
      window = key / WINDOW_BEATS;
      found = -1;
      if (mr_pcount[slot] > 0 && window == last_window) found = mr_pcount[slot] - 1;
      if (found < 0) begin
        found = mr_pcount[slot];
        mr_pu[slot*MaxBeats+found] = u;
        mr_plo[slot*MaxBeats+found] = snap_floor[u] > unit_fold[u] ? snap_floor[u] : unit_fold[u];
        mr_phi[slot*MaxBeats+found] = -1;
        mr_perr[slot*MaxBeats+found] = unit_bad[u] || unit_lost[u];
        mr_pepoch[slot*MaxBeats+found] = unit_bad_epoch[u];
        mr_pcount[slot]++;
        stat_tex_pieces++;
      end
      last_window = window;
      mr_key[slot*MaxBeats+i] = key;
      mr_piece[slot*MaxBeats+i] = found;
    end
    if (mr_pcount[slot] > 1 && mr_pu[slot*MaxBeats] != mr_pu[slot*MaxBeats+mr_pcount[slot]-1]) stat_tex_cross++;
    tx_fifo[int'(tex_req.ar.id)*Slots+(tx_fifo_head[tex_req.ar.id]+tx_fifo_count[tex_req.ar.id])%Slots] = slot;
    tx_fifo_count[tex_req.ar.id]++;
    tx_next++;
    stat_tex_reads++;
  endfunction

  function automatic void tex_r();
    int id;
    int slot;
    int index;
    int p;
    int u;
    id = int'(tex_rsp.r.id);
    if (tx_burst_id >= 0 && tx_burst_id != id) begin
      fail($sformatf("texture R beat of ID %0d inside the burst of ID %0d", id, tx_burst_id));
    end
    tx_burst_id = tex_rsp.r.last ? -1 : id;
    if (tx_fifo_count[id] == 0) begin
      fail($sformatf("texture R beat with ID %0d and no texture read of that ID open", id));
      return;
    end
    slot = tx_fifo[id*Slots+tx_fifo_head[id]];
    index = slot * MaxBeats + mr_beat[slot];
    mr_data[index] = tex_rsp.r.data;
    mr_resp[index] = tex_rsp.r.resp;
    if (tex_rsp.r.resp != RESP_OKAY) stat_tex_errors++;
    p = mr_piece[index];
    u = mr_pu[slot*MaxBeats+p];
    if (mr_phi[slot*MaxBeats+p] < 0) begin
      mr_phi[slot*MaxBeats+p] = snap_tail[u] > mr_plo[slot*MaxBeats+p] ? snap_tail[u] : mr_plo[slot*MaxBeats+p];
      mr_pfirst[slot*MaxBeats+p] = cycle;
      if (unit_bad[u]) mr_perr[slot*MaxBeats+p] = 1'b1;
    end
    if (tex_rsp.r.last != (mr_beat[slot] == int'(mr_len[slot]))) begin
      fail($sformatf("texture read %0d (ID %0d at %h): RLAST %0d on beat %0d of %0d", mr_num[slot], id, mr_addr[slot],
                     tex_rsp.r.last, mr_beat[slot], mr_len[slot] + 1));
    end
    if (mr_beat[slot] == int'(mr_len[slot])) begin
      check_read(slot);
      mr_open[slot] = 1'b0;
      tx_fifo_head[id] = (tx_fifo_head[id] + 1) % Slots;
      tx_fifo_count[id]--;
    end else begin
      mr_beat[slot]++;
    end
  endfunction

  // A commit body write into a pool block while a texture body read of it is in flight is a hazard, as it is for
  // the display path's body reads.
  function automatic void tex_body_check();
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] last;
    if (mst_req.aw_valid && mst_rsp.aw_ready && mst_req.aw.id >= 'h10 && mst_req.aw.id <= 'h17) begin
      addr = mst_req.aw.addr;
      last = addr + ADDR_W'(BEAT_BYTES * (int'(mst_req.aw.len) + 1));
      if (addr >= PoolBase && addr < PoolBase + ADDR_W'(pool_pages * 4096)) begin
        for (int k = 0; k < tx_body_count; k++) begin
          if (tx_body_lo[(tx_body_head+k)%MaxBodyReads] < last && tx_body_hi[(tx_body_head+k)%MaxBodyReads] > addr) begin
            fail($sformatf("body write into block %h while a texture body read of it is in flight", addr));
          end
        end
      end
    end
    if (mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id == TexBodyReadId) begin
      if (tx_body_count == MaxBodyReads) fail("testbench: too many texture body reads");
      tx_body_lo[(tx_body_head+tx_body_count)%MaxBodyReads] = mst_req.ar.addr;
      tx_body_hi[(tx_body_head+tx_body_count)%MaxBodyReads] = mst_req.ar.addr +
          ADDR_W'(BEAT_BYTES * (int'(mst_req.ar.len) + 1));
      tx_body_count++;
    end
    if (mst_rsp.r_valid && mst_req.r_ready && mst_rsp.r.last && mst_rsp.r.id == TexBodyReadId && tx_body_count > 0) begin
      tx_body_head = (tx_body_head + 1) % MaxBodyReads;
      tx_body_count--;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tex_monitor_reset();
    end else begin
      if (tex_req.ar_valid && tex_rsp.ar_ready) tex_ar();
      if (tex_rsp.r_valid && tex_req.r_ready) tex_r();
      if (tex_rsp.b_valid && tex_req.b_ready) fail("texture B with no texture write issued");
      if (pool_on) tex_body_check();
      if (u_tex_client.failed) fail({"texture client: ", u_tex_client.fail_msg});
    end
  end

  function automatic void tex_report();
    $display("texture: %0d reads (%0d lines, %0d WRAP, %0d pass-through, %0d across SBs), %0d window pieces",
             stat_tex_reads, stat_tex_lines, stat_tex_wraps, stat_tex_pt, stat_tex_cross, stat_tex_pieces);
    $display("texture: %0d beats with an error response", stat_tex_errors);
    if (stat_tex_reads == 0) fail("no texture read was accepted");
  endfunction
