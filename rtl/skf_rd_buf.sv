// Display read buffer: decompressed SB slots and the per-ID return of the read pieces.
module skf_rd_buf #(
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
  localparam int unsigned SlotW = $clog2(NumSlot);

  // RETURN
  skf_rd_slot_pick_t slot_pick;
  logic slot_take;
  logic detach;
  logic [SLOT_IDX_W-1:0] detach_slot;
  logic [SLOT_IDX_W-1:0] beat_slot;
  logic [BEAT_W-1:0] beat_row;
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
      .piece_i           (piece_i),
      .piece_valid_i     (piece_valid_i),
      .piece_ready_o     (piece_ready_o),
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

  // SLOTS
  skf_rd_slot_status_t [NumSlot-1:0] slot_status;
  logic slot_idle;

  assign beat_written = slot_status[beat_slot[SlotW-1:0]].written > BEATS_W'(beat_row);
  assign beat_err = slot_status[beat_slot[SlotW-1:0]].err;

  skf_rd_buf_slot #(
      .Cfg(Cfg)
  ) u_slot (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .flush_mask_i     (flush_mask_i),
      .idle_o           (slot_idle),
      .piece_i          (piece_i),
      .take_i           (slot_take),
      .pick_o           (slot_pick),
      .detach_i         (detach),
      .detach_slot_i    (detach_slot),
      .lookup_o         (lookup_o),
      .lookup_valid_o   (lookup_valid_o),
      .lookup_ready_i   (lookup_ready_i),
      .dec_write_i      (dec_write_i),
      .dec_write_valid_i(dec_write_valid_i),
      .status_o         (slot_status),
      .read_i           (slot_read),
      .read_valid_i     (slot_read_valid),
      .read_data_o      (slot_rdata),
      .ab_busy_i        (ab_busy_i),
      .ab_key_i         (ab_key_i),
      .ab_alloc_i       (ab_alloc_i),
      .ab_alloc_valid_i (ab_alloc_valid_i),
      .ce_valid_i       (ce_valid_i),
      .ce_key_i         (ce_key_i),
      .war_key_i        (war_key_i),
      .war_key_valid_i  (war_key_valid_i),
      .war_busy_o       (war_busy_o)
  );

  assign idle_o = return_idle && slot_idle;

  // slot numbers above the display slots
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^beat_slot[SLOT_IDX_W-1:SlotW];
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);
`endif

endmodule
