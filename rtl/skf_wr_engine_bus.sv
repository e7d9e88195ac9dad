// Commit AW register, W beats in AW order from the buffers and the entries, and buffer release.
module skf_wr_engine_bus #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb)
) (
    input logic clk_i,
    input logic rst_ni,
    // commit bursts
    input skf_pkg::skf_wr_burst_t burst_i,
    input logic [skf_pkg::ADDR_W-1:0] burst_addr_i,
    input logic burst_valid_i,
    output logic burst_ready_o,
    // entry data of the beat being generated
    output skf_pkg::skf_wr_beat_t beat_o,
    input logic [skf_pkg::DATA_W-1:0] beat_data_i,
    // assembly buffer read-out and release
    output skf_pkg::skf_ab_read_t ab_read_o,
    output logic ab_read_valid_o,
    input logic [skf_pkg::DATA_W-1:0] ab_read_data_i,
    input logic [NumAb-1:0] release_i,
    output logic [skf_pkg::AB_IDX_W-1:0] ab_release_o,
    output logic ab_release_valid_o,
    output logic idle_o,
    // master AW and W
    output skf_pkg::skf_axi_mst_ax_t aw_o,
    output logic aw_valid_o,
    input logic aw_ready_i,
    output skf_pkg::skf_axi_w_t w_o,
    output logic w_valid_o,
    input logic w_ready_i
);

  import skf_pkg::*;

  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned WriteQueueCountW = $clog2(WriteQueueDepth + 1);
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam logic [WriteQueueCountW:0] WriteQueueLimit = (WriteQueueCountW + 1)'(WriteQueueDepth);
  localparam logic [SkidCountW:0] SkidLimit = (SkidCountW + 1)'(SkidDepth);
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);

  typedef logic [AB_IDX_W-1:0] ab_index_t;

  // AW
  logic aw_valid_q;
  skf_axi_mst_ax_t aw_q;
  skf_wr_burst_t aw_item_q;
  logic aw_done;
  logic room;

  // W GENERATION
  skf_wr_burst_t queue_head;
  logic queue_valid;
  logic queue_push_ready;
  logic [WriteQueueCountW-1:0] queue_count;
  logic beat_go;
  logic beat_last;
  logic beat_room;
  logic [BEAT_W-1:0] beat_index_q;
  logic fetch_valid_q;
  logic fetch_body_q;
  logic fetch_last_q;
  logic fetch_release_q;
  ab_index_t fetch_ab_q;
  logic [DATA_W-1:0] fetch_data_q;
  skf_axi_w_t skid_in;
  logic skid_push_ready;
  logic [SkidCountW-1:0] skid_count;

  // RELEASE
  logic [NumAb-1:0] release_pend_q;
  logic [NumAb-1:0] release_set;
  logic [NumAb-1:0] release_pick;
  ab_index_t release_index;
  logic ab_release_valid_q;
  ab_index_t ab_release_q;

  function automatic logic [NumAb-1:0] ab_onehot(ab_index_t ab);
    return NumAb'(1) << ab;
  endfunction

  // AW
  // A burst is taken only when the write queue has room for it behind the AW in flight.
  assign room = ({1'b0, queue_count} + {{WriteQueueCountW{1'b0}}, aw_valid_q}) < WriteQueueLimit;
  assign burst_ready_o = (!aw_valid_q || aw_ready_i) && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_item_q  <= '0;
    end else if (burst_valid_i) begin
      aw_valid_q <= 1'b1;
      aw_item_q  <= burst_i;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_valid_i) begin
      aw_q.id    <= mst_id(ID_BODY, ID_INDEX_W'(burst_i.entry));
      aw_q.addr  <= burst_addr_i;
      aw_q.len   <= 8'(burst_i.beats - 1'b1);
      aw_q.size  <= AxSizeBeat;
      aw_q.burst <= BURST_INCR;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= AxCache;
      aw_q.prot  <= 3'b000;
      aw_q.qos   <= 4'd0;
    end
  end

  assign aw_o = aw_q;
  assign aw_valid_o = aw_valid_q;
  assign aw_done = aw_valid_q && aw_ready_i;

  // WRITE QUEUE
  // Every beat takes one cycle from request to the skid FIFO, so buffer reads, whose data comes
  // a cycle late, and signature or header beats from the entry stay in AW order.
  skf_fifo #(
      .data_t(skf_wr_burst_t),
      .Depth (WriteQueueDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (aw_item_q),
      .in_valid_i (aw_done),
      .in_ready_o (queue_push_ready),
      .out_data_o (queue_head),
      .out_valid_o(queue_valid),
      .out_ready_i(beat_go && beat_last),
      .count_o    (queue_count)
  );

  // BEAT GENERATION
  assign beat_room = ({1'b0, skid_count} + {{SkidCountW{1'b0}}, fetch_valid_q}) < SkidLimit;
  assign beat_go = queue_valid && beat_room;
  assign beat_last = ({1'b0, beat_index_q} == (queue_head.beats - 1'b1));

  assign beat_o.entry = queue_head.entry;
  assign beat_o.kind = queue_head.kind;
  assign beat_o.beat = beat_index_q;

  assign ab_read_valid_o = beat_go && (queue_head.kind == WR_BODY);
  assign ab_read_o.ab = queue_head.ab;
  assign ab_read_o.beat = beat_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q    <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_body_q    <= 1'b0;
      fetch_last_q    <= 1'b0;
      fetch_release_q <= 1'b0;
      fetch_ab_q      <= '0;
    end else begin
      if (beat_go) begin
        beat_index_q <= beat_last ? '0 : beat_index_q + 1'b1;
      end
      fetch_valid_q   <= beat_go;
      fetch_body_q    <= (queue_head.kind == WR_BODY);
      fetch_last_q    <= beat_last;
      fetch_release_q <= beat_go && beat_last && (queue_head.kind == WR_BODY);
      fetch_ab_q      <= queue_head.ab;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go) begin
      fetch_data_q <= beat_data_i;
    end
  end

  // SKID FIFO
  assign skid_in.data = fetch_body_q ? ab_read_data_i : fetch_data_q;
  assign skid_in.strb = '1;
  assign skid_in.last = fetch_last_q;

  skf_fifo #(
      .data_t(skf_axi_w_t),
      .Depth (SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (skid_in),
      .in_valid_i (fetch_valid_q),
      .in_ready_o (skid_push_ready),
      .out_data_o (w_o),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .count_o    (skid_count)
  );

  // RELEASE
  // A buffer is handed back once its last body beat has been read, at acceptance when nothing is
  // read from it, or at retirement when a failed poisoned header left its body unread. Requests
  // from both sources queue in a mask, one release a cycle.
  assign release_set  = release_i | (fetch_release_q ? ab_onehot(fetch_ab_q) : '0);
  assign release_pick = release_pend_q & (~release_pend_q + 1'b1);

  always_comb begin
    release_index = '0;
    for (int ab = 0; ab < NumAb; ab++) begin
      if (release_pick[ab]) begin
        release_index = ab_index_t'(ab);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pend_q     <= '0;
      ab_release_valid_q <= 1'b0;
      ab_release_q       <= '0;
    end else begin
      release_pend_q     <= (release_pend_q & ~release_pick) | release_set;
      ab_release_valid_q <= (release_pend_q != '0);
      ab_release_q       <= release_index;
    end
  end

  assign ab_release_o = ab_release_q;
  assign ab_release_valid_o = ab_release_valid_q;

  // STATUS
  assign idle_o = (release_pend_q == '0) && !ab_release_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [7:0] w_bursts_q;  // burst queued, last W beat not yet sent

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_bursts_q <= '0;
    end else begin
      w_bursts_q <= w_bursts_q + 8'(aw_done) - 8'(w_valid_o && w_ready_i && w_o.last);
    end
  end

  a_release_set_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_pend_q & release_set) == '0);
  a_release_sources_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_release_q |-> !release_i[fetch_ab_q]);
  a_burst_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_i |-> burst_ready_o);
  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_done |-> queue_push_ready);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q |-> skid_push_ready);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && w_ready_i |-> w_bursts_q != '0);
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  a_burst_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_valid_i |-> burst_i.beats != '0 &&
                   (burst_i.kind == WR_BODY || burst_i.beats <= BEATS_W'(SIG_BEATS)));
`endif

endmodule
