module fv_mst_arb #(
    parameter int unsigned Slots = 4
) (
`ifdef FORMAL
    input logic        clk_i,
    input logic [39:0] choice_bits,
    input logic [47:0] qos_bits
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  // Read sources in the order of the arbiter's R outputs
  localparam int unsigned NumSource = 8;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned OutstandingW = 4;

  typedef struct packed {
    logic [NumSource-1:0] want;
    logic [NumSource-1:0][2:0] index;
    logic ar_ready;
    logic r_want;
    logic [1:0] r_pick;
    logic r_last;
    logic [1:0] r_resp;
    logic qos_change;
  } choice_t;

  // RESET AND FREE CHOICES
  choice_t  choice;
  skf_qos_t qos_choice;

`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;

  assign choice = choice_t'(choice_bits);
  assign qos_choice = skf_qos_t'(qos_bits);
`else
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 40000;
  int unsigned cycle = 0;
  int unsigned beats[NumSource];

  always @(negedge clk_i) begin
    choice <= choice_t'(40'({$urandom, $urandom}));
    choice.want <= NumSource'($urandom & $urandom & $urandom);  // sparse requests, so all are granted
    qos_choice <= skf_qos_t'(48'({$urandom, $urandom}));
    cycle <= cycle + 1;
    if (cycle == RunCycles) begin
      $display("PASS fv_mst_arb %0d cycles, R beats per source %0d %0d %0d %0d %0d %0d %0d %0d",
               cycle, beats[0], beats[1], beats[2], beats[3], beats[4], beats[5], beats[6],
               beats[7]);
      $finish;
    end
  end
`endif

  logic [2:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 3'(ResetCycles)) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_ni = (reset_count_q == 3'(ResetCycles));

  // QOS SETTINGS
  // The register value changes now and then, as software may write it at any time.
  skf_qos_t qos_q;

  // The age and the floor settings are kept small, so that their windows pass within the depth.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || choice.qos_change) begin
      qos_q <= qos_choice;
      qos_q.tex_ar_age <= 8'(qos_choice.tex_ar_age[1:0]);
      qos_q.floor_beats <= 16'(qos_choice.floor_beats[1:0]);
      qos_q.floor_window <= 16'(qos_choice.floor_window[1:0]);
    end
  end

  // AR SOURCES
  // A source keeps its AR until it is taken. Each one uses the IDs of its class.
  logic [NumSource-1:0] ar_valid;
  logic [NumSource-1:0] ar_ready;
  logic [NumSource-1:0] held_q;
  logic [NumSource-1:0][2:0] index_q;
  logic [NumSource-1:0][2:0] index;
  skf_axi_mst_ax_t [NumSource-1:0] ar;

  always_comb begin
    for (int s = 0; s < NumSource; s++) begin
      ar_valid[s] = held_q[s] || choice.want[s];
      index[s] = held_q[s] ? index_q[s] : choice.index[s];
      ar[s] = '0;
    end
    ar[0].id = mst_id(ID_HDR, {1'b0, index[0]});
    ar[1].id = mst_id(ID_BODY, BODY_READ_INDEX);
    ar[2].id = mst_id(ID_WRP, {1'b0, index[2]});
    ar[3].id = mst_id(ID_PT, PT_READ_INDEX);
    ar[4].id = mst_id(ID_WRP, REFILL_READ_INDEX);
    ar[5].id = mst_id(ID_HDR, TEX_HDR_INDEX_BASE | {1'b0, index[5]});
    ar[6].id = mst_id(ID_BODY, TEX_BODY_READ_INDEX);
    ar[7].id = mst_id(ID_PT, TEX_PT_READ_INDEX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      index_q <= '0;
    end else begin
      held_q  <= ar_valid & ~ar_ready;
      index_q <= index;
    end
  end

  // MEMORY
  // Up to Slots reads outstanding. An R beat answers any one of them, so beats of different
  // reads come in any order, and the read ends with its last beat.
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][MST_ID_W-1:0] slot_id_q;
  logic [SlotW-1:0] free_slot;
  logic [SlotW-1:0] r_slot;
  skf_axi_mst_req_t mst_req;
  skf_axi_mst_rsp_t mst_rsp;
  logic master_ar_fire;

  always_comb begin
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) free_slot = SlotW'(slot);
    end
  end

  assign r_slot = SlotW'(choice.r_pick);

  always_comb begin
    mst_rsp = '0;
    mst_rsp.ar_ready = choice.ar_ready && (slot_valid_q != '1);
    mst_rsp.r_valid = choice.r_want && slot_valid_q[r_slot];
    mst_rsp.r.id = slot_id_q[r_slot];
    mst_rsp.r.resp = choice.r_resp;
    mst_rsp.r.last = choice.r_last;
    mst_rsp.aw_ready = 1'b1;
    mst_rsp.w_ready = 1'b1;
  end

  assign master_ar_fire = mst_req.ar_valid && mst_rsp.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_id_q    <= '0;
    end else begin
      if (mst_rsp.r_valid && mst_rsp.r.last) slot_valid_q[r_slot] <= 1'b0;
      if (master_ar_fire) begin
        slot_valid_q[free_slot] <= 1'b1;
        slot_id_q[free_slot]    <= mst_req.ar.id;
      end
    end
  end

  // DESIGN
  skf_axi_mst_r_t hdr_r;
  skf_axi_mst_r_t prefetch_r;
  skf_axi_mst_r_t pt_r;
  skf_axi_mst_r_t refill_r;
  skf_axi_mst_r_t tex_hdr_r;
  skf_axi_mst_r_t tex_pt_r;
  skf_body_beat_t body;
  skf_body_beat_t tex_body;
  logic [NumSource-1:0] r_valid;

  skf_mst_arb u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .qos_i              (qos_q),
      .rd_err_o           (),
      .idle_o             (),
      .mst_req_o          (mst_req),
      .mst_rsp_i          (mst_rsp),
      .hdr_ar_i           (ar[0]),
      .hdr_ar_valid_i     (ar_valid[0]),
      .hdr_ar_ready_o     (ar_ready[0]),
      .body_ar_i          (ar[1]),
      .body_ar_valid_i    (ar_valid[1]),
      .body_ar_ready_o    (ar_ready[1]),
      .prefetch_ar_i      (ar[2]),
      .prefetch_ar_valid_i(ar_valid[2]),
      .prefetch_ar_ready_o(ar_ready[2]),
      .pt_ar_i            (ar[3]),
      .pt_ar_valid_i      (ar_valid[3]),
      .pt_ar_ready_o      (ar_ready[3]),
      .refill_ar_i        (ar[4]),
      .refill_ar_valid_i  (ar_valid[4]),
      .refill_ar_ready_o  (ar_ready[4]),
      .tex_hdr_ar_i       (ar[5]),
      .tex_hdr_ar_valid_i (ar_valid[5]),
      .tex_hdr_ar_ready_o (ar_ready[5]),
      .tex_body_ar_i      (ar[6]),
      .tex_body_ar_valid_i(ar_valid[6]),
      .tex_body_ar_ready_o(ar_ready[6]),
      .tex_pt_ar_i        (ar[7]),
      .tex_pt_ar_valid_i  (ar_valid[7]),
      .tex_pt_ar_ready_o  (ar_ready[7]),
      .hdr_r_o            (hdr_r),
      .hdr_r_valid_o      (r_valid[0]),
      .body_o             (body),
      .body_valid_o       (r_valid[1]),
      .prefetch_r_o       (prefetch_r),
      .prefetch_r_valid_o (r_valid[2]),
      .pt_r_o             (pt_r),
      .pt_r_valid_o       (r_valid[3]),
      .refill_r_o         (refill_r),
      .refill_r_valid_o   (r_valid[4]),
      .tex_hdr_r_o        (tex_hdr_r),
      .tex_hdr_r_valid_o  (r_valid[5]),
      .tex_body_o         (tex_body),
      .tex_body_valid_o   (r_valid[6]),
      .tex_pt_r_o         (tex_pt_r),
      .tex_pt_r_valid_o   (r_valid[7]),
      .commit_aw_i        ('0),
      .commit_aw_valid_i  (1'b0),
      .commit_aw_ready_o  (),
      .commit_w_i         ('0),
      .commit_w_valid_i   (1'b0),
      .commit_w_ready_o   (),
      .pt_aw_i            ('0),
      .pt_aw_valid_i      (1'b0),
      .pt_aw_ready_o      (),
      .pt_w_i             ('0),
      .pt_w_valid_i       (1'b0),
      .pt_w_ready_o       (),
      .commit_b_o         (),
      .commit_b_valid_o   (),
      .pt_b_o             (),
      .pt_b_valid_o       (),
      .pt_b_ready_i       (1'b1)
  );

  // MODEL
  // Reads outstanding per source, from the source's AR handshake to the last beat on its own R
  // output. The beat of the master is seen on the outputs one cycle later.
  logic [NumSource-1:0][OutstandingW-1:0] outstanding_q;
  logic [NumSource-1:0] r_busy;
  logic beat_q;
  logic last_q;
  logic [MST_ID_W-1:0] beat_id_q;
  logic [NumSource-1:0] r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= 1'b0;
      last_q    <= 1'b0;
      beat_id_q <= '0;
    end else begin
      beat_q    <= mst_rsp.r_valid;
      last_q    <= mst_rsp.r.last;
      beat_id_q <= mst_rsp.r.id;
    end
  end

  assign r_last = r_valid & {NumSource{last_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NumSource; s++) begin
        outstanding_q[s] <= outstanding_q[s] + OutstandingW'(ar_valid[s] && ar_ready[s]) -
            OutstandingW'(r_last[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSource; s++) r_busy[s] = (outstanding_q[s] != '0);
  end

  // PROOF PROPERTIES
  // Every master R beat appears on exactly one output, and only there, and that output's source
  // has a read outstanding. The ID seen on the outputs that carry one is the beat's.
  f_r_one_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q == (r_valid != '0) &&
                   (r_valid & (r_valid - 1'b1)) == '0);
  f_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (r_valid & ~r_busy) == '0);
  f_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_q || (hdr_r.id == beat_id_q && tex_pt_r.id == beat_id_q));
  f_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   outstanding_q[0] + outstanding_q[1] + outstanding_q[2] + outstanding_q[3] +
                   outstanding_q[4] + outstanding_q[5] + outstanding_q[6] + outstanding_q[7] <=
                   OutstandingW'(Slots + 3));

`ifdef FORMAL
  // REACH
  f_reach_tex_among_display :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (r_valid[5] || r_valid[6] || r_valid[7]) && r_busy[0] && r_busy[1]);
`endif

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_r_one_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q |-> $onehot(r_valid));
  a_r_no_stray_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !beat_q |-> r_valid == '0);
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (r_valid & ~r_busy) == '0);
  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_q |-> hdr_r.id == beat_id_q && tex_pt_r.id == beat_id_q);
  c_tex_beat_among_display :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (r_valid[5] || r_valid[6] || r_valid[7]) && r_busy[0] && r_busy[1]);
`endif

`ifndef FORMAL
  // STIMULUS REACH
  always @(posedge clk_i) begin
    for (int s = 0; s < NumSource; s++) begin
      if (rst_ni && r_valid[s]) beats[s] <= beats[s] + 1;
    end
  end
`endif

  // outputs whose data the properties leave alone
  logic unused_ok;
  assign unused_ok = ^{body, tex_body, prefetch_r, pt_r, refill_r, tex_hdr_r};

endmodule
