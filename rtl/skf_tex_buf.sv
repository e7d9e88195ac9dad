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
  logic [NumSlot-1:0] slot_valid;
  logic [NumSlot-1:0] slot_stale;
  logic [NumSlot-1:0] slot_done;  // decoder job finished
  logic [NumSlot-1:0] slot_err;
  skf_key_t [NumSlot-1:0] slot_key;
  logic [NumSlot-1:0][WINDOW_IDX_W-1:0] slot_window_q;
  logic [NumSlot-1:0][NUM_TILES-1:0] slot_mask_q;
  tag_t [NumSlot-1:0] slot_tag;
  logic [NumSlot-1:0][WINDOW_BEATS-1:0] slot_written_q;  // rows the decoder has written

  for (genvar s = 0; s < NumSlot; s++) begin : g_slot_tag
    assign slot_tag[s] = {slot_key[s], slot_window_q[s], slot_mask_q[s]};
  end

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
  logic [SLOT_IDX_W-1:0] alloc_slot;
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
      if (take_alloc && (alloc_slot == SLOT_IDX_W'(s))) begin
        incoming_hit[s] = covers(intake_tag, incoming_tag);
      end else begin
        incoming_hit[s] = covers(slot_tag[s], incoming_tag);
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
  assign beat_err = slot_err[beat_slot[SlotW-1:0]];

  // SLOT CONTROL
  // Slots in error take no hits, so a later read of their window looks it up again.
  logic [NumSlot-1:0] slot_match;
  logic dec_slot_write;
  logic [SlotW-1:0] dec_slot;
  logic [RowW-1:0] dec_row;
  logic [WINDOW_BEATS-1:0] dec_row_bit;
  logic war_intake;
  logic slot_idle;

  assign slot_match = intake_hit_q & ~slot_err;
  assign dec_slot_write = dec_write_valid_i && !dec_write_i.to_ab;
  assign dec_slot = dec_write_i.dest[SlotW-1:0];
  assign dec_row = dec_write_i.beat[RowW-1:0];
  assign dec_row_bit = WINDOW_BEATS'(1) << dec_row;

  // The piece in the intake register has left the front and holds no slot yet, so it counts as
  // a reader on its own.
  assign war_intake = war_key_valid_i && intake_valid_q && intake_surface &&
      (intake_q.key == war_key_i);

  skf_rd_slot_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .flush_mask_i    (flush_mask_i),
      .idle_o          (slot_idle),
      .key_i           (intake_q.key),
      .sb_fmt_i        (intake_q.sb_fmt),
      .tile_mask_i     (intake_q.tile_mask),
      .match_i         (slot_match),
      .take_i          (slot_take),
      .pick_o          (slot_pick),
      .alloc_o         (take_alloc),
      .alloc_slot_o    (alloc_slot),
      .detach_i        (detach),
      .detach_slot_i   (detach_slot),
      .lookup_o        (lookup_o),
      .lookup_valid_o  (lookup_valid_o),
      .lookup_ready_i  (lookup_ready_i),
      .write_valid_i   (dec_slot_write),
      .write_slot_i    (SLOT_IDX_W'(dec_slot)),
      .write_err_i     (dec_write_i.err),
      .write_last_i    (dec_write_i.last),
      .slot_valid_o    (slot_valid),
      .slot_stale_o    (slot_stale),
      .slot_done_o     (slot_done),
      .slot_err_o      (slot_err),
      .slot_key_o      (slot_key),
      .ab_busy_i       (ab_busy_i),
      .ab_key_i        (ab_key_i),
      .ab_alloc_i      (ab_alloc_i),
      .ab_alloc_valid_i(ab_alloc_valid_i),
      .ce_valid_i      (ce_valid_i),
      .ce_key_i        (ce_key_i),
      .war_key_i       (war_key_i),
      .war_key_valid_i (war_key_valid_i),
      .war_intake_i    (war_intake),
      .war_busy_o      (war_busy_o)
  );

  // SLOT TAGS AND WRITTEN ROWS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_window_q  <= '0;
      slot_mask_q    <= '0;
      slot_written_q <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (dec_slot_write && (dec_slot == SlotW'(s))) begin
          slot_written_q[s] <= slot_written_q[s] | dec_row_bit;
        end
        if (take_alloc && (alloc_slot == SLOT_IDX_W'(s))) begin
          slot_window_q[s]  <= intake_tag.window;
          slot_mask_q[s]    <= intake_tag.mask;
          slot_written_q[s] <= '0;
        end
      end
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

  // IDLE
  assign idle_o = return_idle && !intake_valid_q && slot_idle;

  // fields the buffer does not use
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{dec_write_i.dest, dec_write_i.beat, slot_read.slot, slot_read.row, beat_slot,
                       beat_row, detach_slot, slot_done};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [NumSlot-1:0] live_cover;
  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      live_cover[s] = slot_valid[s] && !slot_stale[s] && !slot_err[s] &&
          covers(slot_tag[s], intake_tag);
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
                   intake_valid_q && intake_surface |->
                   (slot_match & slot_valid & ~slot_stale) == live_cover);
  a_no_stale_attach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_take && slot_pick.hit |-> slot_valid[slot_pick.slot[SlotW-1:0]] &&
                   !slot_stale[slot_pick.slot[SlotW-1:0]] &&
                   !slot_err[slot_pick.slot[SlotW-1:0]]);
  a_dec_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> !slot_written_q[dec_slot][dec_row]);
  a_dec_write_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |->
                   dec_write_i.beat[BEAT_W-1:RowW] == slot_window_q[dec_slot]);
  a_dec_no_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_write_valid_i |-> !dec_write_i.to_ab);
  a_read_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_read_valid |->
                   slot_read.row[BEAT_W-1:RowW] == slot_window_q[slot_read.slot[SlotW-1:0]]);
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
