// Slot state of the read buffers: hits, LRU choice among free slots, stale marking and header lookups.
module skf_rd_slot_ctrl #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit),
    localparam int unsigned NumSlot = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumSlot)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 flush_i,
    input  logic                       [  skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output logic                                                 idle_o,
    // piece at the intake
    input  skf_pkg::skf_key_t                                    key_i,
    input  skf_pkg::skf_sb_fmt_t                                 sb_fmt_i,
    input  logic                       [ skf_pkg::NUM_TILES-1:0] tile_mask_i,
    input  logic                       [            NumSlot-1:0] match_i,
    input  logic                                                 take_i,
    output skf_pkg::skf_rd_slot_pick_t                           pick_o,
    output logic                                                 alloc_o,
    output logic                       [skf_pkg::SLOT_IDX_W-1:0] alloc_slot_o,
    // piece leaving its slot
    input  logic                                                 detach_i,
    input  logic                       [skf_pkg::SLOT_IDX_W-1:0] detach_slot_i,
    // header lookups
    output skf_pkg::skf_lookup_t                                 lookup_o,
    output logic                                                 lookup_valid_o,
    input  logic                                                 lookup_ready_i,
    // decoded beats
    input  logic                                                 write_valid_i,
    input  logic                       [skf_pkg::SLOT_IDX_W-1:0] write_slot_i,
    input  logic                                                 write_err_i,
    input  logic                                                 write_last_i,
    // slot state
    output logic                       [            NumSlot-1:0] slot_valid_o,
    output logic                       [            NumSlot-1:0] slot_stale_o,
    output logic                       [            NumSlot-1:0] slot_done_o,
    output logic                       [            NumSlot-1:0] slot_err_o,
    output skf_pkg::skf_key_t          [            NumSlot-1:0] slot_key_o,
    // write path state for stale slots
    input  logic                       [              NumAb-1:0] ab_busy_i,
    input  skf_pkg::skf_key_t          [              NumAb-1:0] ab_key_i,
    input  skf_pkg::skf_ab_event_t                               ab_alloc_i,
    input  logic                                                 ab_alloc_valid_i,
    input  logic                       [          NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t          [          NumCommit-1:0] ce_key_i,
    // write after read
    input  skf_pkg::skf_key_t                                    war_key_i,
    input  logic                                                 war_key_valid_i,
    input  logic                                                 war_intake_i,
    output logic                                                 war_busy_o
);

  import skf_pkg::*;

  localparam int unsigned NumEntry = cfg_field(Cfg, CfgPieceQueue);
  localparam int unsigned CountW = $clog2(NumEntry + 1);
  localparam int unsigned SlotW = $clog2(NumSlot);

  // SLOT STATE
  logic [NumSlot-1:0] slot_valid_q;
  logic [NumSlot-1:0] slot_stale_q;
  logic [NumSlot-1:0] slot_done_q;  // decoder job finished
  logic [NumSlot-1:0] slot_err_q;
  skf_key_t [NumSlot-1:0] slot_key_q;
  logic [NumSlot-1:0][CountW-1:0] slot_attach_q;
  logic [NumSlot-1:0][NumSlot-1:0] slot_older_q;  // [i][j] set: i used less recently than j
  logic [NumSlot-1:0][NumSlot-1:0] older_next;

  assign slot_valid_o = slot_valid_q;
  assign slot_stale_o = slot_stale_q;
  assign slot_done_o  = slot_done_q;
  assign slot_err_o   = slot_err_q;
  assign slot_key_o   = slot_key_q;

  // HIT AND LRU CHOICE
  logic [NumSlot-1:0] slot_hit;
  logic [NumSlot-1:0] slot_free;
  logic [NumSlot-1:0] slot_lru;
  logic [SLOT_IDX_W-1:0] hit_slot;
  logic [SLOT_IDX_W-1:0] lru_slot;
  logic take_alloc;
  logic write_in_flight;

  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      slot_hit[s]  = match_i[s] && slot_valid_q[s] && !slot_stale_q[s];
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

  assign pick_o.hit = |slot_hit;
  assign pick_o.free = |slot_free;
  assign pick_o.slot = pick_o.hit ? hit_slot : lru_slot;
  assign take_alloc = take_i && !pick_o.hit;
  assign alloc_o = take_alloc;
  assign alloc_slot_o = lru_slot;

  // A slot filled while a write of its key is in flight may hold the old image, so it starts
  // stale and serves only the pieces attached to it.
  always_comb begin
    write_in_flight = ab_alloc_valid_i && (ab_alloc_i.key == key_i);
    for (int a = 0; a < NumAb; a++) begin
      if (ab_busy_i[a] && (ab_key_i[a] == key_i)) write_in_flight = 1'b1;
    end
    for (int c = 0; c < NumCommit; c++) begin
      if (ce_valid_i[c] && (ce_key_i[c] == key_i)) write_in_flight = 1'b1;
    end
  end

  // HEADER LOOKUPS
  skf_lookup_t lookup_push;
  logic lookup_room;
  logic [$clog2(NumSlot+1)-1:0] lookup_count;

  always_comb begin
    lookup_push           = '0;
    lookup_push.slot      = lru_slot;
    lookup_push.key       = key_i;
    lookup_push.sb_fmt    = sb_fmt_i;
    lookup_push.tile_mask = tile_mask_i;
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
  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      older_next[s] = slot_older_q[s];
      if (take_i) begin
        if (pick_o.slot == SLOT_IDX_W'(s)) older_next[s] = '0;
        else older_next[s] = slot_older_q[s] | (NumSlot'(1) << pick_o.slot);
      end
    end
  end

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_stale_q  <= '0;
      slot_done_q   <= '1;
      slot_err_q    <= '0;
      slot_key_q    <= '0;
      slot_attach_q <= '0;
      for (int s = 0; s < NumSlot; s++) begin
        slot_older_q[s] <= ~((NumSlot'(1) << (s + 1)) - 1'b1);
      end
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (ab_alloc_valid_i && slot_valid_q[s] && (slot_key_q[s] == ab_alloc_i.key)) begin
          slot_stale_q[s] <= 1'b1;
        end
        if (flush_i && flush_mask_i[slot_key_q[s].surf]) begin
          slot_valid_q[s] <= 1'b0;
          slot_stale_q[s] <= 1'b0;
        end

        if (write_valid_i && (write_slot_i == SLOT_IDX_W'(s))) begin
          if (write_err_i) slot_err_q[s] <= 1'b1;
          if (write_last_i) slot_done_q[s] <= 1'b1;
        end

        if (take_i && (pick_o.slot == SLOT_IDX_W'(s))) begin
          if (!(detach_i && (detach_slot_i == SLOT_IDX_W'(s)))) begin
            slot_attach_q[s] <= slot_attach_q[s] + 1'b1;
          end
        end else if (detach_i && (detach_slot_i == SLOT_IDX_W'(s))) begin
          slot_attach_q[s] <= slot_attach_q[s] - 1'b1;
        end

        if (take_alloc && (lru_slot == SLOT_IDX_W'(s))) begin
          slot_valid_q[s] <= 1'b1;
          slot_stale_q[s] <= write_in_flight;
          slot_key_q[s]   <= key_i;
          slot_done_q[s]  <= 1'b0;
          slot_err_q[s]   <= 1'b0;
        end
      end

      slot_older_q <= older_next;
    end
  end

  // WRITE AFTER READ
  // A slot whose job has not finished stands for every piece attached to it and for its own
  // header and body fetch.
  logic war_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_busy_q <= 1'b0;
    end else begin
      war_busy_q <= war_intake_i;
      for (int s = 0; s < NumSlot; s++) begin
        if (war_key_valid_i && slot_valid_q[s] && !slot_done_q[s] && (slot_key_q[s] == war_key_i))
        begin
          war_busy_q <= 1'b1;
        end
      end
    end
  end

  assign war_busy_o = war_busy_q;

  // IDLE
  assign idle_o = (slot_done_q == '1) && !lookup_valid_o;

  // fields the slots do not use
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{ab_alloc_i.ab, ab_alloc_i.sb_fmt, lookup_room, lookup_count};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_lookup_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_alloc |-> lookup_room);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_alloc |-> (slot_attach_q[lru_slot[SlotW-1:0]] == '0) &&
                   slot_done_q[lru_slot[SlotW-1:0]]);
  a_take_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> pick_o.hit || pick_o.free);
  a_write_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_i |-> !slot_done_q[write_slot_i[SlotW-1:0]] &&
                   slot_valid_q[write_slot_i[SlotW-1:0]]);
  a_attach_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detach_i |-> slot_attach_q[detach_slot_i[SlotW-1:0]] != '0);
`endif

endmodule
