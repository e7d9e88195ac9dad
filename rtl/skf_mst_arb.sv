// Master port arbitration: AR, AW and W with credits, ID routing of R and B, QoS and write floor.
module skf_mst_arb #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  skf_pkg::skf_qos_t         qos_i,
    output logic                      rd_err_o,
    output logic                      idle_o,
    // master port
    output skf_pkg::skf_axi_mst_req_t mst_req_o,
    input  skf_pkg::skf_axi_mst_rsp_t mst_rsp_i,
    // read sources
    input  skf_pkg::skf_axi_mst_ax_t  hdr_ar_i,
    input  logic                      hdr_ar_valid_i,
    output logic                      hdr_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  body_ar_i,
    input  logic                      body_ar_valid_i,
    output logic                      body_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  prefetch_ar_i,
    input  logic                      prefetch_ar_valid_i,
    output logic                      prefetch_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  pt_ar_i,
    input  logic                      pt_ar_valid_i,
    output logic                      pt_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  refill_ar_i,
    input  logic                      refill_ar_valid_i,
    output logic                      refill_ar_ready_o,
    // texture path read sources
    input  skf_pkg::skf_axi_mst_ax_t  tex_hdr_ar_i,
    input  logic                      tex_hdr_ar_valid_i,
    output logic                      tex_hdr_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  tex_body_ar_i,
    input  logic                      tex_body_ar_valid_i,
    output logic                      tex_body_ar_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  tex_pt_ar_i,
    input  logic                      tex_pt_ar_valid_i,
    output logic                      tex_pt_ar_ready_o,
    // read data sinks (never back-pressured)
    output skf_pkg::skf_axi_mst_r_t   hdr_r_o,
    output logic                      hdr_r_valid_o,
    output skf_pkg::skf_body_beat_t   body_o,
    output logic                      body_valid_o,
    output skf_pkg::skf_axi_mst_r_t   prefetch_r_o,
    output logic                      prefetch_r_valid_o,
    output skf_pkg::skf_axi_mst_r_t   pt_r_o,
    output logic                      pt_r_valid_o,
    output skf_pkg::skf_axi_mst_r_t   refill_r_o,
    output logic                      refill_r_valid_o,
    output skf_pkg::skf_axi_mst_r_t   tex_hdr_r_o,
    output logic                      tex_hdr_r_valid_o,
    output skf_pkg::skf_body_beat_t   tex_body_o,
    output logic                      tex_body_valid_o,
    output skf_pkg::skf_axi_mst_r_t   tex_pt_r_o,
    output logic                      tex_pt_r_valid_o,
    // write sources
    input  skf_pkg::skf_axi_mst_ax_t  commit_aw_i,
    input  logic                      commit_aw_valid_i,
    output logic                      commit_aw_ready_o,
    input  skf_pkg::skf_axi_w_t       commit_w_i,
    input  logic                      commit_w_valid_i,
    output logic                      commit_w_ready_o,
    input  skf_pkg::skf_axi_mst_ax_t  pt_aw_i,
    input  logic                      pt_aw_valid_i,
    output logic                      pt_aw_ready_o,
    input  skf_pkg::skf_axi_w_t       pt_w_i,
    input  logic                      pt_w_valid_i,
    output logic                      pt_w_ready_o,
    // write responses
    output skf_pkg::skf_axi_mst_b_t   commit_b_o,
    output logic                      commit_b_valid_o,
    output skf_pkg::skf_axi_mst_b_t   pt_b_o,
    output logic                      pt_b_valid_o,
    input  logic                      pt_b_ready_i
);

  import skf_pkg::*;

  localparam int unsigned RdCredits = cfg_field(Cfg, CfgRdCredits);
  localparam int unsigned WrCredits = cfg_field(Cfg, CfgWrCredits);
  localparam int unsigned PoolRead = cfg_field(Cfg, CfgRdPoolRead);
  localparam int unsigned PoolWrite = cfg_field(Cfg, CfgRdPoolWrite);
  localparam int unsigned PoolPt = cfg_field(Cfg, CfgRdPoolPt);
  localparam int unsigned PoolRefill = cfg_field(Cfg, CfgRdPoolRefill);
  localparam int unsigned PoolShared = RdCredits - PoolRead - PoolWrite - PoolPt - PoolRefill;
  localparam int unsigned CreditW = $clog2(RdCredits + 1);
  localparam int unsigned TexCredits = cfg_field(Cfg, CfgTexRdCredits);
  localparam int unsigned TexCreditW = $clog2(TexCredits + 1);
  localparam int unsigned AgeW = 8;
  localparam int unsigned WrCreditW = $clog2(WrCredits + 1);

  // AR sources, in grant vector order
  typedef enum int unsigned {
    SourceHdr,
    SourceBody,
    SourcePrefetch,
    SourcePt,
    SourceRefill,
    SourceTexHdr,
    SourceTexBody,
    SourceTexPt,
    SourceCount
  } ar_source_e;

  localparam int unsigned NumTex = 3;  // texture sources, from SourceTexHdr up
  localparam logic [SourceCount-1:0] GroupDisplay = SourceCount'(3);
  localparam logic [SourceCount-1:0] GroupTexture = SourceCount'(7) << SourceTexHdr;

  // read credit classes
  typedef enum logic [1:0] {
    PoolClassRead   = 2'd0,
    PoolClassWrite  = 2'd1,
    PoolClassPt     = 2'd2,
    PoolClassRefill = 2'd3
  } pool_class_e;

  // WRITE FLOOR WINDOW
  logic [15:0] window_cycles_q;
  logic [15:0] window_beats_q;
  logic window_last;
  logic under_floor;
  logic commit_w_fire;

  // A window holds cycles 0 to floor_window - 1, and a window of 0 acts as 1.
  assign window_last = ({1'b0, window_cycles_q} + 17'd1 >= {1'b0, qos_i.floor_window});
  assign under_floor = (window_beats_q < qos_i.floor_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cycles_q <= '0;
      window_beats_q  <= '0;
    end else if (window_last) begin
      window_cycles_q <= '0;
      window_beats_q  <= '0;
    end else begin
      window_cycles_q <= window_cycles_q + 1'b1;
      if (commit_w_fire && (window_beats_q != '1)) window_beats_q <= window_beats_q + 1'b1;
    end
  end

  // READ CREDITS
  logic [CreditW-1:0] out_read_q;
  logic [CreditW-1:0] out_write_q;
  logic [CreditW-1:0] out_pt_q;
  logic [CreditW-1:0] out_refill_q;
  logic [CreditW-1:0] shared_used_q;  // credits taken beyond the class pools
  logic shared_free_q;  // shared_used_q below PoolShared
  logic [SourceCount-1:0] credit_ok;

  assign credit_ok[SourceHdr] = (out_read_q < CreditW'(PoolRead)) || shared_free_q;
  assign credit_ok[SourceBody] = credit_ok[SourceHdr];
  assign credit_ok[SourcePrefetch] = (out_write_q < CreditW'(PoolWrite)) || shared_free_q;
  assign credit_ok[SourcePt] = (out_pt_q < CreditW'(PoolPt)) || shared_free_q;
  assign credit_ok[SourceRefill] = (out_refill_q < CreditW'(PoolRefill)) || shared_free_q;

  // The texture path has credits of its own, outside the split above.
  logic [TexCreditW-1:0] out_tex_q;

  assign credit_ok[SourceTexHdr]  = (out_tex_q < TexCreditW'(TexCredits));
  assign credit_ok[SourceTexBody] = credit_ok[SourceTexHdr];
  assign credit_ok[SourceTexPt]   = credit_ok[SourceTexHdr];

  // AR ARBITRATION
  // Ranks, highest first: a ring refill, write-side reads while commit writes are under their
  // floor, display reads with aged texture reads, the other first-release sources, then texture
  // reads. A refill goes first because an allocation may wait on it and it is one beat in eight
  // commits. A texture AR that has waited TEX_AR_AGE cycles joins the display rank until its
  // grant, and there display and aged texture reads take turns, so a texture reader that a commit
  // waits on is served while display ARs keep coming.
  skf_axi_mst_ax_t ar_pick;
  skf_axi_mst_ax_t ar_out_data;
  logic ar_out_ready;
  logic [SourceCount-1:0] ar_request;
  logic [SourceCount-1:0] rank_refill;
  logic [SourceCount-1:0] rank_write;
  logic [SourceCount-1:0] rank_display;
  logic [SourceCount-1:0] rank_display_turn;
  logic texture_turn_q;
  logic [NumTex-1:0] aged_request;
  logic [NumTex-1:0] aged_pick;
  logic display_waiting;
  logic texture_chosen;
  logic texture_in_turn;
  logic [SourceCount-1:0] rank_other;
  logic [SourceCount-1:0] ar_arb_request;
  logic [SourceCount-1:0] ar_grant;
  logic [SourceCount-1:0] tex_aged;
  logic ar_grant_valid;
  logic ar_fire;

  assign ar_request = {
    tex_pt_ar_valid_i && credit_ok[SourceTexPt],
    tex_body_ar_valid_i && credit_ok[SourceTexBody],
    tex_hdr_ar_valid_i && credit_ok[SourceTexHdr],
    refill_ar_valid_i && credit_ok[SourceRefill],
    pt_ar_valid_i && credit_ok[SourcePt],
    prefetch_ar_valid_i && credit_ok[SourcePrefetch],
    body_ar_valid_i && credit_ok[SourceBody],
    hdr_ar_valid_i && credit_ok[SourceHdr]
  };
  assign rank_refill = ar_request & (SourceCount'(1) << SourceRefill);
  assign rank_write = under_floor ? (ar_request & (SourceCount'(1) << SourcePrefetch)) : '0;
  assign rank_display = ar_request & (GroupDisplay | tex_aged);
  assign aged_request = NumTex'((rank_display & GroupTexture) >> SourceTexHdr);
  assign display_waiting = (rank_display & GroupDisplay) != '0;
  assign texture_chosen = (aged_request != '0) && (!display_waiting || texture_turn_q);
  assign rank_display_turn = texture_chosen ? (SourceCount'(aged_pick) << SourceTexHdr) :
      (rank_display & GroupDisplay);
  assign texture_in_turn = texture_chosen && (rank_refill == '0) && (rank_write == '0);
  assign rank_other = ar_request & ~GroupTexture;

  always_comb begin
    if (rank_refill != '0) ar_arb_request = rank_refill;
    else if (rank_write != '0) ar_arb_request = rank_write;
    else if (rank_display != '0) ar_arb_request = rank_display_turn;
    else if (rank_other != '0) ar_arb_request = rank_other;
    else ar_arb_request = ar_request;
  end

  // The aged texture reads take turns among themselves too. In the display rank the shared pointer
  // sits on a display source after every display grant, so on its own it would always hand the
  // texture turn to the lowest aged texture source.
  skf_rr_arb #(
      .NumReq(NumTex)
  ) u_aged_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (aged_request),
      .accept_i     (ar_fire && texture_in_turn),
      .grant_o      (aged_pick),
      .grant_index_o(),
      .valid_o      ()
  );

  // A texture turn is the aged arbiter's grant, so it leaves the shared pointer where it was.
  // Otherwise that pointer would pass above both display sources, and the display turn after
  // every texture grant would go to the header fetch.
  skf_rr_arb #(
      .NumReq(SourceCount)
  ) u_ar_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ar_arb_request),
      .accept_i(ar_out_ready && !texture_in_turn),
      .grant_o (ar_grant),
      .grant_index_o(),
      .valid_o (ar_grant_valid)
  );

  always_comb begin
    ar_pick = pt_ar_i;
    unique case (1'b1)
      ar_grant[SourceHdr]: begin
        ar_pick     = hdr_ar_i;
        ar_pick.qos = qos_i.ar_display;
      end
      ar_grant[SourceBody]: begin
        ar_pick     = body_ar_i;
        ar_pick.qos = qos_i.ar_display;
      end
      ar_grant[SourcePrefetch]: begin
        ar_pick     = prefetch_ar_i;
        ar_pick.qos = qos_i.ar_write;
      end
      ar_grant[SourceRefill]: begin
        ar_pick     = refill_ar_i;
        ar_pick.qos = qos_i.ar_write;
      end
      ar_grant[SourceTexHdr]: begin
        ar_pick     = tex_hdr_ar_i;
        ar_pick.qos = qos_i.ar_texture;
      end
      ar_grant[SourceTexBody]: begin
        ar_pick     = tex_body_ar_i;
        ar_pick.qos = qos_i.ar_texture;
      end
      ar_grant[SourceTexPt]: ar_pick = tex_pt_ar_i;
      default: ar_pick = pt_ar_i;
    endcase
  end

  assign ar_fire             = ar_grant_valid && ar_out_ready;
  assign hdr_ar_ready_o      = ar_out_ready && ar_grant[SourceHdr];
  assign body_ar_ready_o     = ar_out_ready && ar_grant[SourceBody];
  assign prefetch_ar_ready_o = ar_out_ready && ar_grant[SourcePrefetch];
  assign pt_ar_ready_o       = ar_out_ready && ar_grant[SourcePt];
  assign refill_ar_ready_o   = ar_out_ready && ar_grant[SourceRefill];
  assign tex_hdr_ar_ready_o  = ar_out_ready && ar_grant[SourceTexHdr];
  assign tex_body_ar_ready_o = ar_out_ready && ar_grant[SourceTexBody];
  assign tex_pt_ar_ready_o   = ar_out_ready && ar_grant[SourceTexPt];

  // TEXTURE AR AGE
  // A cycle counts while the source requests with a credit and is not granted, and the count
  // restarts at its grant and saturates. The aged flag is registered, so it follows a new
  // TEX_AR_AGE one cycle late.
  logic [NumTex-1:0] tex_valid;
  logic [NumTex-1:0] tex_granted;
  logic [NumTex-1:0] tex_request;
  logic [NumTex-1:0][AgeW-1:0] tex_wait_q;
  logic [NumTex-1:0][AgeW-1:0] tex_wait_next;
  logic [NumTex-1:0] tex_aged_q;

  assign tex_valid = {tex_pt_ar_valid_i, tex_body_ar_valid_i, tex_hdr_ar_valid_i};
  assign tex_granted = ar_fire ? ar_grant[SourceTexHdr+:NumTex] : '0;
  assign tex_request = ar_request[SourceTexHdr+:NumTex];
  assign tex_aged = SourceCount'(tex_aged_q) << SourceTexHdr;

  always_comb begin
    for (int source = 0; source < NumTex; source++) begin
      if (!tex_valid[source] || tex_granted[source]) tex_wait_next[source] = '0;
      else if (tex_request[source] && (tex_wait_q[source] != '1))
        tex_wait_next[source] = tex_wait_q[source] + 1'b1;
      else tex_wait_next[source] = tex_wait_q[source];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tex_wait_q     <= '0;
      tex_aged_q     <= '0;
      texture_turn_q <= 1'b0;
    end else begin
      tex_wait_q <= tex_wait_next;
      for (int source = 0; source < NumTex; source++) begin
        tex_aged_q[source] <= (tex_wait_next[source] >= qos_i.tex_ar_age);
      end
      // turns in the display rank: after a display grant the aged texture reads go next
      if (ar_fire && ((ar_grant & GroupDisplay) != '0)) texture_turn_q <= 1'b1;
      else if (ar_fire && ((ar_grant & GroupTexture) != '0)) texture_turn_q <= 1'b0;
    end
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_ar_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (ar_pick),
      .in_valid_i (ar_grant_valid),
      .in_ready_o (ar_out_ready),
      .out_data_o (ar_out_data),
      .out_valid_o(mst_req_o.ar_valid),
      .out_ready_i(mst_rsp_i.ar_ready),
      .count_o    ()
  );

  assign mst_req_o.ar = ar_out_data;

  // R INPUT REGISTER AND ROUTING
  skf_axi_mst_r_t r_q;
  logic r_valid_q;
  skf_id_class_e r_class;
  logic [ID_INDEX_W-1:0] r_index;
  logic r_refill;
  logic r_last_fire;
  logic r_hdr;
  logic r_tex_hdr;
  logic r_body;
  logic r_tex_body;
  logic r_pt;
  logic r_tex_pt;
  logic r_prefetch;
  logic [MST_ID_W-1:0] r_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= mst_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mst_rsp_i.r_valid) r_q <= mst_rsp_i.r;
  end

  assign mst_req_o.r_ready = 1'b1;

  // Header fetches of the texture path sit above the display MSHRs, so bit 3 of the index splits
  // the class.
  // Icarus Verilog stops on a part-select of a struct member inside a cast, so the ID is copied
  // to a vector first.
  assign r_id = r_q.id;
  assign r_class = skf_id_class_e'(r_id[MST_ID_W-1-:ID_CLASS_W]);
  assign r_index = r_id[ID_INDEX_W-1:0];
  assign r_hdr = (r_class == ID_HDR) && (r_index < TEX_HDR_INDEX_BASE);
  assign r_tex_hdr = (r_class == ID_HDR) && (r_index >= TEX_HDR_INDEX_BASE);
  assign r_body = (r_class == ID_BODY) && (r_index == BODY_READ_INDEX);
  assign r_tex_body = (r_class == ID_BODY) && (r_index == TEX_BODY_READ_INDEX);
  assign r_pt = (r_class == ID_PT) && (r_index == PT_READ_INDEX);
  assign r_tex_pt = (r_class == ID_PT) && (r_index == TEX_PT_READ_INDEX);
  assign r_refill = (r_class == ID_WRP) && (r_index == REFILL_READ_INDEX);
  assign r_prefetch = (r_class == ID_WRP) && !r_refill;
  assign r_last_fire = r_valid_q && r_q.last;

  assign hdr_r_o = r_q;
  assign hdr_r_valid_o = r_valid_q && r_hdr;
  assign body_o.err = r_q.resp[1];
  assign body_o.last = r_q.last;
  assign body_o.data = r_q.data;
  assign body_valid_o = r_valid_q && r_body;
  assign prefetch_r_o = r_q;
  assign prefetch_r_valid_o = r_valid_q && r_prefetch;
  assign pt_r_o = r_q;
  assign pt_r_valid_o = r_valid_q && r_pt;
  assign refill_r_o = r_q;
  assign refill_r_valid_o = r_valid_q && r_refill;
  assign tex_hdr_r_o = r_q;
  assign tex_hdr_r_valid_o = r_valid_q && r_tex_hdr;
  assign tex_body_o = body_o;
  assign tex_body_valid_o = r_valid_q && r_tex_body;
  assign tex_pt_r_o = r_q;
  assign tex_pt_r_valid_o = r_valid_q && r_tex_pt;
  assign rd_err_o = (body_valid_o || tex_body_valid_o) && r_q.resp[1];

  // READ CREDIT COUNTERS
  logic [CreditW-1:0] read_inc;
  logic [CreditW-1:0] read_dec;
  logic [CreditW-1:0] write_inc;
  logic [CreditW-1:0] write_dec;
  logic [CreditW-1:0] pt_inc;
  logic [CreditW-1:0] pt_dec;
  logic [CreditW-1:0] refill_inc;
  logic [CreditW-1:0] refill_dec;
  logic [TexCreditW-1:0] tex_inc;
  logic [TexCreditW-1:0] tex_dec;

  assign read_inc = CreditW'(ar_fire && (ar_grant[SourceHdr] || ar_grant[SourceBody]));
  assign write_inc = CreditW'(ar_fire && ar_grant[SourcePrefetch]);
  assign pt_inc = CreditW'(ar_fire && ar_grant[SourcePt]);
  assign refill_inc = CreditW'(ar_fire && ar_grant[SourceRefill]);
  assign tex_inc = TexCreditW'(ar_fire && ((ar_grant & GroupTexture) != '0));
  assign read_dec = CreditW'(r_last_fire && (r_hdr || r_body));
  assign write_dec = CreditW'(r_last_fire && r_prefetch);
  assign pt_dec = CreditW'(r_last_fire && r_pt);
  assign refill_dec = CreditW'(r_last_fire && r_refill);
  assign tex_dec = TexCreditW'(r_last_fire && (r_tex_hdr || r_tex_body || r_tex_pt));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_read_q   <= '0;
      out_write_q  <= '0;
      out_pt_q     <= '0;
      out_refill_q <= '0;
      out_tex_q    <= '0;
    end else begin
      out_read_q   <= out_read_q + read_inc - read_dec;
      out_write_q  <= out_write_q + write_inc - write_dec;
      out_pt_q     <= out_pt_q + pt_inc - pt_dec;
      out_refill_q <= out_refill_q + refill_inc - refill_dec;
      out_tex_q    <= out_tex_q + tex_inc - tex_dec;
    end
  end

  // SHARED CREDITS
  // The shared count and its free flag are registers stepped by one, so the AR grant does not
  // wait for the sum of the class overflows. A class takes a shared credit when it issues at or
  // above its pool, and gives one back when a read ends above it. At most one read issues and
  // one ends in a cycle.
  logic [3:0] class_inc;
  logic [3:0] class_dec;
  logic [3:0] class_at_pool;
  logic [3:0] class_over_pool;
  logic shared_up;
  logic shared_down;
  logic shared_free_next;

  assign class_inc = {refill_inc[0], pt_inc[0], write_inc[0], read_inc[0]};
  assign class_dec = {refill_dec[0], pt_dec[0], write_dec[0], read_dec[0]};
  assign class_at_pool = {
    out_refill_q >= CreditW'(PoolRefill),
    out_pt_q >= CreditW'(PoolPt),
    out_write_q >= CreditW'(PoolWrite),
    out_read_q >= CreditW'(PoolRead)
  };
  assign class_over_pool = {
    out_refill_q > CreditW'(PoolRefill),
    out_pt_q > CreditW'(PoolPt),
    out_write_q > CreditW'(PoolWrite),
    out_read_q > CreditW'(PoolRead)
  };
  assign shared_up = ((class_inc & ~class_dec & class_at_pool) != '0);
  assign shared_down = ((class_dec & ~class_inc & class_over_pool) != '0);

  always_comb begin
    shared_free_next = (shared_used_q < CreditW'(PoolShared));
    if (shared_up && !shared_down) begin
      shared_free_next = ({1'b0, shared_used_q} + 1'b1 < (CreditW + 1)'(PoolShared));
    end else if (shared_down && !shared_up) begin
      shared_free_next = (shared_used_q <= CreditW'(PoolShared));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_used_q <= '0;
      shared_free_q <= (PoolShared != 0);
    end else begin
      shared_free_q <= shared_free_next;
      if (shared_up && !shared_down) shared_used_q <= shared_used_q + 1'b1;
      else if (shared_down && !shared_up) shared_used_q <= shared_used_q - 1'b1;
    end
  end

  // AW ARBITRATION
  // Commit writes go first while they are under the floor, and otherwise the two sources alternate.
  logic [WrCreditW-1:0] out_aw_q;
  logic wr_credit_ok;
  logic [1:0] aw_request;
  logic [1:0] aw_grant;
  logic aw_grant_valid;
  logic aw_out_ready;
  logic aw_fire;
  logic order_ready;
  skf_axi_mst_ax_t aw_pick;
  skf_axi_mst_ax_t aw_out_data;
  logic b_fire;

  assign wr_credit_ok = (out_aw_q < WrCreditW'(WrCredits));
  assign aw_request   = {pt_aw_valid_i, commit_aw_valid_i} & {2{wr_credit_ok && order_ready}};

  skf_rr_arb #(
      .NumReq(2)
  ) u_aw_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   ((under_floor && aw_request[0]) ? 2'b01 : aw_request),
      .accept_i(aw_out_ready),
      .grant_o (aw_grant),
      .grant_index_o(),
      .valid_o (aw_grant_valid)
  );

  always_comb begin
    if (aw_grant[0]) begin
      aw_pick     = commit_aw_i;
      aw_pick.qos = under_floor ? qos_i.aw_urgent : qos_i.aw_commit;
    end else begin
      aw_pick = pt_aw_i;
    end
  end

  assign aw_fire           = aw_grant_valid && aw_out_ready;
  assign commit_aw_ready_o = aw_out_ready && aw_grant[0];
  assign pt_aw_ready_o     = aw_out_ready && aw_grant[1];

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_aw_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (aw_pick),
      .in_valid_i (aw_grant_valid),
      .in_ready_o (aw_out_ready),
      .out_data_o (aw_out_data),
      .out_valid_o(mst_req_o.aw_valid),
      .out_ready_i(mst_rsp_i.aw_ready),
      .count_o    ()
  );

  assign mst_req_o.aw = aw_out_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_aw_q <= '0;
    end else begin
      out_aw_q <= out_aw_q + WrCreditW'(aw_fire) - WrCreditW'(b_fire);
    end
  end

  // W ORDER
  // Each granted AW queues its source, and W beats are taken from that source until WLAST.
  logic order_source;
  logic order_valid;
  logic w_pick_valid;
  logic w_out_ready;
  logic w_fire;
  skf_axi_w_t w_pick;
  skf_axi_w_t w_out_data;

  skf_fifo #(
      .data_t(logic),
      .Depth (WrCredits)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (aw_grant[1]),
      .in_valid_i (aw_fire),
      .in_ready_o (order_ready),
      .out_data_o (order_source),
      .out_valid_o(order_valid),
      .out_ready_i(w_fire && w_pick.last),
      .count_o    ()
  );

  assign w_pick = order_source ? pt_w_i : commit_w_i;
  assign w_pick_valid = order_valid && (order_source ? pt_w_valid_i : commit_w_valid_i);
  assign w_fire = w_pick_valid && w_out_ready;
  assign commit_w_ready_o = order_valid && !order_source && w_out_ready;
  assign pt_w_ready_o = order_valid && order_source && w_out_ready;
  assign commit_w_fire = commit_w_valid_i && commit_w_ready_o;

  skf_fifo #(
      .data_t(skf_axi_w_t),
      .Depth (2)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (w_pick),
      .in_valid_i (w_pick_valid),
      .in_ready_o (w_out_ready),
      .out_data_o (w_out_data),
      .out_valid_o(mst_req_o.w_valid),
      .out_ready_i(mst_rsp_i.w_ready),
      .count_o    ()
  );

  assign mst_req_o.w = w_out_data;

  // B ROUTING
  // Pass-through responses wait in their own queue, so master B is never held.
  skf_axi_mst_b_t b_q;
  logic b_valid_q;
  logic pt_b_push;
  logic pt_b_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mst_rsp_i.b_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mst_rsp_i.b_valid) b_q <= mst_rsp_i.b;
  end

  assign mst_req_o.b_ready = 1'b1;
  assign b_fire = b_valid_q;
  assign commit_b_o = b_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [MST_ID_W-1:0] b_id;
  // verilator lint_on UNUSEDSIGNAL

  assign b_id = b_q.id;
  assign commit_b_valid_o = b_valid_q && (b_id[MST_ID_W-1-:ID_CLASS_W] == ID_BODY);
  assign pt_b_push = b_valid_q && (b_id[MST_ID_W-1-:ID_CLASS_W] == ID_PT);

  skf_fifo #(
      .data_t(skf_axi_mst_b_t),
      .Depth (WrCredits)
  ) u_pt_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (b_q),
      .in_valid_i (pt_b_push),
      .in_ready_o (pt_b_space),
      .out_data_o (pt_b_o),
      .out_valid_o(pt_b_valid_o),
      .out_ready_i(pt_b_ready_i),
      .count_o    ()
  );

  // STATUS
  assign idle_o = (out_read_q == '0) && (out_write_q == '0) && (out_pt_q == '0) &&
      (out_refill_q == '0) && (out_tex_q == '0) &&
      (out_aw_q == '0) && !mst_req_o.ar_valid && !mst_req_o.aw_valid && !mst_req_o.w_valid &&
      !order_valid && !pt_b_valid_o && !r_valid_q && !b_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_read_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_read_q + out_write_q + out_pt_q + out_refill_q) <= CreditW'(RdCredits));
  function automatic logic [CreditW-1:0] over_pool(logic [CreditW-1:0] count,
                                                   logic [CreditW-1:0] pool);
    return (count > pool) ? count - pool : '0;
  endfunction

  logic [CreditW-1:0] shared_used;

  assign shared_used = over_pool(
      out_read_q, CreditW'(PoolRead)
  ) + over_pool(
      out_write_q, CreditW'(PoolWrite)
  ) + over_pool(
      out_pt_q, CreditW'(PoolPt)
  ) + over_pool(
      out_refill_q, CreditW'(PoolRefill)
  );

  a_shared_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   shared_used_q == shared_used &&
                   shared_free_q == (shared_used < CreditW'(PoolShared)));
  a_write_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_aw_q <= WrCreditW'(WrCredits));
  a_aged_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire && texture_in_turn |-> ar_grant == (SourceCount'(aged_pick) << SourceTexHdr));
  a_texture_aged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire && ((ar_grant & GroupTexture) != '0) && display_waiting |->
                   (ar_grant & tex_aged) != '0);
  a_display_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire && ((ar_grant & GroupDisplay) != '0) && texture_turn_q |->
                   aged_request == '0);
  a_tex_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tex_q <= TexCreditW'(TexCredits));
  a_no_stray_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_last_fire |-> (read_dec | write_dec | pt_dec | refill_dec) != '0 ||
                   tex_dec != '0);

  // Reads outstanding per R sink, counted from the grant to the last beat. Every master R beat
  // must go to exactly one sink that has a read outstanding.
  typedef enum int unsigned {
    SinkHdr,
    SinkBody,
    SinkPrefetch,
    SinkPt,
    SinkRefill,
    SinkTexHdr,
    SinkTexBody,
    SinkTexPt,
    SinkCount
  } r_sink_e;

  localparam int unsigned OutstandingW = 8;

  logic [SinkCount-1:0] r_sink;
  logic [SinkCount-1:0] ar_sink;
  logic [SinkCount-1:0][OutstandingW-1:0] sink_outstanding_q;
  logic [SinkCount-1:0] sink_busy;

  assign r_sink  = {r_tex_pt, r_tex_body, r_tex_hdr, r_refill, r_pt, r_prefetch, r_body, r_hdr};
  // Grant vector order equals the sink order.
  assign ar_sink = ar_fire ? SinkCount'(ar_grant) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sink_outstanding_q <= '0;
    end else begin
      for (int sink = 0; sink < SinkCount; sink++) begin
        sink_outstanding_q[sink] <= sink_outstanding_q[sink] + OutstandingW'(ar_sink[sink]) -
            OutstandingW'(r_last_fire && r_sink[sink]);
      end
    end
  end

  a_r_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> $onehot(r_sink));
  always_comb begin
    for (int sink = 0; sink < SinkCount; sink++) sink_busy[sink] = (sink_outstanding_q[sink] != '0);
  end

  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> (r_sink & sink_busy) != '0);
  a_no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> out_aw_q != '0);
  a_b_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_q |-> commit_b_valid_o || pt_b_push);
  a_pt_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pt_b_push |-> pt_b_space);
  a_refill_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_refill_q <= CreditW'(PoolRefill + PoolShared));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> $stable(
      mst_req_o.ar
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mst_req_o.w_valid && !mst_rsp_i.w_ready |=> $stable(
      mst_req_o.w
  ));
`endif

endmodule
