// Pass-through writes: part split, W buffering and B combining per slave burst.
module skf_wr_front_pt #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned PartBeats = skf_pkg::cfg_field(Cfg, skf_pkg::CfgPtPartBeats)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // slave beats in burst order
    input  logic                     beat_valid_i,
    input  skf_pkg::skf_axi_w_t      beat_i,
    input  logic                     beat_first_i,
    input  logic                     beat_last_i,
    // verilator lint_off UNUSEDSIGNAL
    // Part lengths come from the beat count, and exclusive writes go out as normal writes.
    input  skf_pkg::skf_axi_slv_ax_t burst_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     beat_ready_o,
    // master write channels
    output skf_pkg::skf_axi_mst_ax_t pt_aw_o,
    output logic                     pt_aw_valid_o,
    input  logic                     pt_aw_ready_i,
    output skf_pkg::skf_axi_w_t      pt_w_o,
    output logic                     pt_w_valid_o,
    input  logic                     pt_w_ready_i,
    input  skf_pkg::skf_axi_mst_b_t  pt_b_i,
    input  logic                     pt_b_valid_i,
    output logic                     pt_b_ready_o,
    // combined response per slave burst
    output skf_pkg::skf_axi_slv_b_t  b_o,
    output logic                     b_valid_o,
    input  logic                     b_pop_i,
    output logic                     idle_o
);

  import skf_pkg::*;

  localparam int unsigned NumTrack = 4;  // slave bursts with responses outstanding
  localparam int unsigned TrackW = $clog2(NumTrack);
  localparam int unsigned PartW = $clog2(PartBeats);
  localparam int unsigned PartsW = 9 - PartW + 1;  // parts per burst, 1 to 256 / PartBeats
  localparam int unsigned WCountW = $clog2(PartBeats + 1);
  localparam int unsigned AwDepth = 2;
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);

  typedef struct packed {
    skf_axi_mst_ax_t ax;
    logic [TrackW-1:0] track;
    logic last_part;
  } part_t;

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // RESPONSE TRACKERS
  logic [NumTrack-1:0] track_valid_q;
  logic [NumTrack-1:0][SLV_ID_W-1:0] track_id_q;
  logic [NumTrack-1:0][PartsW-1:0] track_issued_q;
  logic [NumTrack-1:0][PartsW-1:0] track_done_q;
  logic [NumTrack-1:0] track_all_q;
  logic [NumTrack-1:0][1:0] track_resp_q;
  logic [NumTrack-1:0] track_older_q[NumTrack];  // [i][j]: i allocated before j
  logic [NumTrack-1:0] track_complete;
  logic [NumTrack-1:0] track_b_match;
  logic [NumTrack-1:0] oldest_complete;
  logic [NumTrack-1:0] oldest_match;
  logic [TrackW-1:0] free_track;
  logic [TrackW-1:0] current_track_q;
  logic [TrackW-1:0] beat_track;
  logic [TrackW-1:0] b_track;
  logic [TrackW-1:0] pop_track;
  logic b_take;

  function automatic logic [TrackW-1:0] first_index(logic [NumTrack-1:0] vector);
    logic [TrackW-1:0] index;
    index = '0;
    for (int track = NumTrack - 1; track >= 0; track--) begin
      if (vector[track]) index = TrackW'(track);
    end
    return index;
  endfunction

  // EXOKAY never reaches the slave because exclusive writes are forwarded as normal writes.
  function automatic logic [1:0] worst(logic [1:0] left, logic [1:0] right);
    logic [1:0] left_plain;
    logic [1:0] right_plain;
    left_plain  = (left == RESP_EXOKAY) ? RESP_OKAY : left;
    right_plain = (right == RESP_EXOKAY) ? RESP_OKAY : right;
    return (left_plain > right_plain) ? left_plain : right_plain;
  endfunction

  assign b_take = pt_b_valid_i && live_q;

  always_comb begin
    for (int track = 0; track < NumTrack; track++) begin
      track_complete[track] = track_valid_q[track] && track_all_q[track] &&
          (track_done_q[track] == track_issued_q[track]);
      track_b_match[track] = track_valid_q[track] &&
          (track_id_q[track] == SLV_ID_W'(pt_b_i.id)) &&
          (track_done_q[track] != track_issued_q[track]);
    end
    for (int track = 0; track < NumTrack; track++) begin
      oldest_complete[track] = track_complete[track];
      oldest_match[track] = track_b_match[track];
      for (int other = 0; other < NumTrack; other++) begin
        if (other != track && track_complete[other] && track_older_q[other][track]) begin
          oldest_complete[track] = 1'b0;
        end
        if (other != track && track_b_match[other] && track_older_q[other][track]) begin
          oldest_match[track] = 1'b0;
        end
      end
    end
  end

  assign free_track = first_index(~track_valid_q);
  assign b_track = first_index(oldest_match);
  assign pop_track = first_index(oldest_complete);
  assign b_valid_o = (track_complete != '0);
  assign b_o.id = track_id_q[pop_track];
  assign b_o.resp = track_resp_q[pop_track];
  assign pt_b_ready_o = live_q;

  // PART SPLIT
  logic [PartW-1:0] part_beat_q;
  logic [ADDR_W-1:0] part_addr_q;
  logic [ADDR_W-1:0] part_addr;
  logic [ADDR_W-1:0] next_part_addr;
  logic part_last;
  logic beat_go;
  logic w_in_ready;
  logic aw_in_ready;
  logic [WCountW-1:0] w_count;
  part_t part;
  skf_axi_w_t w_in;
  logic [WCountW-1:0] open_parts_q;
  logic pt_w_fifo_valid;
  logic aw_fire;
  logic w_last_fire;
  part_t aw_head;
  logic [AwCountW-1:0] aw_count;

  assign part_addr = beat_first_i ? burst_i.addr : part_addr_q;
  assign next_part_addr = (part_addr & ~((ADDR_W'(1) << burst_i.size) - 1'b1)) +
      (ADDR_W'(PartBeats) << burst_i.size);
  assign part_last = beat_last_i || (part_beat_q == PartW'(PartBeats - 1));
  assign beat_track = beat_first_i ? free_track : current_track_q;
  assign beat_ready_o = live_q && w_in_ready && (!part_last || aw_in_ready) &&
      (!beat_first_i || !(&track_valid_q));
  assign beat_go = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_beat_q <= '0;
      part_addr_q <= '0;
      current_track_q <= '0;
    end else if (beat_go) begin
      current_track_q <= beat_track;
      if (part_last) begin
        part_beat_q <= '0;
        part_addr_q <= next_part_addr;
      end else begin
        part_beat_q <= part_beat_q + 1'b1;
        part_addr_q <= part_addr;
      end
    end
  end

  always_comb begin
    w_in = beat_i;
    w_in.last = part_last;
    part.ax = '0;
    part.ax.id = mst_id(ID_PT, ID_INDEX_W'(burst_i.id));
    part.ax.addr = part_addr;
    part.ax.len = 8'(part_beat_q);
    part.ax.size = burst_i.size;
    part.ax.burst = burst_i.burst;
    part.ax.lock = 1'b0;
    part.ax.cache = burst_i.cache;
    part.ax.prot = burst_i.prot;
    part.ax.qos = burst_i.qos;
    part.track = beat_track;
    part.last_part = beat_last_i;
  end

  // W BUFFER
  skf_fifo #(
      .data_t(skf_axi_w_t),
      .Depth (PartBeats)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (w_in),
      .in_valid_i (beat_go),
      .in_ready_o (w_in_ready),
      .out_data_o (pt_w_o),
      .out_valid_o(pt_w_fifo_valid),
      .out_ready_i(pt_w_ready_i && open_parts_q != '0),
      .count_o    (w_count)
  );

  // A part's W beats go out only after its AW, so the master never sees W ahead of AW.
  assign pt_w_valid_o = pt_w_fifo_valid && (open_parts_q != '0);
  assign w_last_fire  = pt_w_valid_o && pt_w_ready_i && pt_w_o.last;

  // AW QUEUE
  skf_fifo #(
      .data_t(part_t),
      .Depth (AwDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (part),
      .in_valid_i (beat_go && part_last),
      .in_ready_o (aw_in_ready),
      .out_data_o (aw_head),
      .out_valid_o(pt_aw_valid_o),
      .out_ready_i(pt_aw_ready_i),
      .count_o    (aw_count)
  );

  assign pt_aw_o = aw_head.ax;
  assign aw_fire = pt_aw_valid_o && pt_aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_parts_q <= '0;
    end else if (aw_fire && !w_last_fire) begin
      open_parts_q <= open_parts_q + 1'b1;
    end else if (w_last_fire && !aw_fire) begin
      open_parts_q <= open_parts_q - 1'b1;
    end
  end

  // TRACKER UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q  <= '0;
      track_id_q     <= '0;
      track_issued_q <= '0;
      track_done_q   <= '0;
      track_all_q    <= '0;
      track_resp_q   <= '0;
      for (int track = 0; track < NumTrack; track++) begin
        for (int other = 0; other < NumTrack; other++) begin
          track_older_q[track][other] <= (track < other);
        end
      end
    end else begin
      if (beat_go && beat_first_i) begin
        track_valid_q[free_track]  <= 1'b1;
        track_id_q[free_track]     <= burst_i.id;
        track_issued_q[free_track] <= '0;
        track_done_q[free_track]   <= '0;
        track_all_q[free_track]    <= 1'b0;
        track_resp_q[free_track]   <= RESP_OKAY;
        for (int other = 0; other < NumTrack; other++) begin
          if (TrackW'(other) != free_track) begin
            track_older_q[free_track][other] <= 1'b0;
            track_older_q[other][free_track] <= 1'b1;
          end
        end
      end
      if (aw_fire) begin
        track_issued_q[aw_head.track] <= track_issued_q[aw_head.track] + 1'b1;
        if (aw_head.last_part) track_all_q[aw_head.track] <= 1'b1;
      end
      if (b_take) begin
        track_done_q[b_track] <= track_done_q[b_track] + 1'b1;
        track_resp_q[b_track] <= worst(track_resp_q[b_track], pt_b_i.resp);
      end
      if (b_pop_i) track_valid_q[pop_track] <= 1'b0;
    end
  end

  assign idle_o = (track_valid_q == '0) && (w_count == '0) && (aw_count == '0) &&
      (part_beat_q == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_b_known_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_take |-> track_b_match != '0 && pt_b_i.id[MST_ID_W-1-:ID_CLASS_W] == ID_PT);
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_pop_i |-> b_valid_o);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_aw_valid_o && !pt_aw_ready_i |=> pt_aw_valid_o && $stable(
      pt_aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_w_valid_o && !pt_w_ready_i |=> pt_w_valid_o && $stable(
      pt_w_o
  ));
  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_parts_q <= WCountW'(PartBeats));
  a_part_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_aw_valid_o |-> w_count > WCountW'(aw_head.ax.len));
`endif

endmodule
