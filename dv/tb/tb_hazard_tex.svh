  // TEXTURE CLIENT
  // Texture reads run beside the operations of a random test while its RREADY stretches run, so they pause at the
  // quiet points and before a reset. They are small: 64-byte lines, single beats and short INCR and WRAP bursts
  // inside one window or across windows and SBs, mostly of the working SBs, on all 16 IDs.
  localparam int TexOpenMax = 24;
  localparam int TexNumBase = 1000000;  // texture reads are reported as read TexNumBase + n
  localparam logic [MST_ID_W-1:0] TexBodyReadId = {ID_BODY, TEX_BODY_READ_INDEX};

  bit tex_on = 1'b0;
  bit tex_rready_held = 1'b0;  // RREADY low until released, for the HOLD probe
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
        u_tex_client.rready_low = tex_rready_held ? 100 : tex_rready_base;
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
      if (pool_on) tex_body_check();
      if (u_tex_client.failed) fail({"texture client: ", u_tex_client.fail_msg});
    end
  end

  function automatic void tex_report();
    $display("texture: %0d reads (%0d lines, %0d WRAP, %0d pass-through, %0d across SBs), %0d window pieces",
             stat_tex_reads, stat_tex_lines, stat_tex_wraps, stat_tex_pt, stat_tex_cross, stat_tex_pieces);
    $display("texture: %0d beats with an error response", stat_tex_errors);
    if (stat_tex_reads == 0) fail("no texture read was accepted");
    tex_write_report();
  endfunction

  // TEXTURE WRITES
  // With +tex_writes the texture client also issues write bursts of every kind and length beside its reads, to
  // the surfaces, the pass-through window and a trap page that nothing else uses. The port must drop every beat,
  // so a write that reached memory shows up as a stale read of a surface or the window, or as a master write to the
  // trap page. At most two are open, so an AW often waits while the previous burst has not had its B.
  localparam logic [ADDR_W-1:0] TexTrapBase = 40'h03_0010_0000;
  localparam logic [31:0] IrqIllegal = 32'h10;

  bit tex_writes_on = 1'b0;
  int tex_resets = 0;
  int tex_wtag_ring[0:255];
  int tex_wtag_head = 0;
  int tex_wtag_count = 0;
  bit tex_illegal_due = 1'b0;  // a texture write was accepted since ILLEGAL was last cleared
  int stat_tex_writes = 0;
  int stat_tex_write_kind[0:2] = '{0, 0, 0};  // FIXED, INCR, WRAP
  int stat_tex_write_long = 0;
  int stat_tex_write_beats = 0;
  int stat_tex_bs = 0;
  int stat_tex_aw_waits = 0;  // cycles a texture AW waited behind an open texture write
  int stat_hold_waits = 0;  // cycles a texture AW waited while HOLD was proven set
  int stat_hold_probes = 0;
  int stat_illegal_probes = 0;

  always @(negedge rst_n) tex_resets++;

  initial begin : tex_write_reap
    logic [1:0] resp;
    bit abandoned;
    forever begin
      if (tex_wtag_count > 0) begin
        u_tex_client.wait_write(tex_wtag_ring[tex_wtag_head], resp, abandoned);
        tex_wtag_head = (tex_wtag_head + 1) % 256;
        tex_wtag_count--;
      end else begin
        @(posedge clk);
      end
    end
  end

  // One write burst with its beats. Beats stop at a reset, which drops the queued ones.
  task automatic tex_write_steps();
    int tag;
    int area;
    int kind;
    int beats;
    int size;
    int gap_max;
    int epoch;
    logic [SLV_ID_W-1:0] id;
    logic [ADDR_W-1:0] page;
    logic [ADDR_W-1:0] addr;
    logic [STRB_W-1:0] strb;
    epoch = tex_resets;
    id = SLV_ID_W'($urandom_range(15, 0));
    area = $urandom_range(9, 0);
    if (area < 4) page = Surf0Base + (ADDR_W'($urandom_range(Surf0Pages - 1, 0)) << PAGE_SHIFT);
    else if (area < 6) page = Surf1Base + (ADDR_W'($urandom_range(Surf1Pages - 1, 0)) << PAGE_SHIFT);
    else if (area < 7 && video_on) page = Surf2Base;
    else if (area < 8) page = PtBase;
    else page = TexTrapBase;

    // burst kind, length and size
    kind = $urandom_range(2, 0);
    if (kind == 0) begin
      beats = $urandom_range(16, 1);
      size  = $urandom_range(5, 0);
    end else if (kind == 2) begin
      beats = 2 << $urandom_range(3, 0);
      size  = $urandom_range(5, 0);
    end else begin
      beats = chance(70) ? $urandom_range(16, 1) : $urandom_range(256, 17);
      size  = $urandom_range(5, 0);
      while ((beats << size) > 4096) size--;
    end
    if (beats > 16) stat_tex_write_long++;
    addr = page + ADDR_W'((1 << size) * $urandom_range((4096 - (beats << size)) >> size, 0));
    if (kind == 1 && chance(30)) addr = addr + ADDR_W'($urandom_range((1 << size) - 1, 0));
    if (kind == 0) addr = page + ADDR_W'($urandom_range(4096 - (1 << size), 0));

    u_tex_client.bready_low = chance(50) ? 0 : $urandom_range(95, 20);
    u_tex_client.write_burst(id, addr, 8'(beats - 1), 3'(size), kind == 0 ? BURST_FIXED : kind == 1 ? BURST_INCR :
                             BURST_WRAP, tag);
    if (tag < 0) return;
    tex_wtag_ring[(tex_wtag_head+tex_wtag_count)%256] = tag;
    tex_wtag_count++;
    stat_tex_write_kind[kind]++;

    // beats, with a gap before each
    gap_max = chance(60) ? 0 : chance(70) ? 3 : 40;
    for (int b = 0; b < beats; b++) begin
      if (gap_max > 0) repeat ($urandom_range(gap_max, 0)) @(posedge clk);
      if (tex_resets != epoch || !rst_n) return;
      strb = chance(10) ? '0 : STRB_W'($urandom()) | STRB_W'($urandom());
      u_tex_client.write_beat(noise(), strb, b == beats - 1);
    end
  endtask

  initial begin : tex_writer
    forever begin
      @(posedge clk);
      if (!tex_writes_on || !stretch_on || !rst_n || u_tex_client.writes_open >= 2 || tex_wtag_count >= 200) continue;
      if (chance(98)) continue;
      tex_write_steps();
    end
  end

  // TEXTURE WRITE MONITOR
  // One burst is open from its AW to its B. WREADY may be high only while it has beats left, and its B comes after
  // the last beat, SLVERR and with its ID. AWREADY is low from the AW to the B and in reset.
  bit tw_open = 1'b0;
  logic [SLV_ID_W-1:0] tw_id;
  int tw_left = 0;

  // HOLD is set from the cycle after a FRAME or INVALIDATE write. A STATUS read that shows it still set proves it
  // was set up to two cycles before (the read data may be registered), so a texture AW accepted from the write to
  // then fails. A command written while a drain may still run can queue another drain behind it, so the window is
  // only opened once reads of STATUS have shown HOLD clear for every command written.
  longint hold_start = -1;
  longint hold_first_aw = -1;
  int hold_commands = 0;
  int hold_waits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (tex_rsp.aw_ready) fail("texture AWREADY high in reset");
      if (tex_rsp.w_ready) fail("texture WREADY high in reset");
      tw_open = 1'b0;
      tex_illegal_due = 1'b0;
      hold_start = -1;
      hold_commands = 0;
    end else begin
      // B ahead of W, so that a B in the cycle of the last beat is caught
      if (tex_rsp.b_valid && !tw_open) fail("texture B valid with no texture write open");
      if (tex_rsp.b_valid && tw_open && tw_left > 0) begin
        fail($sformatf("texture B valid with %0d W beats of the burst still to take", tw_left));
      end
      if (tex_rsp.b_valid && tex_req.b_ready) begin
        if (tex_rsp.b.id != tw_id) begin
          fail($sformatf("texture B with ID %0d for the write of ID %0d", tex_rsp.b.id, tw_id));
        end
        if (tex_rsp.b.resp != RESP_SLVERR) fail($sformatf("texture write answered with BRESP %0d", tex_rsp.b.resp));
        tw_open = 1'b0;
        stat_tex_bs++;
      end else if (tw_open && tex_rsp.aw_ready) begin
        fail("texture AWREADY high while a texture write waits for its B");
      end
      if (tex_req.aw_valid && !tex_rsp.aw_ready && tw_open) stat_tex_aw_waits++;
      if (tex_req.aw_valid && !tex_rsp.aw_ready && !tw_open && hold_start >= 0) hold_waits++;
      if (tex_req.aw_valid && tex_rsp.aw_ready) begin
        tw_open = 1'b1;
        tw_id = tex_req.aw.id;
        tw_left = int'(tex_req.aw.len) + 1;
        tex_illegal_due = 1'b1;
        stat_tex_writes++;
        if (hold_start >= 0 && hold_first_aw < 0) hold_first_aw = longint'(cycle);
      end
      if (tex_rsp.w_ready && (!tw_open || tw_left == 0)) fail("texture WREADY high with no texture write beat to take");
      if (tex_req.w_valid && tex_rsp.w_ready && tw_open && tw_left > 0) begin
        if (tex_req.w.last != (tw_left == 1)) begin
          fail($sformatf("testbench: texture WLAST %0d with %0d beats left", tex_req.w.last, tw_left));
        end
        tw_left--;
        stat_tex_write_beats++;
      end

      // HOLD windows
      if (apb_req.psel && apb_req.penable && apb_rsp.pready) begin
        if (apb_req.pwrite && apb_req.paddr == RegCtrl && apb_req.pstrb[0] && apb_req.pwdata[1:0] != 0) begin
          hold_start = hold_commands == 0 ? longint'(cycle) + 1 : -1;
          hold_first_aw = -1;
          hold_waits = 0;
          if (hold_commands < 2) hold_commands++;
        end
        if (!apb_req.pwrite && apb_req.paddr == RegStatus && apb_rsp.prdata[1] && hold_start >= 0) begin
          if (hold_first_aw >= 0 && hold_first_aw <= longint'(cycle) - 2) begin
            fail($sformatf("texture AW accepted in cycle %0d while HOLD was set (from cycle %0d to a read at %0d)",
                           hold_first_aw, hold_start, cycle));
          end
          stat_hold_waits += hold_waits;
          hold_waits = 0;
        end
        if (!apb_req.pwrite && apb_req.paddr == RegStatus && !apb_rsp.prdata[1]) begin
          hold_start = -1;
          if (hold_commands > 0) hold_commands--;
        end
        if (!apb_req.pwrite && apb_req.paddr == RegIrqStatus && apb_rsp.prdata[5]) hold_start = -1;
      end
    end
  end

  // Texture writes must never reach memory.
  always @(posedge clk) begin
    if (rst_n && mst_req.aw_valid && mst_rsp.aw_ready && mst_req.aw.addr >= TexTrapBase &&
        mst_req.aw.addr < TexTrapBase + 40'h1000) begin
      fail($sformatf("master write to %h, which only texture writes address", mst_req.aw.addr));
    end
  end

  function automatic logic [31:0] tex_irq_mask();
    return tex_writes_on ? ~IrqIllegal : '1;
  endfunction

  // ILLEGAL against the texture writes since the last clear, which the caller clears next.
  function automatic void tex_irq_check(input logic [31:0] status);
    if (status[4] != tex_illegal_due) begin
      fail($sformatf("ILLEGAL is %0d after texture writes %0d", status[4], tex_illegal_due));
    end
    tex_illegal_due = 1'b0;
  endfunction

  task automatic tex_wait_writes();
    while (u_tex_client.writes_open != 0) @(posedge clk);
  endtask

  // At a quiet point: one burst alone must raise ILLEGAL once, and a burst presented while a drain is held open
  // by a texture read with RREADY low must wait for the drain.
  task automatic tex_write_probe_steps();
    logic [31:0] status;
    if (!tex_writes_on) return;
    reg_write(RegIrqStatus, IrqIllegal);
    tex_illegal_due = 1'b0;
    tex_write_steps();
    tex_wait_writes();
    reg_read(RegIrqStatus, status);
    if (!status[4]) fail("ILLEGAL not raised by a texture write");
    reg_write(RegIrqStatus, IrqIllegal);
    tex_illegal_due = 1'b0;
    repeat (50) @(posedge clk);
    reg_read(RegIrqStatus, status);
    if (status[4]) fail("ILLEGAL raised again after its clear with no texture write open");
    stat_illegal_probes++;

    for (int k = 0; k < 2; k++) begin
      status = 32'h2;
      while (status[1]) reg_read(RegStatus, status);
    end
    tex_rready_held = 1'b1;
    u_tex_client.rready_low = 100;
    tex_issue();
    while (u_tex_client.ar_q_count != 0 || tex_req.ar_valid) @(posedge clk);
    reg_write(RegCtrl, 32'h1);
    tex_write_steps();
    repeat (200) @(posedge clk);
    reg_read(RegStatus, status);
    if (!status[1]) fail("HOLD clear while a texture read is held by RREADY");
    if (u_tex_client.writes_open == 0 || tw_open) fail("texture write accepted during the drain");
    tex_rready_held = 1'b0;
    u_tex_client.rready_low = tex_rready_base;
    wait_frame_done();
    tex_wait_writes();
    while (u_tex_client.reads_open != 0) @(posedge clk);
    reg_read(RegIrqStatus, status);
    if (!status[4]) fail("ILLEGAL not raised by the texture write after the drain");
    reg_write(RegIrqStatus, IrqIllegal);
    tex_illegal_due = 1'b0;
    stat_hold_probes++;
  endtask

  function automatic void tex_write_report();
    if (!tex_writes_on) return;
    $display("texture: %0d writes accepted (%0d FIXED, %0d INCR, %0d WRAP, %0d over 16 beats), %0d W beats, %0d B",
             stat_tex_writes, stat_tex_write_kind[0], stat_tex_write_kind[1], stat_tex_write_kind[2],
             stat_tex_write_long, stat_tex_write_beats, stat_tex_bs);
    $display("texture: AW waited %0d cycles behind an open write and %0d under HOLD, %0d ILLEGAL and %0d HOLD probes",
             stat_tex_aw_waits, stat_hold_waits, stat_illegal_probes, stat_hold_probes);
    if (stat_tex_writes == 0) fail("no texture write was accepted");
    if (stat_hold_probes == 0) fail("no HOLD probe ran");
  endfunction
