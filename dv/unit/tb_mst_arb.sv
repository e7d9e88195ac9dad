// Unit testbench of skf_mst_arb: AR priority, AWQOS under the write floor, credits, ring refills.
`timescale 1ns / 1ps
module tb_mst_arb;
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int RdCredits = cfg_field(Cfg, CfgRdCredits);
  localparam int PoolRead = cfg_field(Cfg, CfgRdPoolRead);
  localparam int PoolWrite = cfg_field(Cfg, CfgRdPoolWrite);
  localparam int PoolPt = cfg_field(Cfg, CfgRdPoolPt);
  localparam int PoolRefill = cfg_field(Cfg, CfgRdPoolRefill);
  localparam int PoolShared = RdCredits - PoolRead - PoolWrite - PoolPt - PoolRefill;
  localparam int NumSource = 5;
  localparam int Watchdog = 20000;
  localparam logic [3:0] ClientQos = 4'hd;
  localparam int FloorWindow = 16;
  localparam int CommitWrites = 120;

  // AR sources, in the order of the ID classes, and ring refills
  localparam int Hdr = 0;
  localparam int Body = 1;
  localparam int Wrp = 2;
  localparam int Pt = 3;
  localparam int Refill = 4;

  logic clk;
  logic rst_n;

  // DUT PORTS
  skf_qos_t qos;
  logic rd_err;
  logic idle;
  skf_axi_mst_req_t mst_req;
  skf_axi_mst_rsp_t mst_rsp;
  skf_axi_mst_ax_t src_ar[NumSource];
  logic [NumSource-1:0] src_valid;
  logic [NumSource-1:0] src_ready;
  skf_axi_mst_r_t hdr_r;
  logic hdr_r_valid;
  skf_body_beat_t body_r;
  logic body_r_valid;
  skf_axi_mst_r_t prefetch_r;
  logic prefetch_r_valid;
  skf_axi_mst_r_t pt_r;
  logic pt_r_valid;
  skf_axi_mst_r_t refill_r;
  logic refill_r_valid;
  skf_axi_mst_ax_t commit_aw;
  logic commit_aw_valid;
  logic commit_aw_ready;
  skf_axi_w_t commit_w;
  logic commit_w_valid;
  logic commit_w_ready;
  logic pt_aw_ready;
  logic pt_w_ready;
  skf_axi_mst_b_t commit_b;
  logic commit_b_valid;
  skf_axi_mst_b_t pt_b;
  logic pt_b_valid;

  skf_mst_arb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .qos_i              (qos),
      .rd_err_o           (rd_err),
      .idle_o             (idle),
      .mst_req_o          (mst_req),
      .mst_rsp_i          (mst_rsp),
      .hdr_ar_i           (src_ar[Hdr]),
      .hdr_ar_valid_i     (src_valid[Hdr]),
      .hdr_ar_ready_o     (src_ready[Hdr]),
      .body_ar_i          (src_ar[Body]),
      .body_ar_valid_i    (src_valid[Body]),
      .body_ar_ready_o    (src_ready[Body]),
      .prefetch_ar_i      (src_ar[Wrp]),
      .prefetch_ar_valid_i(src_valid[Wrp]),
      .prefetch_ar_ready_o(src_ready[Wrp]),
      .pt_ar_i            (src_ar[Pt]),
      .pt_ar_valid_i      (src_valid[Pt]),
      .pt_ar_ready_o      (src_ready[Pt]),
      .refill_ar_i        (src_ar[Refill]),
      .refill_ar_valid_i  (src_valid[Refill]),
      .refill_ar_ready_o  (src_ready[Refill]),
      .hdr_r_o            (hdr_r),
      .hdr_r_valid_o      (hdr_r_valid),
      .body_o             (body_r),
      .body_valid_o       (body_r_valid),
      .prefetch_r_o       (prefetch_r),
      .prefetch_r_valid_o (prefetch_r_valid),
      .pt_r_o             (pt_r),
      .pt_r_valid_o       (pt_r_valid),
      .refill_r_o         (refill_r),
      .refill_r_valid_o   (refill_r_valid),
      .commit_aw_i        (commit_aw),
      .commit_aw_valid_i  (commit_aw_valid),
      .commit_aw_ready_o  (commit_aw_ready),
      .commit_w_i         (commit_w),
      .commit_w_valid_i   (commit_w_valid),
      .commit_w_ready_o   (commit_w_ready),
      .pt_aw_i            ('0),
      .pt_aw_valid_i      (1'b0),
      .pt_aw_ready_o      (pt_aw_ready),
      .pt_w_i             ('0),
      .pt_w_valid_i       (1'b0),
      .pt_w_ready_o       (pt_w_ready),
      .commit_b_o         (commit_b),
      .commit_b_valid_o   (commit_b_valid),
      .pt_b_o             (pt_b),
      .pt_b_valid_o       (pt_b_valid),
      .pt_b_ready_i       (1'b1)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // ERRORS AND WATCHDOG
  int failures;
  int cycle;

  task automatic fail(input string message);
    failures++;
    $display("ERROR %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_mst_arb watchdog at cycle %0d", cycle);
  end

  // SOURCES
  // Each source offers requests until it has sent its limit, one single-beat read each.
  int limit[NumSource];
  int sent [NumSource];

  function automatic skf_id_class_e source_class(input int source);
    case (source)
      Hdr: return ID_HDR;
      Body: return ID_BODY;
      Wrp, Refill: return ID_WRP;
      default: return ID_PT;
    endcase
  endfunction

  // Write-side prefetch indices keep bit 3 clear, as {0, kind, buffer} does.
  function automatic logic [MST_ID_W-1:0] source_id(input int source, input int count);
    case (source)
      Refill: return mst_id(ID_WRP, REFILL_READ_INDEX);
      Wrp: return mst_id(ID_WRP, ID_INDEX_W'(count % 8));
      default: return mst_id(source_class(source), ID_INDEX_W'(count));
    endcase
  endfunction

  function automatic int id_source(input logic [MST_ID_W-1:0] id);
    if (id == mst_id(ID_WRP, REFILL_READ_INDEX)) return Refill;
    return int'(id[MST_ID_W-1-:ID_CLASS_W]);
  endfunction

  always_comb begin
    for (int source = 0; source < NumSource; source++) begin
      src_ar[source]       = '0;
      src_ar[source].id    = source_id(source, sent[source]);
      src_ar[source].addr  = (ADDR_W'(source + 1) << 24) + (ADDR_W'(sent[source]) << 5);
      src_ar[source].size  = 3'(BEAT_SHIFT);
      src_ar[source].burst = BURST_INCR;
      src_ar[source].cache = 4'h3;
      src_ar[source].qos   = (source == Pt) ? ClientQos : 4'h0;
      src_valid[source]    = rst_n && (sent[source] < limit[source]);
    end
  end

  always @(posedge clk) begin
    for (int source = 0; source < NumSource; source++) begin
      if (src_valid[source] && src_ready[source]) sent[source] <= sent[source] + 1;
    end
  end

  // COMMIT WRITES
  // Single-beat writes. The W beat of a write is offered once its AW has been granted.
  int   aw_limit;
  int   aw_granted;
  int   w_sent;
  logic w_enable;

  always_comb begin
    commit_aw       = '0;
    commit_aw.id    = mst_id(ID_BODY, ID_INDEX_W'(aw_granted));
    commit_aw.addr  = (ADDR_W'(NumSource + 1) << 24) + (ADDR_W'(aw_granted) << 5);
    commit_aw.size  = 3'(BEAT_SHIFT);
    commit_aw.burst = BURST_INCR;
    commit_aw.cache = 4'h3;
    commit_w        = '0;
    commit_w.strb   = '1;
    commit_w.last   = 1'b1;
    commit_aw_valid = rst_n && (aw_granted < aw_limit);
    commit_w_valid  = rst_n && w_enable && (w_sent < aw_granted);
  end

  always @(posedge clk) begin
    if (commit_aw_valid && commit_aw_ready) aw_granted <= aw_granted + 1;
    if (commit_w_valid && commit_w_ready) w_sent <= w_sent + 1;
  end

  // MASTER AW MONITOR
  // Memory answers every AW with an OKAY B in the next cycle, so write credits never run out.
  int aw_seen;
  int urgent_cycle[$];

  always @(posedge clk) begin
    if (rst_n && mst_req.aw_valid && mst_rsp.aw_ready) begin
      aw_seen++;
      if (mst_req.aw.qos == qos.aw_urgent) urgent_cycle.push_back(cycle);
      else if (mst_req.aw.qos != qos.aw_commit) begin
        fail($sformatf("AW %h AWQOS %0d", mst_req.aw.id, mst_req.aw.qos));
      end
    end
    mst_rsp.b_valid <= rst_n && mst_req.aw_valid && mst_rsp.aw_ready;
    mst_rsp.b.id    <= mst_req.aw.id;
    mst_rsp.b.resp  <= RESP_OKAY;
  end

  // MASTER AR MONITOR
  int issued[NumSource];
  int order[$];

  always @(posedge clk) begin
    if (rst_n && mst_req.ar_valid && mst_rsp.ar_ready) begin
      int source;
      logic [3:0] want_qos;
      source = id_source(mst_req.ar.id);
      order.push_back(source);
      issued[source]++;
      case (source)
        Hdr, Body: want_qos = qos.ar_display;
        Wrp, Refill: want_qos = qos.ar_write;
        default: want_qos = ClientQos;
      endcase
      if (mst_req.ar.qos != want_qos) begin
        fail($sformatf("AR %h ARQOS %0d, expected %0d", mst_req.ar.id, mst_req.ar.qos, want_qos));
      end
      if (mst_req.ar.len != 8'd0 || mst_req.ar.burst != BURST_INCR) begin
        fail($sformatf("AR %h changed on its way", mst_req.ar.id));
      end
    end
  end

  // MEMORY
  // R beats are returned only when a case asks for them, so the outstanding reads are known.
  int returned[NumSource];

  task automatic return_read(input int source);
    returned[source]++;
    @(negedge clk);
    mst_rsp.r_valid = 1'b1;
    mst_rsp.r.id    = source_id(source, 0);
    mst_rsp.r.data  = '0;
    mst_rsp.r.resp  = RESP_OKAY;
    mst_rsp.r.last  = 1'b1;
    @(negedge clk);
    mst_rsp.r_valid = 1'b0;
  endtask

  // R ROUTING MONITOR
  // Every R beat reaches exactly one sink, the one of its source.
  int routed[NumSource];

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(hdr_r_valid) + int'(body_r_valid) + int'(prefetch_r_valid) + int'(pt_r_valid) +
          int'(refill_r_valid) > 1) begin
        fail("R beat routed to several sinks");
      end
      if (hdr_r_valid) routed[Hdr]++;
      if (body_r_valid) routed[Body]++;
      if (prefetch_r_valid) routed[Wrp]++;
      if (pt_r_valid) routed[Pt]++;
      if (refill_r_valid) begin
        routed[Refill]++;
        if (refill_r.id != mst_id(ID_WRP, REFILL_READ_INDEX)) fail("refill sink got another ID");
      end
    end
  end

  task automatic check_routing();
    for (int source = 0; source < NumSource; source++) begin
      if (routed[source] != returned[source]) begin
        fail($sformatf(
             "source %0d: %0d R beats returned, %0d routed to its sink",
             source,
             returned[source],
             routed[source]
             ));
      end
    end
  endtask

  task automatic start_case(input logic [15:0] floor_beats,
                            input logic [15:0] floor_window = 16'h0400);
    rst_n = 1'b0;
    for (int source = 0; source < NumSource; source++) begin
      limit[source] = 0;
      sent[source] = 0;
      issued[source] = 0;
      returned[source] = 0;
      routed[source] = 0;
    end
    order.delete();
    aw_limit   = 0;
    aw_granted = 0;
    w_sent     = 0;
    w_enable   = 1'b0;
    aw_seen    = 0;
    urgent_cycle.delete();
    qos              = '0;
    qos.floor_beats  = floor_beats;
    qos.floor_window = floor_window;
    qos.ar_write     = 4'h4;
    qos.aw_urgent    = 4'hc;
    qos.aw_commit    = 4'h3;
    qos.ar_display   = 4'h8;
    mst_rsp          = '0;
    mst_rsp.ar_ready = 1'b1;
    mst_rsp.aw_ready = 1'b1;
    mst_rsp.w_ready  = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic settle();
    repeat (40) @(posedge clk);
    @(negedge clk);
  endtask

  function automatic int total_issued();
    return issued[Hdr] + issued[Body] + issued[Wrp] + issued[Pt] + issued[Refill];
  endfunction

  function automatic int total_returned();
    return returned[Hdr] + returned[Body] + returned[Wrp] + returned[Pt] + returned[Refill];
  endfunction

  function automatic int total_limit();
    return limit[Hdr] + limit[Body] + limit[Wrp] + limit[Pt] + limit[Refill];
  endfunction

  // CASES
  // With the floor off, header and body reads win over the other two sources.
  task automatic display_priority();
    int seen_other;
    start_case(16'd0);
    for (int source = Hdr; source <= Pt; source++) limit[source] = 4;
    settle();
    if (total_issued() != 16) fail($sformatf("floor off: %0d of 16 ARs issued", total_issued()));
    seen_other = 0;
    foreach (order[index]) begin
      if (order[index] == Wrp || order[index] == Pt) seen_other = 1;
      else if (seen_other != 0) fail("floor off: a display read waited behind another source");
    end
  endtask

  // Under the floor, write-side reads win.
  task automatic write_priority();
    start_case(16'd8);
    for (int source = Hdr; source <= Pt; source++) limit[source] = 4;
    settle();
    if (total_issued() != 16) fail($sformatf("floor on: %0d of 16 ARs issued", total_issued()));
    for (int index = 0; index < 4 && index < order.size(); index++) begin
      if (order[index] != Wrp) begin
        fail($sformatf("floor on: AR %0d is from source %0d", index, order[index]));
      end
    end
  endtask

  // With AW held at memory and no W beat sent, the windows close below the floor while a commit AW
  // waits. Once the writes flow, the first beat of each window meets the floor, so each window lets
  // exactly one urgent AW through and the urgent AWs are a window apart.
  task automatic floor_window();
    int gap;
    start_case(16'd1, 16'(FloorWindow));
    mst_rsp.aw_ready = 1'b0;
    aw_limit = CommitWrites;
    repeat (3 * FloorWindow) @(posedge clk);
    @(negedge clk);
    if (aw_granted != 2) fail($sformatf("%0d commit AWs granted with AW held", aw_granted));

    mst_rsp.aw_ready = 1'b1;
    w_enable = 1'b1;
    for (int step = 0; step < 4 * CommitWrites && w_sent < CommitWrites; step++) @(posedge clk);
    settle();
    if (aw_seen != CommitWrites || w_sent != CommitWrites) begin
      fail($sformatf("floor window: %0d AWs and %0d W beats sent", aw_seen, w_sent));
    end
    if (urgent_cycle.size() < 4) fail($sformatf("%0d urgent AWs", urgent_cycle.size()));

    // The held AWs and those granted before the first beat are urgent, then one a window.
    for (int index = 1; index < urgent_cycle.size(); index++) begin
      gap = urgent_cycle[index] - urgent_cycle[index-1];
      if (gap != 1 && gap != FloorWindow) begin
        fail($sformatf("floor window: urgent AWs %0d cycles apart", gap));
      end
    end
  endtask

  // Each class keeps its own pool, and the shared credits go to whoever asks first.
  task automatic credit_pools();
    start_case(16'd0);
    limit[Hdr] = RdCredits;
    settle();
    if (issued[Hdr] != PoolRead + PoolShared) begin
      fail($sformatf(
           "%0d header reads outstanding, expected %0d", issued[Hdr], PoolRead + PoolShared));
    end

    limit[Body] = 2;
    settle();
    if (issued[Body] != 0) fail("body read issued with the read pool and shared credits in use");

    limit[Wrp] = PoolWrite + 2;
    limit[Pt]  = PoolPt + 2;
    settle();
    if (issued[Wrp] != PoolWrite) begin
      fail($sformatf("%0d write-side reads outstanding, expected %0d", issued[Wrp], PoolWrite));
    end
    if (issued[Pt] != PoolPt) begin
      fail($sformatf("%0d pass-through reads outstanding, expected %0d", issued[Pt], PoolPt));
    end
    // the refill credit stays reserved
    if (total_issued() != RdCredits - PoolRefill) begin
      fail($sformatf("%0d reads outstanding", total_issued()));
    end

    // a returned read frees a credit of its own class
    return_read(Wrp);
    settle();
    if (issued[Wrp] != PoolWrite + 1) fail("write-side credit not returned");
    if (issued[Hdr] + issued[Body] != PoolRead + PoolShared) fail("read path took a write credit");
    return_read(Pt);
    settle();
    if (issued[Pt] != PoolPt + 1) fail("pass-through credit not returned");
    return_read(Hdr);
    settle();
    if (issued[Hdr] + issued[Body] != PoolRead + PoolShared + 1) fail("read credit not returned");

    // return everything and end idle
    while (total_issued() < total_limit() || total_returned() < total_issued()) begin
      for (int source = 0; source < NumSource; source++) begin
        if (returned[source] < issued[source]) return_read(source);
      end
      repeat (4) @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (!idle) fail("not idle with every read returned");
    check_routing();
  endtask

  // Return every read, then the arbiter must be idle with each beat at its own sink.
  task automatic drain();
    while (total_issued() < total_limit() || total_returned() < total_issued()) begin
      for (int source = 0; source < NumSource; source++) begin
        if (returned[source] < issued[source]) return_read(source);
      end
      repeat (4) @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (!idle) fail("not idle with every read returned");
    check_routing();
  endtask

  // Ring refills keep their own credit when every other read credit is taken, go ahead of display
  // reads, and their data goes to the refill sink only.
  task automatic refill_source();
    start_case(16'd0);
    limit[Hdr] = 4;
    limit[Body] = 4;
    limit[Refill] = 1;
    settle();
    if (order.size() == 0 || order[0] != Refill) fail("refill did not go first");
    if (issued[Refill] != 1) fail($sformatf("%0d refills issued", issued[Refill]));
    drain();

    // take every other credit, then ask for more refills than are reserved
    start_case(16'd0);
    limit[Hdr] = RdCredits;
    limit[Wrp] = PoolWrite;
    limit[Pt]  = PoolPt;
    settle();
    if (total_issued() != RdCredits - PoolRefill) begin
      fail($sformatf("%0d reads outstanding before refills", total_issued()));
    end
    limit[Refill] = PoolRefill + 1;
    settle();
    if (issued[Refill] != PoolRefill) begin
      fail($sformatf("%0d refills outstanding, expected %0d", issued[Refill], PoolRefill));
    end

    // a returned refill frees its own credit only
    return_read(Refill);
    settle();
    if (issued[Refill] != PoolRefill + 1) fail("refill credit not returned");
    if (total_issued() - total_returned() != RdCredits)
      fail("refill credit taken by another source");
    return_read(Wrp);
    settle();
    if (issued[Refill] != PoolRefill + 1) fail("write-side credit went to a refill");

    drain();
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    rst_n = 1'b0;
    mst_rsp = '0;
    qos = '0;
    display_priority();
    write_priority();
    floor_window();
    credit_pools();
    refill_source();
    if (failures != 0) $fatal(1, "FAIL tb_mst_arb %0d errors", failures);
    $display("PASS tb_mst_arb (%0d cycles)", cycle);
    $finish;
  end

endmodule
