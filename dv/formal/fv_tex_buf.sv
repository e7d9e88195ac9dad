module fv_tex_buf #(
    parameter int unsigned Slots = 8
) (
`ifdef FORMAL
    input logic        clk_i,
    input logic [27:0] choice_bits
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  // The piece table must hold at least one piece per slot, so the simulator's eight slots get
  // eight entries while the proof's two slots keep four.
  function automatic skf_cfg_t small_cfg();
    skf_cfg_t cfg;
    cfg = tex_cfg(SKF_CFG_DEFAULT);
    cfg.num_slot = Slots;
    cfg.piece_queue = (Slots > 4) ? Slots : 4;
    return cfg;
  endfunction

  localparam skf_cfg_t Cfg = small_cfg();
  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = 4;

  // Two slave IDs, two SBs of one RGBA8 surface, pieces inside the first window of their SB
  typedef struct packed {
    logic piece_want;
    logic id;
    logic sb;
    logic err;
    logic [1:0] start;
    logic [1:0] beats;
    logic [1:0] mask;
    logic watch;
    logic lookup_ready;
    logic dec_go;
    logic [2:0] dec_row;
    logic dec_last;
    logic dec_err;
    logic r_ready;
    logic ab_busy;
    logic ab_sb;
    logic ab_alloc;
    logic ab_alloc_sb;
    logic ce_valid;
    logic ce_sb;
    logic war_valid;
    logic war_sb;
    logic flush;
  } choice_t;

  // RESET AND FREE CHOICES
  choice_t choice;

  logic [1:0] sb_high;  // more SBs in simulation, so that every slot is taken now and then

`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;

  assign choice  = choice_t'(choice_bits);
  assign sb_high = '0;
`else
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 40000;
  int unsigned cycle = 0;
  int unsigned bursts = 0;
  int unsigned watched = 0;

  always @(negedge clk_i) begin
    choice <= choice_t'(28'($urandom));
    if ($urandom % 16 != 0) choice.err <= 1'b0;  // mostly surface pieces
    if ($urandom % 16 != 0) choice.dec_err <= 1'b0;
    choice.dec_last <= 1'b0;  // every job writes its whole window, so no piece waits forever
    sb_high <= 2'($urandom);
    if ($urandom % 32 != 0) choice.flush <= 1'b0;
    cycle <= cycle + 1;
    if (cycle == RunCycles) begin
      $display("PASS fv_tex_buf %0d cycles, %0d bursts returned, %0d watched", cycle, bursts,
               watched);
      $finish;
    end
  end
`endif

  logic [2:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 3'(ResetCycles)) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_ni = (reset_count_q == 3'(ResetCycles));

  // PIECES
  // A piece is held until it is taken, and every piece is a burst of its own.
  localparam skf_sb_fmt_t Rgba8 = '{plane: 1'b0, format: FMT_RGBA8};

  skf_piece_t piece;
  skf_piece_t offer;
  skf_piece_t held_q;
  logic piece_held_q;
  logic piece_valid;
  logic piece_ready;
  logic piece_take;

  always_comb begin
    offer = '0;
    offer.id = SLV_ID_W'(choice.id);
    offer.key.sb = SB_IDX_W'({sb_high, choice.sb});
    offer.sb_fmt = Rgba8;
    offer.err = choice.err;
    offer.offset = SB_OFS_W'(choice.start) << BEAT_SHIFT;
    offer.size = 3'(BEAT_SHIFT);
    offer.wrap_mask = '1;
    offer.beats = 9'(choice.beats) + 9'd1;
    offer.burst_first = 1'b1;
    offer.burst_last = 1'b1;
    unique case (choice.mask)
      2'd0: offer.tile_mask = '1;
      2'd1: offer.tile_mask = 16'h00ff;
      2'd2: offer.tile_mask = 16'hff00;
      default: offer.tile_mask = 16'h000f;
    endcase
  end

  assign piece = piece_held_q ? held_q : offer;
  assign piece_valid = piece_held_q || choice.piece_want;
  assign piece_take = piece_valid && piece_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_held_q <= 1'b0;
      held_q <= '0;
    end else begin
      piece_held_q <= piece_valid && !piece_ready;
      held_q <= piece;
    end
  end

  // DECODER
  // Jobs are taken in lookup order. A job writes rows of its slot's window in any order, each at
  // most once, and may end after any of them, as a masked job does. Any row may carry an error.
  skf_lookup_t lookup;
  logic lookup_valid;
  logic lookup_fire;
  logic [Slots-1:0] job_open_q;  // lookup taken, last row not yet written
  logic [1:0][SlotW-1:0] job_slot_q;
  logic [1:0] job_valid_q;
  logic [WINDOW_BEATS-1:0] written_q;  // rows of the head job written so far
  logic dec_write_valid;
  skf_dec_write_t dec_write;
  logic dec_done;

  assign lookup_fire = lookup_valid && choice.lookup_ready && !job_valid_q[1];
  assign dec_write_valid = job_valid_q[0] && choice.dec_go && !written_q[choice.dec_row];
  assign dec_done = dec_write_valid && dec_write.last;

  always_comb begin
    dec_write = '0;
    dec_write.dest = DEST_IDX_W'(job_slot_q[0]);
    dec_write.beat = BEAT_W'(choice.dec_row);
    dec_write.last = choice.dec_last || ((written_q | (WINDOW_BEATS'(1) << choice.dec_row)) == '1);
    dec_write.err = choice.dec_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q  <= '0;
      job_slot_q  <= '0;
      job_valid_q <= '0;
      written_q   <= '0;
    end else begin
      if (dec_done) written_q <= '0;
      else if (dec_write_valid) written_q[choice.dec_row] <= 1'b1;
      if (dec_done) job_open_q[job_slot_q[0]] <= 1'b0;
      if (lookup_fire) job_open_q[lookup.slot[SlotW-1:0]] <= 1'b1;

      // two-entry job queue
      if (dec_done) begin
        job_valid_q[0] <= job_valid_q[1] || lookup_fire;
        job_slot_q[0]  <= job_valid_q[1] ? job_slot_q[1] : lookup.slot[SlotW-1:0];
        job_valid_q[1] <= job_valid_q[1] && lookup_fire;
        job_slot_q[1]  <= lookup.slot[SlotW-1:0];
      end else if (lookup_fire) begin
        if (!job_valid_q[0]) begin
          job_valid_q[0] <= 1'b1;
          job_slot_q[0]  <= lookup.slot[SlotW-1:0];
        end else begin
          job_valid_q[1] <= 1'b1;
          job_slot_q[1]  <= lookup.slot[SlotW-1:0];
        end
      end
    end
  end

  // WRITE PATH STATE
  logic [NumAb-1:0] ab_busy;
  skf_key_t [NumAb-1:0] ab_key;
  skf_ab_event_t ab_alloc;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_key_t war_key;

  always_comb begin
    ab_busy = '0;
    ab_key = '0;
    ab_busy[0] = choice.ab_busy;
    ab_key[0].sb = SB_IDX_W'(choice.ab_sb);
    ab_alloc = '0;
    ab_alloc.key.sb = SB_IDX_W'(choice.ab_alloc_sb);
    ce_valid = '0;
    ce_key = '0;
    ce_valid[0] = choice.ce_valid;
    ce_key[0].sb = SB_IDX_W'(choice.ce_sb);
    war_key = '0;
    war_key.sb = SB_IDX_W'(choice.war_sb);
  end

  // DESIGN
  logic idle;
  logic flush;
  skf_axi_slv_r_t r;
  logic r_valid;
  logic r_fire;

  assign flush = choice.flush && idle;

  skf_tex_buf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .flush_mask_i      ('1),
      .idle_o            (idle),
      .piece_i           (piece),
      .piece_valid_i     (piece_valid),
      .piece_ready_o     (piece_ready),
      .burst_done_id_o   (),
      .burst_done_valid_o(),
      .lookup_o          (lookup),
      .lookup_valid_o    (lookup_valid),
      .lookup_ready_i    (choice.lookup_ready && !job_valid_q[1]),
      .dec_write_i       (dec_write),
      .dec_write_valid_i (dec_write_valid),
      .pt_r_i            ('0),
      .pt_r_valid_i      (1'b0),
      .pt_pop_o          (),
      .r_o               (r),
      .r_valid_o         (r_valid),
      .r_ready_i         (choice.r_ready),
      .ab_busy_i         (ab_busy),
      .ab_key_i          (ab_key),
      .ab_alloc_i        (ab_alloc),
      .ab_alloc_valid_i  (choice.ab_alloc),
      .ce_valid_i        (ce_valid),
      .ce_key_i          (ce_key),
      .war_key_i         (war_key),
      .war_key_valid_i   (choice.war_valid),
      .war_busy_o        ()
  );

  assign r_fire = r_valid && choice.r_ready;

  // MODEL
  // Bursts taken and not yet returned, per ID. One taken burst can be watched: the bursts of its
  // ID that were taken before it must return first, and then it returns with its own beats and
  // response, which rules out reordering, loss and duplication within an ID.
  logic [1:0][CountW-1:0] open_q;
  logic [1:0][CountW-1:0] beat_count_q;
  logic watching_q;
  logic watched_id_q;
  logic [CountW-1:0] watched_beats_q;
  logic watched_err_q;
  logic [CountW-1:0] ahead_q;
  logic watched_behind_q;  // another burst of the ID was ahead when watching began
  logic r_id;
  logic watched_end;
  logic [CountW-1:0] r_beats;

  assign r_id = r.id[0];
  assign r_beats = beat_count_q[r_id] + 1'b1;
  assign watched_end = watching_q && r_fire && r.last && (r_id == watched_id_q) && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= '0;
      beat_count_q     <= '0;
      watching_q       <= 1'b0;
      watched_id_q     <= 1'b0;
      watched_beats_q  <= '0;
      watched_err_q    <= 1'b0;
      ahead_q          <= '0;
      watched_behind_q <= 1'b0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        open_q[id] <= open_q[id] + CountW'(piece_take && (piece.id[0] == id)) -
            CountW'(r_fire && r.last && (r_id == id));
      end
      if (r_fire) beat_count_q[r_id] <= r.last ? '0 : r_beats;

      if (!watching_q && piece_take && choice.watch) begin
        watching_q <= 1'b1;
        watched_id_q <= piece.id[0];
        watched_beats_q <= CountW'(piece.beats);
        watched_err_q <= piece.err;
        ahead_q <= open_q[piece.id[0]] - CountW'(r_fire && r.last && (r_id == piece.id[0]));
        watched_behind_q <= (open_q[piece.id[0]] -
                             CountW'(r_fire && r.last && (r_id == piece.id[0]))) != '0;
      end else if (watching_q && r_fire && r.last && (r_id == watched_id_q)) begin
        if (ahead_q == '0) watching_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROOF PROPERTIES
  f_one_job_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !lookup_fire || !job_open_q[lookup.slot[SlotW-1:0]]);
  f_dec_slot_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !job_valid_q[0] || job_open_q[job_slot_q[0]]);
  f_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !r_valid || (r.id[SLV_ID_W-1:1] == '0 && open_q[r_id] != '0));
  f_watched_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !watched_end || (r_beats == watched_beats_q));
  f_watched_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(watching_q && ahead_q == '0 && r_fire && r_id == watched_id_q &&
                     watched_err_q) || r.resp == RESP_SLVERR);

`ifdef FORMAL
  // REACH
  f_reach_behind_one :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watched_end && watched_behind_q);
  f_reach_error_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  watched_end && !watched_err_q && r.resp == RESP_SLVERR);
`endif

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_one_job_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_fire |-> !job_open_q[lookup.slot[SlotW-1:0]]);
  a_dec_slot_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_q[0] |-> job_open_q[job_slot_q[0]]);
  a_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid |-> r.id[SLV_ID_W-1:1] == '0 && open_q[r_id] != '0);
  a_watched_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_end |-> r_beats == watched_beats_q);
  a_watched_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watching_q && ahead_q == '0 && r_fire && r_id == watched_id_q && watched_err_q |->
                   r.resp == RESP_SLVERR);
  c_watched_behind_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  watching_q && ahead_q == CountW'(2) && open_q[!watched_id_q] != '0);
  c_watched_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watched_end && watched_behind_q);
`endif

`ifndef FORMAL
  // STIMULUS REACH
  always @(posedge clk_i) begin
    if (rst_ni && r_fire && r.last) bursts <= bursts + 1;
    if (rst_ni && watched_end) watched <= watched + 1;
  end
`endif

endmodule
