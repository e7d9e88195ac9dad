// Unit testbench of skf_mst_arb: AR priority, AWQOS under the write floor, credits, ring refills, texture reads.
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
  localparam int TexCredits = cfg_field(Cfg, CfgTexRdCredits);
  localparam int NumSource = 8;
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
  localparam int TexHdr = 5;
  localparam int TexBody = 6;
  localparam int TexPt = 7;
  localparam int Display = 5;  // sources of the first release, Hdr to Refill
  localparam int NumTex = 3;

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
  skf_axi_mst_r_t tex_hdr_r;
  logic tex_hdr_r_valid;
  skf_body_beat_t tex_body_r;
  logic tex_body_r_valid;
  skf_axi_mst_r_t tex_pt_r;
  logic tex_pt_r_valid;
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
      .tex_hdr_ar_i       (src_ar[TexHdr]),
      .tex_hdr_ar_valid_i (src_valid[TexHdr]),
      .tex_hdr_ar_ready_o (src_ready[TexHdr]),
      .tex_body_ar_i      (src_ar[TexBody]),
      .tex_body_ar_valid_i(src_valid[TexBody]),
      .tex_body_ar_ready_o(src_ready[TexBody]),
      .tex_pt_ar_i        (src_ar[TexPt]),
      .tex_pt_ar_valid_i  (src_valid[TexPt]),
      .tex_pt_ar_ready_o  (src_ready[TexPt]),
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
      .tex_hdr_r_o        (tex_hdr_r),
      .tex_hdr_r_valid_o  (tex_hdr_r_valid),
      .tex_body_o         (tex_body_r),
      .tex_body_valid_o   (tex_body_r_valid),
      .tex_pt_r_o         (tex_pt_r),
      .tex_pt_r_valid_o   (tex_pt_r_valid),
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

  // The read ID map: display MSHRs 0 to 7 and texture MSHRs 8 to 15 in the header class, one body
  // stream and one pass-through ID per path. Write-side prefetch indices keep bit 3 clear, as
  // {0, kind, buffer} does.
  function automatic logic [MST_ID_W-1:0] source_id(input int source, input int count);
    case (source)
      Hdr: return mst_id(ID_HDR, ID_INDEX_W'(count % 8));
      Body: return mst_id(ID_BODY, 4'd0);
      Wrp: return mst_id(ID_WRP, ID_INDEX_W'(count % 8));
      Pt: return mst_id(ID_PT, 4'd0);
      Refill: return mst_id(ID_WRP, 4'd8);
      TexHdr: return mst_id(ID_HDR, ID_INDEX_W'(8 + count % 8));
      TexBody: return mst_id(ID_BODY, 4'd1);
      default: return mst_id(ID_PT, 4'd1);
    endcase
  endfunction

  function automatic int id_source(input logic [MST_ID_W-1:0] id);
    for (int source = 0; source < NumSource; source++) begin
      if (source_id(source, int'(id[2:0])) == id) return source;
    end
    return -1;
  endfunction

  function automatic logic texture_source(input int source);
    return source >= TexHdr;
  endfunction

  always_comb begin
    for (int source = 0; source < NumSource; source++) begin
      src_ar[source]       = '0;
      src_ar[source].id    = source_id(source, sent[source]);
      src_ar[source].addr  = (ADDR_W'(source + 1) << 24) + (ADDR_W'(sent[source]) << 5);
      src_ar[source].size  = 3'(BEAT_SHIFT);
      src_ar[source].burst = BURST_INCR;
      src_ar[source].cache = 4'h3;
      src_ar[source].qos   = (source == Pt || source == TexPt) ? ClientQos : 4'h0;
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
  // Each accepted AR is also queued for the memory model when it answers by itself.
  int issued[NumSource];
  int order[$];
  int ar_queue[$];

  always @(posedge clk) begin
    if (rst_n && mst_req.ar_valid && mst_rsp.ar_ready) begin
      int source;
      logic [3:0] want_qos;
      source = id_source(mst_req.ar.id);
      if (source < 0) begin
        fail($sformatf("AR with ID %h from no source", mst_req.ar.id));
        source = Pt;
      end
      order.push_back(source);
      ar_queue.push_back(source);
      issued[source]++;
      case (source)
        Hdr, Body: want_qos = qos.ar_display;
        Wrp, Refill: want_qos = qos.ar_write;
        TexHdr, TexBody: want_qos = qos.ar_texture;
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
  // R beats are returned only when a case asks for them, so the outstanding reads are known, or,
  // with auto_return set, one a cycle in AR order.
  int returned[NumSource];
  logic auto_return;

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

  always @(negedge clk) begin
    if (auto_return) begin
      mst_rsp.r_valid = 1'b0;
      if (ar_queue.size() != 0) begin
        int source;
        source = ar_queue.pop_front();
        returned[source]++;
        mst_rsp.r_valid = 1'b1;
        mst_rsp.r.id    = source_id(source, 0);
        mst_rsp.r.data  = '0;
        mst_rsp.r.resp  = RESP_OKAY;
        mst_rsp.r.last  = 1'b1;
      end
    end
  end

  // AR ACCEPTANCE PATTERN
  // With ar_every above 1, memory takes one AR in that many cycles.
  int ar_every;

  always @(negedge clk) begin
    if (ar_every > 1) mst_rsp.ar_ready = (cycle % ar_every) == 0;
  end

  // TEXTURE AGE MONITOR
  // Follows every texture AR from the cycle it is presented to its grant, and checks each grant
  // against the QoS rules of the interface specification. The cases keep texture and display
  // credits free, so a cycle counts whenever the AR is presented and not granted.
  logic age_watch;
  logic [7:0] age_limit;
  int age_every;
  int tex_outstanding;
  int display_outstanding;
  int age_waited[NumSource];
  int age_display[NumSource];
  int age_texture[NumSource];
  int age_grants[NumSource];
  int age_passed[NumSource][NumSource];  // grants of another source since this AR aged
  logic [NumSource-1:0] age_peers[NumSource];  // sources seen aged since this AR aged
  int aged_at_once;
  logic class_open;  // an aged texture AR has waited since the last texture grant
  int class_display;
  int last_display;  // display source of the last display grant, or -1
  int order_checked;
  int order_passed;  // grants to a source that aged after another aged AR still waiting

  always @(posedge clk) begin
    int granted;
    int delivered;
    int display_granted;
    int display_delivered;
    granted = 0;
    for (int source = TexHdr; source <= TexPt; source++) begin
      granted += int'(src_valid[source] && src_ready[source]);
    end
    delivered = int'(tex_hdr_r_valid) + int'(tex_body_r_valid) + int'(tex_pt_r_valid);
    tex_outstanding <= rst_n ? tex_outstanding + granted - delivered : 0;
    display_granted = int'(src_valid[Hdr] && src_ready[Hdr]) +
        int'(src_valid[Body] && src_ready[Body]);
    display_delivered = int'(hdr_r_valid) + int'(body_r_valid);
    display_outstanding <= rst_n ? display_outstanding + display_granted - display_delivered : 0;

    if (rst_n && age_watch) begin
      logic [NumSource-1:0] aged;
      logic [NumSource-1:0] tex_grant;
      int first;
      aged = '0;
      tex_grant = '0;
      if (!src_valid[Hdr] || !src_valid[Body]) fail("texture age: display reads not presented");

      // header fetches and body reads take turns, texture grants between them or not
      for (int source = Hdr; source <= Body; source++) begin
        if (src_valid[source] && src_ready[source]) begin
          if (source == last_display) begin
            fail($sformatf("display source %0d granted twice in a row while the other waited", source));
          end
          last_display = source;
        end
      end
      if (display_outstanding >= PoolRead) fail("texture age: display credits may be taken");
      for (int source = TexHdr; source <= TexPt; source++) begin
        aged[source] = src_valid[source] && age_waited[source] >= int'(age_limit);
        tex_grant[source] = src_valid[source] && src_ready[source];
        if (src_valid[source] && tex_outstanding >= TexCredits) begin
          fail("texture age: no texture credit free");
        end
      end
      if ($countones(aged) > aged_at_once) aged_at_once = $countones(aged);

      // one display grant at most between an aged AR and the next texture grant
      if (!class_open && aged != '0) begin
        class_open = 1'b1;
        class_display = 0;
      end
      if (class_open && display_granted != 0) begin
        class_display++;
        if (class_display == 2) fail("a second display grant while an aged texture AR waits");
      end
      if (class_open && tex_grant != '0) class_open = 1'b0;

      // a texture grant beside display reads goes to an aged source
      if (tex_grant != '0) begin
        first = -1;
        for (int source = TexPt; source >= TexHdr; source--) begin
          if (aged[source]) first = source;
        end
        order_checked++;
        for (int source = TexHdr; source <= TexPt; source++) begin
          if (aged[source] && !tex_grant[source] && first >= 0 &&
              age_waited[source] > age_waited[first]) begin
            order_passed++;
            break;
          end
        end
        if ((tex_grant & aged) == '0) begin
          fail($sformatf("texture grant %b, aged sources %b", tex_grant, aged));
        end
      end

      for (int source = TexHdr; source <= TexPt; source++) begin
        if (tex_grant[source]) begin
          check_age_grant(source);
          age_grants[source]++;
          age_waited[source]  = 0;
          age_display[source] = 0;
          age_texture[source] = 0;
          age_peers[source]   = '0;
          for (int other = 0; other < NumSource; other++) age_passed[source][other] = 0;
        end else if (src_valid[source]) begin
          if (aged[source]) begin
            age_peers[source] |= aged;
            age_display[source] += display_granted;
            for (int other = TexHdr; other <= TexPt; other++) begin
              if (tex_grant[other]) begin
                age_texture[source]++;
                age_passed[source][other]++;
              end
            end
          end
          age_waited[source]++;
        end
      end
    end
  end

  // Aged sources take turns, so no other source is granted twice while this AR waits aged, and
  // the bound in grants follows from the sources seen aged in that time.
  task automatic check_age_grant(input int source);
    int peers;
    if (age_waited[source] < int'(age_limit)) begin
      fail($sformatf(
           "texture source %0d granted over display reads after %0d cycles",
           source,
           age_waited[source]
           ));
    end
    peers = $countones(age_peers[source] | (NumSource'(1) << source));
    for (int other = TexHdr; other <= TexPt; other++) begin
      if (age_passed[source][other] > 1) begin
        fail($sformatf(
             "texture source %0d granted %0d times while source %0d waited aged",
             other,
             age_passed[source][other],
             source
             ));
      end
    end
    if (age_texture[source] > peers - 1 || age_display[source] > peers) begin
      fail($sformatf(
           "texture source %0d, %0d sources aged: %0d display and %0d texture grants after its age",
           source,
           peers,
           age_display[source],
           age_texture[source]
           ));
    end
    if (age_waited[source] > int'(age_limit) + 2 * NumTex * age_every + 2) begin
      fail($sformatf("texture source %0d granted after %0d cycles", source, age_waited[source]));
    end
  endtask

  // R ROUTING MONITOR
  // Every R beat reaches exactly one sink, the one of its source.
  int routed[NumSource];

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(hdr_r_valid) + int'(body_r_valid) + int'(prefetch_r_valid) + int'(pt_r_valid) +
          int'(refill_r_valid) + int'(tex_hdr_r_valid) + int'(tex_body_r_valid) +
          int'(tex_pt_r_valid) > 1) begin
        fail("R beat routed to several sinks");
      end
      if (tex_hdr_r_valid) routed[TexHdr]++;
      if (tex_body_r_valid) routed[TexBody]++;
      if (tex_pt_r_valid) routed[TexPt]++;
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
                            input logic [15:0] floor_window = 16'h0400,
                            input logic [7:0] tex_ar_age = 8'hff);
    rst_n = 1'b0;
    for (int source = 0; source < NumSource; source++) begin
      limit[source] = 0;
      sent[source] = 0;
      issued[source] = 0;
      returned[source] = 0;
      routed[source] = 0;
    end
    order.delete();
    ar_queue.delete();
    auto_return = 1'b0;
    ar_every    = 1;
    aw_limit    = 0;
    aw_granted  = 0;
    w_sent      = 0;
    w_enable    = 1'b0;
    aw_seen     = 0;
    urgent_cycle.delete();
    qos              = '0;
    qos.floor_beats  = floor_beats;
    qos.floor_window = floor_window;
    qos.ar_write     = 4'h4;
    qos.aw_urgent    = 4'hc;
    qos.aw_commit    = 4'h3;
    qos.ar_display   = 4'h8;
    qos.ar_texture   = 4'h6;
    qos.tex_ar_age   = tex_ar_age;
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
    int total = 0;
    foreach (issued[source]) total += issued[source];
    return total;
  endfunction

  function automatic int total_returned();
    int total = 0;
    foreach (returned[source]) total += returned[source];
    return total;
  endfunction

  function automatic int total_limit();
    int total = 0;
    foreach (limit[source]) total += limit[source];
    return total;
  endfunction

  function automatic int texture_issued();
    return issued[TexHdr] + issued[TexBody] + issued[TexPt];
  endfunction

  function automatic int texture_waiting();
    int waiting = 0;
    for (int source = TexHdr; source <= TexPt; source++) begin
      waiting += int'(sent[source] < limit[source]);
    end
    return waiting;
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

    drain();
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

  // Texture reads rank below every source of the first release while they are young, and carry
  // the texture ARQOS (pass-through keeps the client's).
  task automatic texture_priority();
    int seen_texture;
    start_case(16'd0);
    for (int source = 0; source < NumSource; source++) limit[source] = (source == Refill) ? 0 : 4;
    settle();
    if (total_issued() != 28)
      fail($sformatf("texture ranks: %0d of 28 ARs issued", total_issued()));
    seen_texture = 0;
    foreach (order[index]) begin
      if (texture_source(order[index])) seen_texture = 1;
      else if (seen_texture != 0) fail("a first-release read waited behind a young texture read");
    end
    drain();
  endtask

  // The texture path holds at most its own 16 reads, and takes none of the first 32.
  task automatic texture_credits();
    start_case(16'd0);
    limit[TexHdr]  = TexCredits;
    limit[TexBody] = 4;
    limit[TexPt]   = 4;
    settle();
    if (texture_issued() != TexCredits) begin
      fail($sformatf("%0d texture reads outstanding, expected %0d", texture_issued(), TexCredits));
    end
    limit[Hdr]    = RdCredits;
    limit[Wrp]    = PoolWrite;
    limit[Pt]     = PoolPt;
    limit[Refill] = PoolRefill;
    settle();
    if (total_issued() != RdCredits + TexCredits) begin
      fail($sformatf("%0d reads outstanding, expected %0d", total_issued(), RdCredits + TexCredits
           ));
    end

    // a returned texture read frees a texture credit only
    return_read(TexBody);
    settle();
    if (texture_issued() != TexCredits + 1) fail("texture credit not returned");
    if (total_issued() - total_returned() != RdCredits + TexCredits) fail("credit count off");
    return_read(Hdr);
    settle();
    if (texture_issued() != TexCredits + 1) fail("texture read took a display credit");
    drain();
  endtask

  // A source that offers a read keeps it until it is granted.
  task automatic stop_sources();
    @(negedge clk);
    for (int source = 0; source < NumSource; source++) begin
      limit[source] = sent[source] + int'(src_valid[source]);
    end
  endtask

  // Stop the sources, let memory return what is owed, then the arbiter must be idle.
  task automatic wind_down();
    stop_sources();
    repeat (200) @(posedge clk);
    if (total_returned() != total_issued()) fail("reads left outstanding");
    if (!idle) fail("not idle with every read returned");
    check_routing();
  endtask

  // Memory takes one AR in four cycles and display reads wait in every cycle. A texture read
  // must still be granted within TEX_AR_AGE cycles and a few grants, and with the age at its
  // maximum it waits behind the display reads instead.
  task automatic texture_age(input logic [7:0] age);
    int start_cycle;
    int waited;
    int worst;
    int grants;
    start_case(16'd0, 16'h0400, age);
    auto_return = 1'b1;
    ar_every = 4;
    limit[Hdr] = 100000;
    limit[Body] = 100000;
    repeat (20) @(posedge clk);
    worst  = 0;
    grants = 0;
    for (int read = 0; read < 12; read++) begin
      @(negedge clk);
      start_cycle   = cycle;
      limit[TexHdr] = limit[TexHdr] + 1;
      while (sent[TexHdr] < limit[TexHdr] && cycle - start_cycle < 4 * 255) @(negedge clk);
      waited = cycle - start_cycle;
      if (sent[TexHdr] == limit[TexHdr]) grants++;
      if (waited > worst) worst = waited;
    end
    $display("texture AR age %0d: %0d of 12 granted, longest wait %0d cycles", age, grants, worst);
    if (age != 8'hff && (grants != 12 || worst > int'(age) + 2 * ar_every + 2)) begin
      fail($sformatf("texture AR aged %0d waited %0d cycles", age, worst));
    end
    if (age == 8'hff && worst < 255) fail("a young texture AR won over waiting display reads");
    wind_down();
  endtask

  // An aged texture read and the display reads share a rank and take turns, so display reads
  // keep flowing while texture ARs wait in every cycle too. With an age of 0 every grant
  // alternates.
  task automatic texture_shares(input logic [7:0] age);
    int display_before;
    int texture_before;
    int first;
    int repeats;
    start_case(16'd0, 16'h0400, age);
    auto_return = 1'b1;
    ar_every = 4;
    limit[Hdr]    = 100000;
    limit[Body]   = 100000;
    limit[TexHdr] = 100000;
    repeat (400) @(posedge clk);
    display_before = issued[Hdr] + issued[Body];
    texture_before = issued[TexHdr];
    first = order.size();
    repeat (400) @(posedge clk);
    $display("shared rank, age %0d: %0d display and %0d texture ARs", age,
             issued[Hdr] + issued[Body] - display_before, issued[TexHdr] - texture_before);
    if (issued[Hdr] + issued[Body] - display_before < 20) fail("display reads starved");
    if (issued[TexHdr] - texture_before < 20) fail("texture reads starved");
    // at most one display read between two texture reads, and with age 0 exactly one
    repeats = 0;
    for (int index = first + 1; index < order.size(); index++) begin
      if (!texture_source(order[index]) && !texture_source(order[index-1])) repeats++;
    end
    if (age == 8'd0 && repeats != 0)
      fail($sformatf("%0d display reads in a row at age 0", repeats));
    wind_down();
  endtask

  // Display reads wait in every cycle while each texture source offers its ARs back to back, so the
  // wait count of a source must restart at every grant of that source. Every texture AR then
  // waits its age behind the display reads before it ranks with them. At TEX_AR_AGE 16 with one AR
  // in one or four cycles, a source's next AR ages only after the other two sources have had their
  // turns, so all three keep being granted.
  task automatic texture_restart(input int every);
    start_aged(8'd16, every);
    for (int source = TexHdr; source <= TexPt; source++) limit[source] = 100000;
    for (int step = 0; step < 100 * every + 400; step++) begin
      @(negedge clk);
      if (age_grants[TexHdr] >= 10 && age_grants[TexBody] >= 10 && age_grants[TexPt] >= 10) break;
    end
    age_watch = 1'b0;
    $display("texture restart, one AR in %0d cycles: %0d, %0d and %0d texture grants", every,
             age_grants[TexHdr], age_grants[TexBody], age_grants[TexPt]);
    for (int source = TexHdr; source <= TexPt; source++) begin
      if (age_grants[source] < 10) begin
        fail($sformatf("texture source %0d granted %0d times", source, age_grants[source]));
      end
    end
    wind_down();
  endtask

  task automatic watch_ages();
    for (int source = TexHdr; source <= TexPt; source++) begin
      age_waited[source]  = 0;
      age_display[source] = 0;
      age_texture[source] = 0;
      age_grants[source]  = 0;
      age_peers[source]   = '0;
      for (int other = 0; other < NumSource; other++) age_passed[source][other] = 0;
    end
    aged_at_once  = 0;
    class_open    = 1'b0;
    class_display = 0;
    order_checked = 0;
    last_display  = -1;
    order_passed  = 0;
    age_watch     = 1'b1;
  endtask

  // Display reads wait in every cycle, memory returns every read, and the age monitor is on.
  task automatic start_aged(input logic [7:0] age, input int every);
    start_case(16'd0, 16'h0400, age);
    auto_return = 1'b1;
    ar_every    = every;
    age_limit   = age;
    age_every   = every;
    limit[Hdr]  = 100000;
    limit[Body] = 100000;
    repeat (20) @(posedge clk);
    @(negedge clk);
    watch_ages();
  endtask

  // Rounds of one AR from each of several texture sources while display reads wait in every cycle.
  // A source offers its AR the given number of cycles into the round, and the round ends when all
  // of them are granted. The age monitor checks every grant against the specification's rules.
  task automatic texture_rounds(input string name, input int every, input int offsets[$][NumTex],
                                input int sources);
    int rounds;
    start_aged(8'd16, every);

    rounds = 0;
    foreach (offsets[round]) begin
      int last;
      last = 0;
      for (int index = 0; index < sources; index++) begin
        if (offsets[round][index] > last) last = offsets[round][index];
      end
      for (int step = 0; step < 400; step++) begin
        for (int index = 0; index < sources; index++) begin
          if (offsets[round][index] == step) limit[TexHdr+index] = sent[TexHdr+index] + 1;
        end
        @(negedge clk);
        if (step >= last && texture_waiting() == 0) break;
      end
      if (texture_waiting() == 0) rounds++;
      repeat (8) @(negedge clk);
    end
    age_watch = 1'b0;

    $display("%s, one AR in %0d cycles: %0d of %0d rounds, %0d aged at once, %0d passed", name,
             every, rounds, offsets.size(), aged_at_once, order_passed);
    if (rounds != offsets.size()) begin
      fail($sformatf("%0d of %0d rounds of texture ARs granted", rounds, offsets.size()));
    end
    if (order_checked != sources * offsets.size()) begin
      fail($sformatf(
           "%0d texture grants checked, expected %0d", order_checked, sources * offsets.size()));
    end
    wind_down();
  endtask

  // Several texture sources offer one AR each in the same cycle, so they all reach the age
  // together and every one of them must be seen aged at once.
  task automatic texture_aged_together(input int sources, input int every);
    int offsets[$][NumTex];
    for (int round = 0; round < 8; round++) offsets.push_back('{0, 0, 0});
    texture_rounds($sformatf("%0d texture sources aged together", sources), every, offsets,
                   sources);
    if (aged_at_once < sources) begin
      fail($sformatf("at most %0d texture ARs aged at once, expected %0d", aged_at_once, sources));
    end
  endtask

  // The three texture sources offer their ARs a few cycles apart, in changing order, so an AR ages
  // while others wait for their turn and a source ahead in the order can reach the age after one
  // behind it.
  task automatic texture_aged_apart(input int every);
    int offsets[$][NumTex];
    offsets.push_back('{4, 2, 0});
    offsets.push_back('{0, 2, 4});
    offsets.push_back('{2, 0, 4});
    offsets.push_back('{6, 3, 0});
    offsets.push_back('{0, 5, 1});
    offsets.push_back('{1, 0, 6});
    offsets.push_back('{3, 6, 0});
    offsets.push_back('{8, 4, 0});
    offsets.push_back('{0, 1, 2});
    offsets.push_back('{5, 0, 9});
    texture_rounds("texture sources aged apart", every, offsets, NumTex);
  endtask

  // The three texture sources offer ARs back to back at a small age or with slow AR acceptance, and
  // every one of them must be served.
  task automatic texture_held_back(input logic [7:0] age, input int every);
    start_aged(age, every);
    for (int source = TexHdr; source <= TexPt; source++) limit[source] = 100000;
    repeat (2000) @(negedge clk);
    age_watch = 1'b0;
    $display("texture ARs back to back, age %0d, one AR in %0d cycles: %0d, %0d and %0d grants",
             age, every, age_grants[TexHdr], age_grants[TexBody], age_grants[TexPt]);
    for (int source = TexHdr; source <= TexPt; source++) begin
      if (age_grants[source] == 0) fail($sformatf("texture source %0d never granted", source));
    end
    wind_down();
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    rst_n = 1'b0;
    mst_rsp = '0;
    qos = '0;
    age_watch = 1'b0;
    // The three-source case runs alone, as a test of its own in the list.
    if ($test$plusargs("aged_three")) begin
      texture_aged_together(3, 4);
      texture_aged_together(3, 1);
      if (failures != 0) $fatal(1, "FAIL tb_mst_arb %0d errors", failures);
      $display("PASS tb_mst_arb (%0d cycles)", cycle);
      $finish;
    end
    display_priority();
    write_priority();
    floor_window();
    credit_pools();
    refill_source();
    texture_priority();
    texture_credits();
    texture_age(8'd16);
    texture_age(8'd0);
    texture_age(8'hff);
    texture_shares(8'd8);
    texture_shares(8'd0);
    texture_restart(1);
    texture_restart(4);
    texture_aged_together(2, 4);
    texture_aged_together(2, 1);
    texture_aged_apart(4);
    texture_aged_apart(1);
    texture_held_back(8'd16, 5);
    texture_held_back(8'd4, 4);
    texture_held_back(8'd1, 1);
    texture_held_back(8'd0, 1);
    if (failures != 0) $fatal(1, "FAIL tb_mst_arb %0d errors", failures);
    $display("PASS tb_mst_arb (%0d cycles)", cycle);
    $finish;
  end

endmodule
