// Decompressed SB slots of the read buffers, with their tags, header lookups and RAMs.
module skf_rd_buf_slot #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit),
    localparam int unsigned NumSlot = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumSlot)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   flush_i,
    input  logic                         [  skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output logic                                                   idle_o,
    // piece at the intake
    input  skf_pkg::skf_piece_t                                    piece_i,
    input  logic                                                   take_i,
    output skf_pkg::skf_rd_slot_pick_t                             pick_o,
    // piece leaving its slot
    input  logic                                                   detach_i,
    input  logic                         [skf_pkg::SLOT_IDX_W-1:0] detach_slot_i,
    // header lookups
    output skf_pkg::skf_lookup_t                                   lookup_o,
    output logic                                                   lookup_valid_o,
    input  logic                                                   lookup_ready_i,
    // decoded beats
    input  skf_pkg::skf_dec_write_t                                dec_write_i,
    input  logic                                                   dec_write_valid_i,
    output skf_pkg::skf_rd_slot_status_t [            NumSlot-1:0] status_o,
    // slot reads
    input  skf_pkg::skf_rd_slot_read_t                             read_i,
    input  logic                                                   read_valid_i,
    output logic                         [    skf_pkg::DATA_W-1:0] read_data_o,
    // write path state for stale slots
    input  logic                         [              NumAb-1:0] ab_busy_i,
    input  skf_pkg::skf_key_t            [              NumAb-1:0] ab_key_i,
    input  skf_pkg::skf_ab_event_t                                 ab_alloc_i,
    input  logic                                                   ab_alloc_valid_i,
    input  logic                         [          NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t            [          NumCommit-1:0] ce_key_i,
    // write after read
    input  skf_pkg::skf_key_t                                      war_key_i,
    input  logic                                                   war_key_valid_i,
    output logic                                                   war_busy_o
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
  logic [NumSlot-1:0][BEATS_W-1:0] slot_written_q;
  logic [NumSlot-1:0][NumSlot-1:0] slot_older_q;  // [i][j] set: i used less recently than j
  logic [NumSlot-1:0][NumSlot-1:0] older_next;

  // HIT AND LRU CHOICE
  logic [NumSlot-1:0] slot_hit;
  logic [NumSlot-1:0] slot_free;
  logic [NumSlot-1:0] slot_lru;
  logic [SLOT_IDX_W-1:0] hit_slot;
  logic [SLOT_IDX_W-1:0] lru_slot;
  logic take_alloc;
  logic write_in_flight;

  always_comb begin
    slot_hit  = '0;
    slot_free = '0;
    for (int s = 0; s < NumSlot; s++) begin
      slot_hit[s]  = slot_valid_q[s] && !slot_stale_q[s] && (slot_key_q[s] == piece_i.key);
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

  assign pick_o.hit  = |slot_hit;
  assign pick_o.free = |slot_free;
  assign pick_o.slot = pick_o.hit ? hit_slot : lru_slot;
  assign take_alloc  = take_i && !pick_o.hit;

  // A slot filled while a write of its key is in flight may hold the old image, so it starts
  // stale and serves only the pieces attached to it.
  always_comb begin
    write_in_flight = ab_alloc_valid_i && (ab_alloc_i.key == piece_i.key);
    for (int a = 0; a < NumAb; a++) begin
      if (ab_busy_i[a] && (ab_key_i[a] == piece_i.key)) write_in_flight = 1'b1;
    end
    for (int c = 0; c < NumCommit; c++) begin
      if (ce_valid_i[c] && (ce_key_i[c] == piece_i.key)) write_in_flight = 1'b1;
    end
  end

  // HEADER LOOKUPS
  skf_lookup_t lookup_push;
  logic lookup_room;
  logic [$clog2(NumSlot+1)-1:0] lookup_count;

  always_comb begin
    lookup_push           = '0;
    lookup_push.slot      = lru_slot;
    lookup_push.key       = piece_i.key;
    lookup_push.sb_fmt    = piece_i.sb_fmt;
    lookup_push.tile_mask = '1;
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

  // SLOT TAGS
  logic dec_slot_write;
  logic [SLOT_IDX_W-1:0] dec_slot;

  assign dec_slot_write = dec_write_valid_i && !dec_write_i.to_ab;
  assign dec_slot = SLOT_IDX_W'(dec_write_i.dest);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      slot_stale_q   <= '0;
      slot_done_q    <= '1;
      slot_err_q     <= '0;
      slot_key_q     <= '0;
      slot_attach_q  <= '0;
      slot_written_q <= '0;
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

        if (dec_slot_write && (dec_slot == SLOT_IDX_W'(s))) begin
          slot_written_q[s] <= BEATS_W'(dec_write_i.beat) + 1'b1;
          if (dec_write_i.err) slot_err_q[s] <= 1'b1;
          if (dec_write_i.last) slot_done_q[s] <= 1'b1;
        end

        if (take_i && (pick_o.slot == SLOT_IDX_W'(s))) begin
          if (!(detach_i && (detach_slot_i == SLOT_IDX_W'(s)))) begin
            slot_attach_q[s] <= slot_attach_q[s] + 1'b1;
          end
        end else if (detach_i && (detach_slot_i == SLOT_IDX_W'(s))) begin
          slot_attach_q[s] <= slot_attach_q[s] - 1'b1;
        end

        if (take_alloc && (lru_slot == SLOT_IDX_W'(s))) begin
          slot_valid_q[s]   <= 1'b1;
          slot_stale_q[s]   <= write_in_flight;
          slot_key_q[s]     <= piece_i.key;
          slot_done_q[s]    <= 1'b0;
          slot_err_q[s]     <= 1'b0;
          slot_written_q[s] <= '0;
        end
      end

      slot_older_q <= older_next;
    end
  end

  // SLOT RAMS AND STATUS
  logic [NumSlot-1:0][DATA_W-1:0] slot_rdata;
  logic [SlotW-1:0] read_slot_q;

  for (genvar s = 0; s < NumSlot; s++) begin : g_slot
    logic wr_en;
    logic rd_en;

    assign wr_en = dec_slot_write && (dec_slot == SLOT_IDX_W'(s));
    assign rd_en = read_valid_i && (read_i.slot == SLOT_IDX_W'(s));
    assign status_o[s] = {slot_written_q[s], slot_err_q[s]};

    skf_ram_1r1w #(
        .Depth(SB_BEATS_MAX),
        .Width(DATA_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(dec_write_i.beat),
        .wr_data_i(dec_write_i.data),
        .wr_strb_i('1),
        .rd_en_i  (rd_en),
        .rd_addr_i(read_i.row),
        .rd_data_o(slot_rdata[s])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) read_slot_q <= read_i.slot[SlotW-1:0];
  end

  assign read_data_o = slot_rdata[read_slot_q];

  // WRITE AFTER READ
  // A slot whose job has not finished stands for every piece attached to it and for its own
  // header and body fetch.
  logic war_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_busy_q <= 1'b0;
    end else begin
      war_busy_q <= 1'b0;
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
  assign unused_ok = ^{ab_alloc_i.ab, ab_alloc_i.sb_fmt, lookup_room, lookup_count, piece_i.id,
                       piece_i.pt, piece_i.err, piece_i.offset, piece_i.size, piece_i.wrap_mask,
                       piece_i.beats, piece_i.burst_first, piece_i.burst_last, piece_i.tile_mask};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic duplicate_key;
  always_comb begin
    duplicate_key = 1'b0;
    for (int s = 0; s < NumSlot; s++) begin
      for (int other = s + 1; other < NumSlot; other++) begin
        if (slot_valid_q[s] && !slot_stale_q[s] && slot_valid_q[other] && !slot_stale_q[other] &&
            (slot_key_q[s] == slot_key_q[other])) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

  a_lookup_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_alloc |-> lookup_room);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_alloc |-> (slot_attach_q[lru_slot[SlotW-1:0]] == '0) &&
                   slot_done_q[lru_slot[SlotW-1:0]]);
  a_take_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> pick_o.hit || pick_o.free);
  a_one_live_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_key);
  a_dec_write_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> !slot_done_q[dec_slot[SlotW-1:0]] &&
                   slot_valid_q[dec_slot[SlotW-1:0]]);
  a_dec_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> BEATS_W'(dec_write_i.beat) == slot_written_q[dec_slot]);
  a_attach_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detach_i |-> slot_attach_q[detach_slot_i] != '0);
`endif

endmodule
