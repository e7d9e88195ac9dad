// Texture return buffer: window slots decoded under a tile mask, and the per-ID return of the pieces.
module skf_tex_buf #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                    [skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output logic                                            idle_o,
    // pieces from the read front
    input  skf_pkg::skf_piece_t                             piece_i,
    input  logic                                            piece_valid_i,
    output logic                                            piece_ready_o,
    output logic                    [skf_pkg::SLV_ID_W-1:0] burst_done_id_o,
    output logic                                            burst_done_valid_o,
    // header lookups
    output skf_pkg::skf_lookup_t                            lookup_o,
    output logic                                            lookup_valid_o,
    input  logic                                            lookup_ready_i,
    // decoded beats
    input  skf_pkg::skf_dec_write_t                         dec_write_i,
    input  logic                                            dec_write_valid_i,
    // pass-through read data (class PT)
    input  skf_pkg::skf_axi_mst_r_t                         pt_r_i,
    input  logic                                            pt_r_valid_i,
    output logic                                            pt_pop_o,
    // slave read data
    output skf_pkg::skf_axi_slv_r_t                         r_o,
    output logic                                            r_valid_o,
    input  logic                                            r_ready_i,
    // write path state for stale slots
    input  logic                    [            NumAb-1:0] ab_busy_i,
    input  skf_pkg::skf_key_t       [            NumAb-1:0] ab_key_i,
    input  skf_pkg::skf_ab_event_t                          ab_alloc_i,
    input  logic                                            ab_alloc_valid_i,
    input  logic                    [        NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t       [        NumCommit-1:0] ce_key_i,
    // write after read
    input  skf_pkg::skf_key_t                               war_key_i,
    input  logic                                            war_key_valid_i,
    output logic                                            war_busy_o
);

  import skf_pkg::*;

  localparam int unsigned NumSlot = cfg_field(Cfg, CfgNumSlot);
  localparam int unsigned NumEntry = cfg_field(Cfg, CfgPieceQueue);
  localparam int unsigned CountW = $clog2(NumEntry + 1);
  localparam int unsigned SlotW = $clog2(NumSlot);
  localparam int unsigned RowW = WINDOW_SHIFT - BEAT_SHIFT;
  localparam int unsigned RamDepth = NumSlot * WINDOW_BEATS;

  typedef struct packed {
    skf_key_t key;
    logic [WINDOW_IDX_W-1:0] window;
    logic [NUM_TILES-1:0] mask;  // tiles decoded into the slot
  } tag_t;

  // A slot serves a piece of its window whose tiles it has all decoded.
  function automatic logic covers(tag_t slot, tag_t piece);
    return (slot.key == piece.key) && (slot.window == piece.window) &&
        ((piece.mask & ~slot.mask) == '0);
  endfunction

  // SLOT STATE
  logic [NumSlot-1:0] slot_valid_q;
  logic [NumSlot-1:0] slot_stale_q;
  logic [NumSlot-1:0] slot_done_q;  // decoder job finished
  logic [NumSlot-1:0] slot_err_q;
  tag_t [NumSlot-1:0] slot_tag_q;
  logic [NumSlot-1:0][CountW-1:0] slot_attach_q;
  logic [NumSlot-1:0][WINDOW_BEATS-1:0] slot_written_q;  // rows the decoder has written
  logic [NumSlot-1:0][NumSlot-1:0] slot_older_q;  // [i][j] set: i used less recently than j

  // INTAKE
  // The tag compare over every slot runs as the piece enters a register of its own, so the slot
  // choice starts from flops. Tags change only when the registered piece allocates, and that
  // slot's compare is taken against the new tag. Stale, erroneous and flushed slots are masked
  // out live.
  logic intake_valid_q;
  skf_piece_t intake_q;
  logic [NumSlot-1:0] intake_hit_q;
  logic intake_surface;
  logic intake_take;
  logic intake_load;
  logic return_ready;
  logic slot_take;
  logic take_alloc;
  skf_rd_slot_pick_t slot_pick;
  logic [SLOT_IDX_W-1:0] lru_slot;
  tag_t intake_tag;
  tag_t incoming_tag;
  logic [NumSlot-1:0] incoming_hit;

  assign intake_surface = !intake_q.pt && !intake_q.err;
  assign intake_take = intake_valid_q && return_ready;
  assign piece_ready_o = !intake_valid_q || intake_take;
  assign intake_load = piece_valid_i && piece_ready_o;
  assign intake_tag.key = intake_q.key;
  assign intake_tag.window = intake_q.offset[SB_OFS_W-1:WINDOW_SHIFT];
  assign intake_tag.mask = intake_q.tile_mask;
  assign incoming_tag.key = piece_i.key;
  assign incoming_tag.window = piece_i.offset[SB_OFS_W-1:WINDOW_SHIFT];
  assign incoming_tag.mask = piece_i.tile_mask;

  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      if (take_alloc && (lru_slot == SLOT_IDX_W'(s))) begin
        incoming_hit[s] = covers(intake_tag, incoming_tag);
      end else begin
        incoming_hit[s] = covers(slot_tag_q[s], incoming_tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
      intake_q <= '0;
      intake_hit_q <= '0;
    end else begin
      if (intake_load) begin
        intake_valid_q <= 1'b1;
        intake_q <= piece_i;
        intake_hit_q <= incoming_hit;
      end else if (intake_take) begin
        intake_valid_q <= 1'b0;
      end
    end
  end

  // HIT AND LRU CHOICE
  logic [NumSlot-1:0] slot_hit;
  logic [NumSlot-1:0] slot_free;
  logic [NumSlot-1:0] slot_lru;
  logic [SLOT_IDX_W-1:0] hit_slot;
  logic write_in_flight;

  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      slot_hit[s]  = intake_hit_q[s] && slot_valid_q[s] && !slot_stale_q[s] && !slot_err_q[s];
      slot_free[s] = (slot_attach_q[s] == '0) && slot_done_q[s];
    end
    for (int s = 0; s < NumSlot; s++) begin
      slot_lru[s] = slot_free[s] && ((slot_free & ~slot_older_q[s] & ~(NumSlot'(1) << s)) == '0);
    end
    hit_slot = '0;
    lru_slot = '0;
    for (int s = NumSlot - 1; s >= 0; s--) begin
      if (slot_hit[s]) hit_slot = SLOT_IDX_W'(s);
      if (slot_lru[s]) lru_slot = SLOT_IDX_W'(s);
    end
  end

  assign slot_pick.hit = |slot_hit;
  assign slot_pick.free = |slot_free;
  assign slot_pick.slot = slot_pick.hit ? hit_slot : lru_slot;
  assign take_alloc = slot_take && !slot_pick.hit;

  // A slot filled while a write of its key is in flight may hold the old image, so it starts
  // stale and serves only the pieces attached to it.
  always_comb begin
    write_in_flight = ab_alloc_valid_i && (ab_alloc_i.key == intake_q.key);
    for (int a = 0; a < NumAb; a++) begin
      if (ab_busy_i[a] && (ab_key_i[a] == intake_q.key)) write_in_flight = 1'b1;
    end
    for (int c = 0; c < NumCommit; c++) begin
      if (ce_valid_i[c] && (ce_key_i[c] == intake_q.key)) write_in_flight = 1'b1;
    end
  end

  // RETURN
  logic detach;
  logic [SLOT_IDX_W-1:0] detach_slot;
  logic [SLOT_IDX_W-1:0] beat_slot;
  logic [BEAT_W-1:0] beat_row;
  logic [WINDOW_BEATS-1:0] beat_slot_written;
  logic beat_written;
  logic beat_err;
  skf_rd_slot_read_t slot_read;
  logic slot_read_valid;
  logic [DATA_W-1:0] slot_rdata;
  logic return_idle;

  skf_rd_return #(
      .Cfg(Cfg)
  ) u_return (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .idle_o            (return_idle),
      .piece_i           (intake_q),
      .piece_valid_i     (intake_valid_q),
      .piece_ready_o     (return_ready),
      .burst_done_id_o   (burst_done_id_o),
      .burst_done_valid_o(burst_done_valid_o),
      .pick_i            (slot_pick),
      .take_o            (slot_take),
      .detach_o          (detach),
      .detach_slot_o     (detach_slot),
      .beat_slot_o       (beat_slot),
      .beat_row_o        (beat_row),
      .beat_written_i    (beat_written),
      .beat_err_i        (beat_err),
      .slot_read_o       (slot_read),
      .slot_read_valid_o (slot_read_valid),
      .slot_read_data_i  (slot_rdata),
      .pt_r_i            (pt_r_i),
      .pt_r_valid_i      (pt_r_valid_i),
      .pt_pop_o          (pt_pop_o),
      .r_o               (r_o),
      .r_valid_o         (r_valid_o),
      .r_ready_i         (r_ready_i)
  );

  assign beat_slot_written = slot_written_q[beat_slot[SlotW-1:0]];
  assign beat_written = beat_slot_written[beat_row[RowW-1:0]];
  assign beat_err = slot_err_q[beat_slot[SlotW-1:0]];

  // HEADER LOOKUPS
  skf_lookup_t lookup_push;
  logic lookup_room;
  logic [$clog2(NumSlot+1)-1:0] lookup_count;

  always_comb begin
    lookup_push           = '0;
    lookup_push.slot      = lru_slot;
    lookup_push.key       = intake_q.key;
    lookup_push.sb_fmt    = intake_q.sb_fmt;
    lookup_push.tile_mask = intake_q.tile_mask;
  end

  skf_fifo #(
      .data_t(skf_lookup_t),
      .Depth (NumSlot)
  ) u_lookup_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (lookup_push),
      .in_valid_i (take_alloc),
      .in_ready_o (lookup_room),
      .out_data_o (lookup_o),
      .out_valid_o(lookup_valid_o),
      .out_ready_i(lookup_ready_i),
      .count_o    (lookup_count)
  );

  // LEAST RECENTLY USED ORDER
  logic [NumSlot-1:0][NumSlot-1:0] older_next;

  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      older_next[s] = slot_older_q[s];
      if (slot_take) begin
        if (slot_pick.slot == SLOT_IDX_W'(s)) older_next[s] = '0;
        else older_next[s] = slot_older_q[s] | (NumSlot'(1) << slot_pick.slot);
      end
    end
  end

  // SLOT TAGS
  logic dec_slot_write;
  logic [SlotW-1:0] dec_slot;
  logic [RowW-1:0] dec_row;
  logic [WINDOW_BEATS-1:0] dec_row_bit;

  assign dec_slot_write = dec_write_valid_i && !dec_write_i.to_ab;
  assign dec_slot = dec_write_i.dest[SlotW-1:0];
  assign dec_row = dec_write_i.beat[RowW-1:0];
  assign dec_row_bit = WINDOW_BEATS'(1) << dec_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      slot_stale_q   <= '0;
      slot_done_q    <= '1;
      slot_err_q     <= '0;
      slot_tag_q     <= '0;
      slot_attach_q  <= '0;
      slot_written_q <= '0;
      for (int s = 0; s < NumSlot; s++) begin
        slot_older_q[s] <= ~((NumSlot'(1) << (s + 1)) - 1'b1);
      end
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (ab_alloc_valid_i && slot_valid_q[s] && (slot_tag_q[s].key == ab_alloc_i.key)) begin
          slot_stale_q[s] <= 1'b1;
        end
        if (flush_i && flush_mask_i[slot_tag_q[s].key.surf]) begin
          slot_valid_q[s] <= 1'b0;
          slot_stale_q[s] <= 1'b0;
        end

        if (dec_slot_write && (dec_slot == SlotW'(s))) begin
          slot_written_q[s] <= slot_written_q[s] | dec_row_bit;
          if (dec_write_i.err) slot_err_q[s] <= 1'b1;
          if (dec_write_i.last) slot_done_q[s] <= 1'b1;
        end

        if (slot_take && (slot_pick.slot == SLOT_IDX_W'(s))) begin
          if (!(detach && (detach_slot == SLOT_IDX_W'(s)))) begin
            slot_attach_q[s] <= slot_attach_q[s] + 1'b1;
          end
        end else if (detach && (detach_slot == SLOT_IDX_W'(s))) begin
          slot_attach_q[s] <= slot_attach_q[s] - 1'b1;
        end

        if (take_alloc && (lru_slot == SLOT_IDX_W'(s))) begin
          slot_valid_q[s]   <= 1'b1;
          slot_stale_q[s]   <= write_in_flight;
          slot_tag_q[s]     <= intake_tag;
          slot_done_q[s]    <= 1'b0;
          slot_err_q[s]     <= 1'b0;
          slot_written_q[s] <= '0;
        end
      end

      slot_older_q <= older_next;
    end
  end

  // SLOT RAM
  // Row r of slot s holds beat r of the slot's window.
  skf_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (dec_slot_write),
      .wr_addr_i({dec_slot, dec_row}),
      .wr_data_i(dec_write_i.data),
      .wr_strb_i('1),
      .rd_en_i  (slot_read_valid),
      .rd_addr_i({slot_read.slot[SlotW-1:0], slot_read.row[RowW-1:0]}),
      .rd_data_o(slot_rdata)
  );

  // WRITE AFTER READ
  // A slot whose job has not finished stands for every piece attached to it and for its own
  // header and body fetch. The piece in the intake register has left the front and holds no
  // slot yet, so it counts on its own.
  logic war_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_busy_q <= 1'b0;
    end else begin
      war_busy_q <= war_key_valid_i && intake_valid_q && intake_surface &&
          (intake_q.key == war_key_i);
      for (int s = 0; s < NumSlot; s++) begin
        if (war_key_valid_i && slot_valid_q[s] && !slot_done_q[s] &&
            (slot_tag_q[s].key == war_key_i)) begin
          war_busy_q <= 1'b1;
        end
      end
    end
  end

  assign war_busy_o = war_busy_q;

  // IDLE
  assign idle_o = return_idle && !intake_valid_q && (slot_done_q == '1) && !lookup_valid_o;

  // fields the buffer does not use
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{ab_alloc_i.ab, ab_alloc_i.sb_fmt, lookup_room, lookup_count,
                       dec_write_i.dest, dec_write_i.beat, slot_read.slot, slot_read.row,
                       beat_slot, beat_row, detach_slot};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [NumSlot-1:0] live_cover;
  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      live_cover[s] = slot_valid_q[s] && !slot_stale_q[s] && !slot_err_q[s] &&
          covers(slot_tag_q[s], intake_tag);
    end
  end

  // no interleaving of bursts on R
  logic r_open_q;
  logic [SLV_ID_W-1:0] r_open_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_open_q <= 1'b0;
      r_open_id_q <= '0;
    end else if (r_valid_o && r_ready_i) begin
      r_open_q <= !r_o.last;
      r_open_id_q <= r_o.id;
    end
  end

  a_piece_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   piece_valid_i && !piece_ready_o |=> piece_valid_i && $stable(
      piece_i
  ));
  a_piece_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   piece_valid_i && !piece_i.pt && !piece_i.err |-> piece_i.tile_mask != '0);
  a_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_valid_q && intake_surface |-> slot_hit == live_cover);
  a_no_stale_attach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_take && slot_pick.hit |-> slot_valid_q[slot_pick.slot[SlotW-1:0]] &&
                   !slot_stale_q[slot_pick.slot[SlotW-1:0]] &&
                   !slot_err_q[slot_pick.slot[SlotW-1:0]]);
  a_one_job_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_alloc |-> (slot_attach_q[lru_slot[SlotW-1:0]] == '0) &&
                   slot_done_q[lru_slot[SlotW-1:0]]);
  a_lookup_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_alloc |-> lookup_room);
  a_take_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_take |-> slot_pick.hit || slot_pick.free);
  a_dec_write_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> slot_valid_q[dec_slot] && !slot_done_q[dec_slot]);
  a_dec_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> !slot_written_q[dec_slot][dec_row]);
  a_dec_write_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |->
                   dec_write_i.beat[BEAT_W-1:RowW] == slot_tag_q[dec_slot].window);
  a_dec_no_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_write_valid_i |-> !dec_write_i.to_ab);
  a_read_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_read_valid |->
                   slot_read.row[BEAT_W-1:RowW] == slot_tag_q[slot_read.slot[SlotW-1:0]].window);
  a_attach_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detach |-> slot_attach_q[detach_slot[SlotW-1:0]] != '0);
  a_r_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && r_open_q |-> r_o.id == r_open_id_q);
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);
  a_slot_count :
  assert property (@(posedge clk_i) (NumSlot == 2 ** SlotW) && (SlotW <= SLOT_IDX_W));
  a_piece_table :
  assert property (@(posedge clk_i) NumEntry >= NumSlot);
`endif

endmodule
