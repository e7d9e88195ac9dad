// Included inside the read buffer testbenches, with SKF_READ_BUFFER naming the unit under test.
  // kinds of piece
  localparam int KindSurf = 0;
  localparam int KindPt = 1;
  localparam int KindErr = 2;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic flush;
  logic [NUM_SURF-1:0] flush_mask;
  logic idle;
  skf_piece_t piece;
  logic piece_valid;
  logic piece_ready;
  logic [SLV_ID_W-1:0] burst_done_id;
  logic burst_done_valid;
  skf_lookup_t lookup;
  logic lookup_valid;
  logic lookup_ready;
  skf_dec_write_t dec_write;
  logic dec_write_valid;
  skf_axi_mst_r_t pt_r;
  logic pt_r_valid;
  logic pt_pop;
  skf_axi_slv_r_t r;
  logic r_valid;
  logic r_ready;
  logic [NumAb-1:0] ab_busy;
  skf_key_t [NumAb-1:0] ab_key;
  skf_ab_event_t ab_alloc;
  logic ab_alloc_valid;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_key_t war_key;
  logic war_key_valid;
  logic war_busy;

  `SKF_READ_BUFFER #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .flush_mask_i      (flush_mask),
      .idle_o            (idle),
      .piece_i           (piece),
      .piece_valid_i     (piece_valid),
      .piece_ready_o     (piece_ready),
      .burst_done_id_o   (burst_done_id),
      .burst_done_valid_o(burst_done_valid),
      .lookup_o          (lookup),
      .lookup_valid_o    (lookup_valid),
      .lookup_ready_i    (lookup_ready),
      .dec_write_i       (dec_write),
      .dec_write_valid_i (dec_write_valid),
      .pt_r_i            (pt_r),
      .pt_r_valid_i      (pt_r_valid),
      .pt_pop_o          (pt_pop),
      .r_o               (r),
      .r_valid_o         (r_valid),
      .r_ready_i         (r_ready),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_alloc_i        (ab_alloc),
      .ab_alloc_valid_i  (ab_alloc_valid),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .war_key_i         (war_key),
      .war_key_valid_i   (war_key_valid),
      .war_busy_o        (war_busy)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // Surface 1 stands for the UV plane of an 8-bit video surface.
  function automatic skf_sb_fmt_t surf_sb_fmt(input int surf);
    skf_sb_fmt_t sb_fmt;
    sb_fmt.plane = (surf == 1);
    case (surf)
      0: sb_fmt.format = FMT_R8;
      1: sb_fmt.format = FMT_YUV420_8;
      2: sb_fmt.format = FMT_RGBA8;
      default: sb_fmt.format = FMT_RGBA16F;
    endcase
    return sb_fmt;
  endfunction
