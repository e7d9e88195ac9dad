// Decompressed SB slots of the display read buffer, with their written rows and RAMs.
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

  localparam int unsigned SlotW = $clog2(NumSlot);

  // SLOT CONTROL
  logic [NumSlot-1:0] slot_valid;
  logic [NumSlot-1:0] slot_stale;
  logic [NumSlot-1:0] slot_done;
  logic [NumSlot-1:0] slot_err;
  skf_key_t [NumSlot-1:0] slot_key;
  logic [NumSlot-1:0] slot_match;
  logic alloc;
  logic [SLOT_IDX_W-1:0] alloc_slot;
  logic dec_slot_write;
  logic [SLOT_IDX_W-1:0] dec_slot;

  assign dec_slot_write = dec_write_valid_i && !dec_write_i.to_ab;
  assign dec_slot = SLOT_IDX_W'(dec_write_i.dest);

  // Slots in error take no hits, so a later read of their SB looks it up again.
  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      slot_match[s] = (slot_key[s] == piece_i.key) && !slot_err[s];
    end
  end

  skf_rd_slot_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .flush_mask_i    (flush_mask_i),
      .idle_o          (idle_o),
      .key_i           (piece_i.key),
      .sb_fmt_i        (piece_i.sb_fmt),
      .tile_mask_i     ('1),
      .match_i         (slot_match),
      .take_i          (take_i),
      .pick_o          (pick_o),
      .alloc_o         (alloc),
      .alloc_slot_o    (alloc_slot),
      .detach_i        (detach_i),
      .detach_slot_i   (detach_slot_i),
      .lookup_o        (lookup_o),
      .lookup_valid_o  (lookup_valid_o),
      .lookup_ready_i  (lookup_ready_i),
      .write_valid_i   (dec_slot_write),
      .write_slot_i    (dec_slot),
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
      .war_intake_i    (1'b0),
      .war_busy_o      (war_busy_o)
  );

  // WRITTEN ROWS
  logic [NumSlot-1:0][BEATS_W-1:0] slot_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_written_q <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (dec_slot_write && (dec_slot == SLOT_IDX_W'(s))) begin
          slot_written_q[s] <= BEATS_W'(dec_write_i.beat) + 1'b1;
        end
        if (alloc && (alloc_slot == SLOT_IDX_W'(s))) slot_written_q[s] <= '0;
      end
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
    assign status_o[s] = {slot_written_q[s], slot_err[s]};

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

  // fields the slots do not use
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{slot_done, piece_i.id, piece_i.pt, piece_i.err, piece_i.offset, piece_i.size,
                       piece_i.wrap_mask, piece_i.beats, piece_i.burst_first, piece_i.burst_last,
                       piece_i.tile_mask};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic duplicate_key;
  always_comb begin
    duplicate_key = 1'b0;
    for (int s = 0; s < NumSlot; s++) begin
      for (int other = s + 1; other < NumSlot; other++) begin
        if (slot_valid[s] && !slot_stale[s] && !slot_err[s] && slot_valid[other] &&
            !slot_stale[other] && !slot_err[other] && (slot_key[s] == slot_key[other])) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

  a_one_live_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_key);
  a_no_stale_attach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i && pick_o.hit |-> slot_valid[pick_o.slot[SlotW-1:0]] &&
                   !slot_stale[pick_o.slot[SlotW-1:0]] &&
                   !slot_err[pick_o.slot[SlotW-1:0]]);
  a_dec_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_slot_write |-> BEATS_W'(dec_write_i.beat) == slot_written_q[dec_slot]);
`endif

endmodule
