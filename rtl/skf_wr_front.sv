// AXI4 write slave with surface decode, SB split and the assembly buffers.
module skf_wr_front #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit),
    localparam int unsigned NumReaders = 2  // read fronts: display, texture
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // slave write channels
    input  skf_pkg::skf_axi_slv_ax_t                         aw_i,
    input  logic                                             aw_valid_i,
    output logic                                             aw_ready_o,
    input  skf_pkg::skf_axi_w_t                              w_i,
    input  logic                                             w_valid_i,
    output logic                                             w_ready_o,
    output skf_pkg::skf_axi_slv_b_t                          b_o,
    output logic                                             b_valid_o,
    input  logic                                             b_ready_i,
    // registers
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                                             hold_i,
    input  logic                                             close_all_i,
    output logic                                             illegal_o,
    output logic                                             idle_o,
    // pass-through writes towards the master
    output skf_pkg::skf_axi_mst_ax_t                         pt_aw_o,
    output logic                                             pt_aw_valid_o,
    input  logic                                             pt_aw_ready_i,
    output skf_pkg::skf_axi_w_t                              pt_w_o,
    output logic                                             pt_w_valid_o,
    input  logic                                             pt_w_ready_i,
    input  skf_pkg::skf_axi_mst_b_t                          pt_b_i,
    input  logic                                             pt_b_valid_i,
    output logic                                             pt_b_ready_o,
    // buffer state for hazards and stale marking
    output logic                     [            NumAb-1:0] ab_busy_o,
    output skf_pkg::skf_key_t        [            NumAb-1:0] ab_key_o,
    output logic                     [            NumAb-1:0] ab_free_o,
    output skf_pkg::skf_ab_event_t                           ab_alloc_o,
    output logic                                             ab_alloc_valid_o,
    input  skf_pkg::skf_key_t        [       NumReaders-1:0] close_req_i,
    input  logic                     [       NumReaders-1:0] close_req_valid_i,
    input  logic                     [        NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t        [        NumCommit-1:0] ce_key_i,
    // prefetch start and close towards the signature cache
    output skf_pkg::skf_ab_event_t                           prefetch_start_o,
    output logic                                             prefetch_start_valid_o,
    output skf_pkg::skf_ab_close_t                           ab_close_o,
    output logic                                             ab_close_valid_o,
    // encode pass
    output skf_pkg::skf_enc_beat_t                           enc_beat_o,
    output logic                                             enc_beat_valid_o,
    input  logic                                             enc_beat_ready_i,
    input  skf_pkg::skf_ab_write_t                           enc_write_i,
    input  logic                                             enc_write_valid_i,
    // merge writes from the decoder
    input  skf_pkg::skf_dec_write_t                          dec_write_i,
    input  logic                                             dec_write_valid_i,
    // body read-out and release by the write engine
    input  skf_pkg::skf_ab_read_t                            ab_read_i,
    input  logic                                             ab_read_valid_i,
    output logic                     [  skf_pkg::DATA_W-1:0] ab_read_data_o,
    input  logic                     [skf_pkg::AB_IDX_W-1:0] ab_release_i,
    input  logic                                             ab_release_valid_i
);

  import skf_pkg::*;

  localparam int unsigned MaxBursts = 16;  // slave write bursts between AW and B
  localparam int unsigned BurstW = $clog2(MaxBursts + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned NumIds = 1 << SLV_ID_W;
  localparam int unsigned PositionW = SB_IDX_W + SB_OFS_W;  // byte offset from the plane base
  localparam int unsigned ExpectW = $clog2(MaxBursts * 256 + 1);

  typedef struct packed {
    skf_axi_slv_ax_t ax;
    logic surface;
    logic err;  // FIXED burst to a surface
    logic [SURF_W-1:0] surf;
    skf_sb_fmt_t sb_fmt;
    logic [PositionW-1:0] position;
    logic [PositionW-1:0] wrap_mask;
    logic [SB_IDX_W-1:0] pin_lo;
    logic [SB_IDX_W-1:0] pin_hi;
  } burst_t;

  // bytes of a beat that sit inside its transfer, from the beat offset and the size
  function automatic logic [STRB_W-1:0] lane_mask(logic [BEAT_SHIFT-1:0] offset, logic [2:0] size);
    logic [BEAT_SHIFT:0] bytes;
    logic [BEAT_SHIFT-1:0] base;
    logic [STRB_W-1:0] window;
    bytes  = (BEAT_SHIFT + 1)'(1) << size;
    base   = offset & ~BEAT_SHIFT'(bytes - 1'b1);
    window = STRB_W'(((STRB_W + 1)'(1) << bytes) - 1'b1) << base;
    return window & (STRB_W'('1) << offset);
  endfunction

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // AW ACCEPT
  logic [BurstW-1:0] outstanding_q;
  logic dec_in_ready;
  logic aw_fire;
  logic b_fire;

  assign aw_ready_o = live_q && !hold_i && dec_in_ready && (outstanding_q < BurstW'(MaxBursts));
  assign aw_fire = aw_valid_i && aw_ready_o;

  // SURFACE DECODE
  logic dec_out_valid;
  logic dec_out_ready;
  skf_axi_slv_ax_t dec_ax;
  // verilator lint_off UNUSEDSIGNAL
  // The address travels inside the AW payload as well.
  logic [ADDR_W-1:0] dec_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic dec_hit;
  logic [SURF_W-1:0] dec_surf;
  skf_sb_fmt_t dec_sb_fmt;
  logic [SB_IDX_W-1:0] dec_sb;
  logic [SB_OFS_W-1:0] dec_offset;

  skf_surf_dec #(
      .payload_t(skf_axi_slv_ax_t)
  ) u_surf_dec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_i      (desc_i),
      .in_valid_i  (aw_fire),
      .in_ready_o  (dec_in_ready),
      .in_addr_i   (aw_i.addr),
      .in_data_i   (aw_i),
      .out_valid_o (dec_out_valid),
      .out_ready_i (dec_out_ready),
      .out_data_o  (dec_ax),
      .out_addr_o  (dec_addr),
      .out_hit_o   (dec_hit),
      .out_surf_o  (dec_surf),
      .out_sb_fmt_o(dec_sb_fmt),
      .out_sb_o    (dec_sb),
      .out_offset_o(dec_offset)
  );

  // BURST COMMAND
  // Surface and pass-through writes of one ID never overlap, so an AW of the other class waits
  // here until every write of its ID has its B.
  logic [NumIds-1:0][BurstW-1:0] id_count_q;
  logic [NumIds-1:0] id_surface_q;
  burst_t cmd_in;
  logic cmd_in_ready;
  logic cmd_push;
  logic class_ok;
  logic [3:0] dec_shift;
  logic [PositionW-1:0] wrap_bytes;
  logic wrap_len_ok;  // AXI allows WRAP bursts of 2, 4, 8 or 16 beats

  assign dec_shift = sb_shift(dec_sb_fmt);
  assign wrap_bytes = PositionW'({1'b0, dec_ax.len} + 1'b1) << dec_ax.size;
  assign wrap_len_ok = (dec_ax.len == 8'd1) || (dec_ax.len == 8'd3) || (dec_ax.len == 8'd7) ||
      (dec_ax.len == 8'd15);

  always_comb begin
    cmd_in.ax = dec_ax;
    cmd_in.surface = dec_hit;
    cmd_in.err = dec_hit && ((dec_ax.burst == BURST_FIXED) ||
                             ((dec_ax.burst == BURST_WRAP) && !wrap_len_ok));
    cmd_in.surf = dec_surf;
    cmd_in.sb_fmt = dec_sb_fmt;
    cmd_in.position = (PositionW'(dec_sb) << dec_shift) | PositionW'(dec_offset);
    cmd_in.wrap_mask = (dec_ax.burst == BURST_WRAP) ? wrap_bytes - 1'b1 : '0;
    cmd_in.pin_lo = SB_IDX_W'((cmd_in.position & ~cmd_in.wrap_mask) >> dec_shift);
    cmd_in.pin_hi = SB_IDX_W'((cmd_in.position | cmd_in.wrap_mask) >> dec_shift);
  end

  assign class_ok = (id_count_q[dec_ax.id] == '0) || (id_surface_q[dec_ax.id] == dec_hit);
  assign dec_out_ready = class_ok && cmd_in_ready;
  assign cmd_push = dec_out_valid && dec_out_ready;

  burst_t cmd;
  logic cmd_valid;
  logic cmd_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Fill level not needed, the queue is read by valid and ready.
  logic [$clog2(QueueDepth+1)-1:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  skf_fifo #(
      .data_t(burst_t),
      .Depth (QueueDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (cmd_in),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_in_ready),
      .out_data_o (cmd),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_pop),
      .count_o    (cmd_count)
  );

  // W ACCEPT
  // W is taken only for beats of AWs already accepted, so a held AW never leaves W beats inside.
  logic [ExpectW-1:0] w_expect_q;
  logic w_fire;
  logic skid_in_ready;
  skf_axi_w_t skid;
  logic skid_valid;
  logic skid_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Fill level not needed, W ready comes from the skid's own ready.
  logic [1:0] skid_count;
  // verilator lint_on UNUSEDSIGNAL

  assign w_ready_o = live_q && (w_expect_q != '0) && skid_in_ready;
  assign w_fire = w_valid_i && w_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_expect_q <= '0;
    end else begin
      w_expect_q <= w_expect_q + (aw_fire ? ExpectW'(aw_i.len) + 1'b1 : '0) - ExpectW'(w_fire);
    end
  end

  skf_fifo #(
      .data_t(skf_axi_w_t),
      .Depth (2)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (w_i),
      .in_valid_i (w_fire),
      .in_ready_o (skid_in_ready),
      .out_data_o (skid),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .count_o    (skid_count)
  );

  // BEAT DISPATCH
  logic started_q;
  logic [PositionW-1:0] position_q;
  logic [7:0] left_q;
  logic [PositionW-1:0] position;
  logic [PositionW-1:0] position_next;
  logic [PositionW-1:0] wrap_next;
  logic [PositionW-1:0] incr_next;
  logic [PositionW-1:0] step;
  logic [7:0] left;
  logic [2:0] size;
  logic [3:0] cmd_shift;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic beat_go;
  logic dispatch_ready;
  logic pt_beat_ready;
  logic stage_ready;
  logic [STRB_W-1:0] beat_strb;

  assign beat_valid = skid_valid && cmd_valid;
  assign beat_first = !started_q;
  assign position = beat_first ? cmd.position : position_q;
  assign left = beat_first ? cmd.ax.len : left_q;
  assign beat_last = (left == '0);
  assign size = (cmd.ax.size > 3'(BEAT_SHIFT)) ? 3'(BEAT_SHIFT) : cmd.ax.size;
  assign step = PositionW'(1) << size;
  assign wrap_next = (position & ~cmd.wrap_mask) | ((position + step) & cmd.wrap_mask);
  assign incr_next = (position & ~(step - 1'b1)) + step;
  assign position_next = (cmd.ax.burst == BURST_WRAP) ? wrap_next : incr_next;
  assign cmd_shift = sb_shift(cmd.sb_fmt);
  assign beat_strb = skid.strb & lane_mask(position[BEAT_SHIFT-1:0], size);

  assign dispatch_ready = cmd.surface ? stage_ready : pt_beat_ready;
  assign beat_go = beat_valid && dispatch_ready;
  assign skid_pop = beat_go;
  assign cmd_pop = beat_go && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      position_q <= '0;
      left_q     <= '0;
    end else if (beat_go) begin
      started_q  <= !beat_last;
      position_q <= position_next;
      left_q     <= left - 1'b1;
    end
  end

  // FILL STAGE
  logic stage_valid_q;
  logic stage_skip_q;
  logic stage_last_q;
  logic stage_err_q;
  logic stage_wrap_q;
  logic [SLV_ID_W-1:0] stage_id_q;
  skf_key_t stage_key_q;
  skf_key_t stage_pin_lo_q;
  skf_key_t stage_pin_hi_q;
  skf_sb_fmt_t stage_sb_fmt_q;
  logic [BEAT_W-1:0] stage_row_q;
  logic [DATA_W-1:0] stage_data_q;
  logic [STRB_W-1:0] stage_strb_q;
  logic stage_done;
  logic stage_load;
  logic fill_ready;

  assign stage_done  = stage_valid_q && (stage_skip_q || fill_ready);
  assign stage_ready = !stage_valid_q || stage_done;
  assign stage_load  = beat_go && cmd.surface;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_skip_q   <= 1'b0;
      stage_last_q   <= 1'b0;
      stage_err_q    <= 1'b0;
      stage_wrap_q   <= 1'b0;
      stage_id_q     <= '0;
      stage_key_q    <= '0;
      stage_pin_lo_q <= '0;
      stage_pin_hi_q <= '0;
      stage_sb_fmt_q <= '0;
      stage_row_q    <= '0;
      stage_strb_q   <= '0;
    end else if (stage_load) begin
      stage_valid_q       <= 1'b1;
      stage_skip_q        <= cmd.err || (beat_strb == '0);
      stage_last_q        <= beat_last;
      stage_err_q         <= cmd.err;
      stage_wrap_q        <= (cmd.ax.burst == BURST_WRAP);
      stage_id_q          <= cmd.ax.id;
      stage_key_q.surf    <= cmd.surf;
      stage_key_q.sb      <= SB_IDX_W'(position >> cmd_shift);
      stage_pin_lo_q.surf <= cmd.surf;
      stage_pin_lo_q.sb   <= cmd.pin_lo;
      stage_pin_hi_q.surf <= cmd.surf;
      stage_pin_hi_q.sb   <= cmd.pin_hi;
      stage_sb_fmt_q      <= cmd.sb_fmt;
      stage_row_q         <= BEAT_W'(position >> BEAT_SHIFT) & BEAT_W'(sb_beats(cmd.sb_fmt) - 1'b1);
      stage_strb_q        <= beat_strb;
    end else if (stage_done) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) stage_data_q <= skid.data;
  end

  // WRAP PIN
  // A WRAP burst in 256-byte SBs (R8 or a Y8 plane) can return to the SB it started in, so both
  // SBs of its window stay open until its last beat.
  logic pin_q;
  skf_key_t pin_lo_q;
  skf_key_t pin_hi_q;
  logic pin_valid;
  skf_key_t pin_lo;
  skf_key_t pin_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q    <= 1'b0;
      pin_lo_q <= '0;
      pin_hi_q <= '0;
    end else if (stage_done) begin
      pin_q    <= stage_wrap_q && !stage_last_q && !stage_err_q;
      pin_lo_q <= stage_pin_lo_q;
      pin_hi_q <= stage_pin_hi_q;
    end
  end

  assign pin_valid = pin_q || (stage_valid_q && stage_wrap_q && !stage_last_q && !stage_err_q);
  assign pin_lo = (stage_valid_q && stage_wrap_q) ? stage_pin_lo_q : pin_lo_q;
  assign pin_hi = (stage_valid_q && stage_wrap_q) ? stage_pin_hi_q : pin_hi_q;

  // ASSEMBLY BUFFERS
  logic front_busy;
  logic ab_idle;

  assign front_busy = (w_expect_q != '0) || skid_valid || cmd_valid || stage_valid_q;

  skf_ab_ctrl #(
      .Cfg(Cfg)
  ) u_ab_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .fill_valid_i          (stage_valid_q && !stage_skip_q),
      .fill_key_i            (stage_key_q),
      .fill_sb_fmt_i         (stage_sb_fmt_q),
      .fill_row_i            (stage_row_q),
      .fill_data_i           (stage_data_q),
      .fill_strb_i           (stage_strb_q),
      .fill_ready_o          (fill_ready),
      .pin_valid_i           (pin_valid),
      .pin_lo_i              (pin_lo),
      .pin_hi_i              (pin_hi),
      .front_busy_i          (front_busy),
      .close_req_i           (close_req_i),
      .close_req_valid_i     (close_req_valid_i),
      .close_all_i           (close_all_i),
      .ce_valid_i            (ce_valid_i),
      .ce_key_i              (ce_key_i),
      .ab_busy_o             (ab_busy_o),
      .ab_key_o              (ab_key_o),
      .ab_free_o             (ab_free_o),
      .ab_alloc_o            (ab_alloc_o),
      .ab_alloc_valid_o      (ab_alloc_valid_o),
      .prefetch_start_o      (prefetch_start_o),
      .prefetch_start_valid_o(prefetch_start_valid_o),
      .ab_close_o            (ab_close_o),
      .ab_close_valid_o      (ab_close_valid_o),
      .enc_beat_o            (enc_beat_o),
      .enc_beat_valid_o      (enc_beat_valid_o),
      .enc_beat_ready_i      (enc_beat_ready_i),
      .enc_write_i           (enc_write_i),
      .enc_write_valid_i     (enc_write_valid_i),
      .dec_write_i           (dec_write_i),
      .dec_write_valid_i     (dec_write_valid_i),
      .ab_read_i             (ab_read_i),
      .ab_read_valid_i       (ab_read_valid_i),
      .ab_read_data_o        (ab_read_data_o),
      .ab_release_i          (ab_release_i),
      .ab_release_valid_i    (ab_release_valid_i),
      .idle_o                (ab_idle)
  );

  // PASS-THROUGH
  skf_axi_slv_b_t pt_b;
  logic pt_b_valid;
  logic pt_b_pop;
  logic pt_idle;

  skf_wr_front_pt #(
      .Cfg(Cfg)
  ) u_pt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid && !cmd.surface),
      .beat_i       (skid),
      .beat_first_i (beat_first),
      .beat_last_i  (beat_last),
      .burst_i      (cmd.ax),
      .beat_ready_o (pt_beat_ready),
      .pt_aw_o      (pt_aw_o),
      .pt_aw_valid_o(pt_aw_valid_o),
      .pt_aw_ready_i(pt_aw_ready_i),
      .pt_w_o       (pt_w_o),
      .pt_w_valid_o (pt_w_valid_o),
      .pt_w_ready_i (pt_w_ready_i),
      .pt_b_i       (pt_b_i),
      .pt_b_valid_i (pt_b_valid_i),
      .pt_b_ready_o (pt_b_ready_o),
      .b_o          (pt_b),
      .b_valid_o    (pt_b_valid),
      .b_pop_i      (pt_b_pop),
      .idle_o       (pt_idle)
  );

  // POSTED B
  // Room is reserved by the burst limit, so the B of a surface burst never stalls its last beat.
  skf_axi_slv_b_t surf_b_in;
  skf_axi_slv_b_t surf_b;
  logic surf_b_push;
  logic surf_b_in_ready;
  logic surf_b_valid;
  logic surf_b_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Fill level not needed, room is guaranteed by the burst limit.
  logic [BurstW-1:0] surf_b_count;
  // verilator lint_on UNUSEDSIGNAL

  assign surf_b_push = stage_done && stage_last_q;
  assign surf_b_in.id = stage_id_q;
  assign surf_b_in.resp = stage_err_q ? RESP_SLVERR : RESP_OKAY;

  skf_fifo #(
      .data_t(skf_axi_slv_b_t),
      .Depth (MaxBursts)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (surf_b_in),
      .in_valid_i (surf_b_push),
      .in_ready_o (surf_b_in_ready),
      .out_data_o (surf_b),
      .out_valid_o(surf_b_valid),
      .out_ready_i(surf_b_pop),
      .count_o    (surf_b_count)
  );

  // B OUTPUT
  logic b_load;
  logic pick_pt;
  logic prefer_pt_q;

  assign b_load = !b_valid_o || b_ready_i;
  assign pick_pt = pt_b_valid && (prefer_pt_q || !surf_b_valid);
  assign pt_b_pop = b_load && pick_pt;
  assign surf_b_pop = b_load && surf_b_valid && !pick_pt;
  assign b_fire = b_valid_o && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_o   <= 1'b0;
      b_o         <= '0;
      prefer_pt_q <= 1'b0;
    end else if (b_load) begin
      b_valid_o <= pt_b_valid || surf_b_valid;
      if (pick_pt) begin
        b_o         <= pt_b;
        prefer_pt_q <= 1'b0;
      end else if (surf_b_valid) begin
        b_o         <= surf_b;
        prefer_pt_q <= 1'b1;
      end
    end
  end

  // ID BOOKKEEPING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_count_q    <= '0;
      id_surface_q  <= '0;
      outstanding_q <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        logic up;
        logic down;
        up   = cmd_push && (dec_ax.id == SLV_ID_W'(id));
        down = b_fire && (b_o.id == SLV_ID_W'(id));
        if (up && !down) id_count_q[id] <= id_count_q[id] + 1'b1;
        else if (down && !up) id_count_q[id] <= id_count_q[id] - 1'b1;
        if (up) id_surface_q[id] <= dec_hit;
      end
      if (aw_fire && !b_fire) outstanding_q <= outstanding_q + 1'b1;
      else if (b_fire && !aw_fire) outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      illegal_o <= 1'b0;
      idle_o    <= 1'b1;
    end else begin
      illegal_o <= cmd_push && cmd_in.err;
      idle_o    <= (outstanding_q == '0) && ab_idle && pt_idle;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surf_b_push |-> surf_b_in_ready);
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));
  a_b_never_exokay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> b_o.resp != RESP_EXOKAY);
  a_b_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fire |-> id_count_q[b_o.id] != '0 && outstanding_q != '0);
  a_no_aw_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !aw_ready_o);
  a_w_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_expect_q != '0);
  a_burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= BurstW'(MaxBursts));
  a_cmd_surface_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid |-> !$isunknown(cmd.surface));
  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle_o |-> !stage_valid_q && !skid_valid && !cmd_valid);
  a_uv_surface :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid && cmd.sb_fmt.plane |-> cmd.surface && fmt_video(
      cmd.sb_fmt.format
  ));
`endif

endmodule
