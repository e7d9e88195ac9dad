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
    input logic [skf_pkg::BEAT_W-1:0] burst_first_i,  // first entry beat of a signature burst
    input logic burst_release_i,  // last body burst of its entry
    input logic burst_partial_i,  // tile burst of a partial commit
    input logic [skf_pkg::SB_OFS_W-1:0] burst_tile_offset_i,
    input logic [skf_pkg::SB_OFS_W-1:0] burst_packed_offset_i,
    input logic [skf_pkg::LEN_W-1:0] burst_record_len_i,
    input logic [skf_pkg::LEN_W-1:0] burst_reserve_len_i,
    input logic burst_valid_i,
    output logic burst_ready_o,
    // ring entry write, taken in place of a burst
    input skf_pkg::skf_free_write_t free_wr_i,
    input logic free_wr_valid_i,
    // entry data of the beat being generated
    output skf_pkg::skf_wr_beat_t beat_o,
    input logic [skf_pkg::DATA_W-1:0] beat_data_i,
    input logic [skf_pkg::STRB_W-1:0] beat_strb_i,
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
  localparam int unsigned ByteW = BEAT_SHIFT;  // byte index inside a beat
  localparam int unsigned EdgeW = BEAT_SHIFT + 1;  // byte count 0 to 32 inside a beat
  localparam int unsigned LaneW = $clog2(RING_BEAT_ENTRIES);  // ring entry inside a beat
  localparam logic [MST_ID_W-1:0] FreeWriteId = mst_id(ID_BODY, FREE_WRITE_INDEX);

  typedef logic [AB_IDX_W-1:0] ab_index_t;
  typedef logic [LaneW-1:0] lane_t;

  // Accepted burst with the tile fields of a partial body burst
  typedef struct packed {
    skf_wr_burst_t burst;
    logic [BEAT_W-1:0] first;
    logic release_ab;
    logic partial;
    logic [SB_OFS_W-1:0] tile_offset;
    logic [SB_OFS_W-1:0] packed_offset;
    logic [LEN_W-1:0] record_len;
    logic [LEN_W-1:0] reserve_len;
    logic free;
    lane_t lane;
    logic [BLOCK_OFS_W-1:0] offset;
  } aw_item_t;

  // Slot plan of a queued burst. A slot reads one buffer or entry beat, and every slot but a
  // preload sends one W beat.
  typedef struct packed {
    skf_wr_burst_t burst;
    logic release_ab;
    logic [BEAT_W-1:0] first;  // buffer or entry beat of slot 0
    logic preload;  // slot 0 only loads the low half of the first rotation
    logic [BEAT_W-1:0] slot_end;  // last slot
    logic [BEATS_W-1:0] reads;  // slots that read the buffer
    logic [ByteW-1:0] shift;  // rotation toward higher byte lanes
    logic [ByteW-1:0] head_lo;  // first strobed byte of the first W beat
    logic [EdgeW-1:0] tail_hi;  // strobed bytes of the last W beat
    logic [BEAT_W-1:0] keep_end;  // last slot holding record bytes
    logic [EdgeW-1:0] keep_hi;  // record bytes in that slot
    logic free;  // ring entry write: one beat with the offset word in its lane
    lane_t lane;
    logic [BLOCK_OFS_W-1:0] offset;
    // tile burst and its reservation, read by the assertions only
    logic partial;
    logic [SB_OFS_W-1:0] tile_offset;
    logic [LEN_W-1:0] reserve_len;
  } wr_item_t;

  function automatic logic [STRB_W-1:0] bytes_below(logic [EdgeW-1:0] count);
    logic [STRB_W-1:0] mask;
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[lane] = (EdgeW'(lane) < count);
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] bytes_to_bits(logic [STRB_W-1:0] mask);
    logic [DATA_W-1:0] bits;
    for (int lane = 0; lane < STRB_W; lane++) begin
      bits[8*lane+:8] = {8{mask[lane]}};
    end
    return bits;
  endfunction

  function automatic logic [NumAb-1:0] ab_onehot(ab_index_t ab);
    return NumAb'(1) << ab;
  endfunction

  function automatic logic [STRB_W-1:0] lane_strobe(lane_t lane);
    return STRB_W'({RING_ENTRY_BYTES{1'b1}}) << {lane, 2'b00};
  endfunction

  // AW
  logic aw_valid_q;
  skf_axi_mst_ax_t aw_q;
  aw_item_t aw_item_q;
  logic aw_done;
  logic room;
  logic aw_load;
  skf_wr_burst_t free_burst;
  logic [MST_ID_W-1:0] load_id;
  logic [ADDR_W-1:0] load_addr;

  // SLOT PLAN
  wr_item_t plan;
  logic [ByteW-1:0] plan_head;
  logic [ByteW-1:0] plan_packed_head;
  logic [ByteW-1:0] plan_tail_lane;
  logic [LEN_W:0] plan_keep_end;
  logic [LEN_W:0] plan_read_end;

  // SLOT GENERATION
  wr_item_t queue_head;
  logic queue_valid;
  logic queue_push_ready;
  logic [WriteQueueCountW-1:0] queue_count;
  logic slot_go;
  logic slot_last;
  logic slot_head;
  logic slot_emit;
  logic slot_read;
  logic slot_room;
  logic [BEAT_W-1:0] slot_q;
  logic [BEAT_W-1:0] slot_beat;
  logic [STRB_W-1:0] slot_strb;
  logic [STRB_W-1:0] slot_keep;
  logic [DATA_W-1:0] slot_data;

  // DATA CAPTURE
  logic fetch_valid_q;
  logic fetch_emit_q;
  logic fetch_body_q;
  logic fetch_last_q;
  logic fetch_release_q;
  ab_index_t fetch_ab_q;
  logic [ByteW-1:0] fetch_shift_q;
  logic [STRB_W-1:0] fetch_strb_q;
  logic [STRB_W-1:0] fetch_keep_q;
  logic [DATA_W-1:0] fetch_data_q;

  // ROTATION
  logic align_emit_q;
  logic align_last_q;
  logic [ByteW-1:0] align_shift_q;
  logic [STRB_W-1:0] align_strb_q;
  logic [STRB_W-1:0] align_keep_q;
  logic [DATA_W-1:0] align_cur_q;
  logic [DATA_W-1:0] align_prev_q;
  logic [EdgeW-1:0] align_drop;
  logic [DATA_W-1:0] align_window;
  logic [DATA_W-1:0] align_data;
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

  // AW
  // A burst is taken only when the write queue has room for it behind the AW in flight.
  assign room = ({1'b0, queue_count} + {{WriteQueueCountW{1'b0}}, aw_valid_q}) < WriteQueueLimit;
  assign burst_ready_o = (!aw_valid_q || aw_ready_i) && room;
  assign aw_load = burst_valid_i || free_wr_valid_i;

  // A ring entry write moves like a one-beat header burst with its own ID, data and strobe.
  assign free_burst.entry = '0;
  assign free_burst.ab = '0;
  assign free_burst.kind = WR_HDR;
  assign free_burst.beats = BEATS_W'(1);
  assign load_id = free_wr_valid_i ? FreeWriteId : mst_id(ID_BODY, ID_INDEX_W'(burst_i.entry));
  assign load_addr = free_wr_valid_i ? {free_wr_i.addr[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}} :
      burst_addr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_item_q  <= '0;
    end else if (aw_load) begin
      aw_valid_q              <= 1'b1;
      aw_item_q.burst         <= free_wr_valid_i ? free_burst : burst_i;
      aw_item_q.first         <= free_wr_valid_i ? '0 : burst_first_i;
      aw_item_q.release_ab    <= burst_release_i && !free_wr_valid_i;
      aw_item_q.partial       <= burst_partial_i && !free_wr_valid_i;
      aw_item_q.tile_offset   <= burst_tile_offset_i;
      aw_item_q.packed_offset <= burst_packed_offset_i;
      aw_item_q.record_len    <= burst_record_len_i;
      aw_item_q.reserve_len   <= burst_reserve_len_i;
      aw_item_q.free          <= free_wr_valid_i;
      aw_item_q.lane          <= free_wr_i.addr[BEAT_SHIFT-1:2];
      aw_item_q.offset        <= free_wr_i.offset;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q.id    <= load_id;
      aw_q.addr  <= load_addr;
      aw_q.len   <= 8'(burst_i.beats - 1'b1);
      aw_q.size  <= AxSizeBeat;
      aw_q.burst <= BURST_INCR;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= AxCache;
      aw_q.prot  <= 3'b000;
      aw_q.qos   <= 4'd0;
    end
  end

  // The length of a ring entry write is cleared after the register, because the burst length comes
  // late from the tile burst plan.
  always_comb begin
    aw_o = aw_q;
    if (aw_item_q.free) begin
      aw_o.len = '0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_done = aw_valid_q && aw_ready_i;

  // SLOT PLAN
  // Tile t's record sits at P_t in the buffer and goes to O_t in its region. Buffer beat
  // floor(P_t/32) + s is read in slot s and rotated up by (O_t - P_t) mod 32 bytes over the beat
  // read before it. When the rotation wraps (O_t mod 32 below P_t mod 32), W beat k needs buffer
  // beats k and k + 1, so the burst spends one slot reading beat 0 first.
  assign plan_head = aw_item_q.tile_offset[ByteW-1:0];
  assign plan_packed_head = aw_item_q.packed_offset[ByteW-1:0];
  assign plan_tail_lane = plan_head + aw_item_q.reserve_len[ByteW-1:0] - 1'b1;
  assign plan_keep_end = (LEN_W + 1)'(plan_head) + (LEN_W + 1)'(aw_item_q.record_len) - 1'b1;
  assign plan_read_end = (LEN_W + 1)'(plan_packed_head) + (LEN_W + 1)'(aw_item_q.record_len) - 1'b1;

  always_comb begin
    plan.burst = aw_item_q.burst;
    plan.release_ab = aw_item_q.release_ab;
    plan.partial = aw_item_q.partial;
    plan.tile_offset = aw_item_q.tile_offset;
    plan.reserve_len = aw_item_q.reserve_len;
    plan.first = aw_item_q.first;
    plan.preload = 1'b0;
    plan.slot_end = BEAT_W'(aw_item_q.burst.beats - 1'b1);
    plan.reads = (aw_item_q.burst.kind == WR_BODY) ? aw_item_q.burst.beats : '0;
    plan.shift = '0;
    plan.head_lo = '0;
    plan.tail_hi = EdgeW'(BEAT_BYTES);
    plan.keep_end = BEAT_W'(aw_item_q.burst.beats - 1'b1);
    plan.keep_hi = EdgeW'(BEAT_BYTES);
    plan.free = aw_item_q.free;
    plan.lane = aw_item_q.lane;
    plan.offset = aw_item_q.offset;
    if (aw_item_q.partial) begin
      plan.first = aw_item_q.packed_offset[SB_OFS_W-1:BEAT_SHIFT];
      plan.preload = (plan_head < plan_packed_head);
      plan.slot_end = BEAT_W'(aw_item_q.burst.beats) - BEAT_W'(!plan.preload);
      plan.reads = BEATS_W'(plan_read_end >> BEAT_SHIFT) + 1'b1;
      plan.shift = plan_head - plan_packed_head;
      plan.head_lo = plan_head;
      plan.tail_hi = {1'b0, plan_tail_lane} + 1'b1;
      plan.keep_end = BEAT_W'(plan_keep_end >> BEAT_SHIFT) + BEAT_W'(plan.preload);
      plan.keep_hi = {1'b0, plan_keep_end[ByteW-1:0]} + 1'b1;
    end
  end

  // WRITE QUEUE
  skf_fifo #(
      .data_t(wr_item_t),
      .Depth (WriteQueueDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (plan),
      .in_valid_i (aw_done),
      .in_ready_o (queue_push_ready),
      .out_data_o (queue_head),
      .out_valid_o(queue_valid),
      .out_ready_i(slot_go && slot_last),
      .count_o    (queue_count)
  );

  // SLOT GENERATION
  // Every slot takes two cycles to the skid FIFO, so buffer reads, whose data comes a cycle
  // late, and signature or header beats from the entry stay in AW order.
  assign slot_room = ({1'b0, skid_count} + {{SkidCountW{1'b0}}, fetch_valid_q} +
                      {{SkidCountW{1'b0}}, align_emit_q}) < SkidLimit;
  assign slot_go = queue_valid && slot_room;
  assign slot_last = (slot_q == queue_head.slot_end);
  assign slot_head = (slot_q == BEAT_W'(queue_head.preload));
  assign slot_emit = !(queue_head.preload && slot_q == '0);
  assign slot_read = (queue_head.burst.kind == WR_BODY) && ({1'b0, slot_q} < queue_head.reads);
  assign slot_beat = queue_head.first + slot_q;
  assign slot_data = queue_head.free ?
      {RING_BEAT_ENTRIES{(8 * RING_ENTRY_BYTES)'(queue_head.offset)}} : beat_data_i;

  always_comb begin
    if (queue_head.free) begin
      slot_strb = lane_strobe(queue_head.lane);
    end else if (queue_head.burst.kind == WR_SIG) begin
      slot_strb = beat_strb_i;
    end else begin
      slot_strb = '1;
    end
    if (slot_head) begin
      slot_strb &= ~bytes_below(EdgeW'(queue_head.head_lo));
    end
    if (slot_last) begin
      slot_strb &= bytes_below(queue_head.tail_hi);
    end
    if (slot_q < queue_head.keep_end) begin
      slot_keep = '1;
    end else if (slot_q == queue_head.keep_end) begin
      slot_keep = bytes_below(queue_head.keep_hi);
    end else begin
      slot_keep = '0;
    end
  end

  assign beat_o.entry = queue_head.burst.entry;
  assign beat_o.kind = queue_head.burst.kind;
  assign beat_o.beat = slot_beat;

  assign ab_read_valid_o = slot_go && slot_read;
  assign ab_read_o.ab = queue_head.burst.ab;
  assign ab_read_o.beat = slot_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q          <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_emit_q    <= 1'b0;
      fetch_body_q    <= 1'b0;
      fetch_last_q    <= 1'b0;
      fetch_release_q <= 1'b0;
      fetch_ab_q      <= '0;
    end else begin
      if (slot_go) begin
        slot_q <= slot_last ? '0 : slot_q + 1'b1;
      end
      fetch_valid_q   <= slot_go;
      fetch_emit_q    <= slot_go && slot_emit;
      fetch_body_q    <= (queue_head.burst.kind == WR_BODY);
      fetch_last_q    <= slot_last;
      fetch_release_q <= slot_go && slot_last && queue_head.release_ab;
      fetch_ab_q      <= queue_head.burst.ab;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_go) begin
      fetch_data_q  <= slot_data;
      fetch_shift_q <= queue_head.shift;
      fetch_strb_q  <= slot_strb;
      fetch_keep_q  <= slot_keep & slot_strb;
    end
  end

  // DATA CAPTURE
  // Buffer data is registered as it arrives and the beat before it moves down, so the rotation
  // has a stage of its own. A slot that reads nothing captures bytes that its masks drop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_emit_q <= 1'b0;
      align_last_q <= 1'b0;
    end else begin
      align_emit_q <= fetch_emit_q;
      align_last_q <= fetch_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      align_cur_q   <= fetch_body_q ? ab_read_data_i : fetch_data_q;
      align_prev_q  <= align_cur_q;
      align_shift_q <= fetch_shift_q;
      align_strb_q  <= fetch_strb_q;
      align_keep_q  <= fetch_keep_q;
    end
  end

  // ROTATION
  assign align_drop   = EdgeW'(BEAT_BYTES) - EdgeW'(align_shift_q);
  assign align_window = DATA_W'({align_cur_q, align_prev_q} >> {align_drop, 3'b000});
  assign align_data   = align_window & bytes_to_bits(align_keep_q);

  assign skid_in.data = align_data;
  assign skid_in.strb = align_strb_q;
  assign skid_in.last = align_last_q;

  // SKID FIFO
  skf_fifo #(
      .data_t(skf_axi_w_t),
      .Depth (SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (skid_in),
      .in_valid_i (align_emit_q),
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
  // Commit bursts are done once their entries retire, but a ring entry write is tracked here.
  assign idle_o = (release_pend_q == '0) && !ab_release_valid_q && !aw_valid_q && !queue_valid &&
      !fetch_valid_q && !align_emit_q && (skid_count == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [7:0] w_bursts_q;  // burst queued, last W beat not yet sent
  logic fetch_partial_q;
  logic align_partial_q;
  logic [SB_OFS_W-1:0] fetch_beat_addr_q;  // region byte address of the W beat
  logic [SB_OFS_W-1:0] align_beat_addr_q;
  logic [SB_OFS_W:0] fetch_lo_q;
  logic [SB_OFS_W:0] fetch_hi_q;
  logic [SB_OFS_W:0] align_lo_q;
  logic [SB_OFS_W:0] align_hi_q;
  logic [STRB_W-1:0] align_expect_strb;
  logic [BEAT_W:0] queue_beats;
  logic fetch_free_q;
  logic align_free_q;
  logic [DATA_W-1:0] align_free_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_bursts_q <= '0;
    end else begin
      w_bursts_q <= w_bursts_q + 8'(aw_done) - 8'(w_valid_o && w_ready_i && w_o.last);
    end
  end

  // Reservation [O_t, O_t + R_t) and beat address of each partial body beat
  always_ff @(posedge clk_i) begin
    fetch_free_q <= queue_head.free;
    fetch_partial_q <= queue_head.partial && queue_head.burst.kind == WR_BODY;
    fetch_beat_addr_q <= {queue_head.tile_offset[SB_OFS_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}} +
        (SB_OFS_W'(slot_q - BEAT_W'(queue_head.preload)) << BEAT_SHIFT);
    fetch_lo_q <= {1'b0, queue_head.tile_offset};
    fetch_hi_q <= {1'b0, queue_head.tile_offset} + (SB_OFS_W + 1)'(queue_head.reserve_len);
    if (fetch_valid_q) begin
      align_free_q      <= fetch_free_q;
      align_partial_q   <= fetch_partial_q;
      align_beat_addr_q <= fetch_beat_addr_q;
      align_lo_q        <= fetch_lo_q;
      align_hi_q        <= fetch_hi_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      align_expect_strb[lane] = ({1'b0, align_beat_addr_q} + (SB_OFS_W + 1)'(lane) >= align_lo_q) &&
          ({1'b0, align_beat_addr_q} + (SB_OFS_W + 1)'(lane) < align_hi_q);
    end
  end

  assign queue_beats = {1'b0, queue_head.slot_end} + 1'b1 - (BEAT_W + 1)'(queue_head.preload);
  assign align_free_data = align_data & ~bytes_to_bits(align_strb_q);

  a_release_set_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_pend_q & release_set) == '0);
  a_release_sources_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_release_q |-> !release_i[fetch_ab_q]);
  a_burst_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> burst_ready_o);
  a_burst_or_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(burst_valid_i && free_wr_valid_i));
  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_done |-> queue_push_ready);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_emit_q |-> skid_push_ready);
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
  // W beats of a queued burst equal its AWLEN + 1, and a partial burst reads no more than it sends
  a_slot_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_valid |-> queue_beats == (BEAT_W + 1)'(queue_head.burst.beats) &&
                   queue_head.reads <= BEATS_W'(queue_head.slot_end) + 1'b1 &&
                   (queue_head.keep_end <= queue_head.slot_end));
  a_partial_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   align_emit_q && align_partial_q |-> align_strb_q == align_expect_strb);
  a_free_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && aw_o.id == FreeWriteId |-> aw_o.len == 8'd0 &&
                   aw_o.addr[BEAT_SHIFT-1:0] == '0 && aw_o.size == AxSizeBeat &&
                   aw_o.burst == BURST_INCR);
  a_free_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_valid && queue_head.free |-> queue_head.slot_end == '0 &&
                   queue_head.reads == '0 && !queue_head.release_ab && !queue_head.partial);
  a_free_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   align_emit_q && align_free_q |-> align_last_q && $countones(
      align_strb_q
  ) == RING_ENTRY_BYTES && (align_strb_q & (align_strb_q << RING_ENTRY_BYTES)) == '0 &&
      align_free_data == '0);
  a_partial_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   align_emit_q |-> (align_keep_q & ~align_strb_q) == '0);
`endif

endmodule
