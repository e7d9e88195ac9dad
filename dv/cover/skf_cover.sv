// An unconnected bind port must fail the build, not become a net of its own.
`default_nettype none

// ASSEMBLY BUFFERS
module skf_cover_ab_ctrl #(
    parameter int unsigned NumAb = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             fill_valid_i,
    input logic             front_busy_i,
    input logic             close_go,
    input logic             close_full,
    input logic [NumAb-1:0] full_pick,
    input logic [NumAb-1:0] pending_pick,
    input logic [NumAb-1:0] is_free
);

  c_full_close_mid_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  close_go && close_full && front_busy_i && fill_valid_i);

  // A partial buffer given up for a beat that found no free buffer.
  c_close_for_space :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  close_go && !close_full && (full_pick == '0) && (pending_pick == '0));

  c_all_buffers_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_free == '0);

endmodule

bind skf_ab_ctrl skf_cover_ab_ctrl #(
    .NumAb(NumAb)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_valid_i(fill_valid_i),
    .front_busy_i(front_busy_i),
    .close_go    (close_go),
    .close_full  (close_full),
    .full_pick   (full_pick),
    .pending_pick(pending_pick),
    .is_free     (is_free)
);

// PASS-THROUGH WRITES
module skf_cover_wr_front_pt (
    input logic clk_i,
    input logic rst_ni,
    input logic beat_go,
    input logic part_last,
    input logic beat_last_i
);

  c_pt_part_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_go && part_last && !beat_last_i);

endmodule

bind skf_wr_front_pt skf_cover_wr_front_pt u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .beat_go    (beat_go),
    .part_last  (part_last),
    .beat_last_i(beat_last_i)
);

// ENCODER
module skf_cover_enc_pack
  import skf_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          tile_valid_q,
    input skf_enc_tile_t tile_q,
    input logic          raw0,
    input logic          raw1,
    input logic          solid_d
);

  localparam skf_sb_fmt_t R8 = '{plane: 1'b0, format: FMT_R8};
  localparam skf_sb_fmt_t RG8 = '{plane: 1'b0, format: FMT_RG8};
  localparam skf_sb_fmt_t RGB565 = '{plane: 1'b0, format: FMT_RGB565};
  localparam skf_sb_fmt_t RGBA8 = '{plane: 1'b0, format: FMT_RGBA8};
  localparam skf_sb_fmt_t RGB10A2 = '{plane: 1'b0, format: FMT_RGB10A2};
  localparam skf_sb_fmt_t RGBA16F = '{plane: 1'b0, format: FMT_RGBA16F};

  skf_sb_fmt_t sb_fmt;
  logic raw_group;
  logic solid_sb;

  // In R8 a group is a pair of tiles, either of which can take the escape.
  assign sb_fmt    = tile_q.sb_fmt;
  assign raw_group = tile_valid_q && (raw0 || (tile_q.pair && raw1));
  assign solid_sb  = tile_valid_q && tile_q.sb_last && solid_d;

  // raw tiles
  c_raw_tile_r8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == R8);
  c_raw_tile_rg8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == RG8);
  c_raw_tile_rgb565 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == RGB565);
  c_raw_tile_rgba8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == RGBA8);
  c_raw_tile_rgb10a2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == RGB10A2);
  c_raw_tile_rgba16f :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_group && sb_fmt == RGBA16F);

  // solid SBs
  c_solid_sb_r8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == R8);
  c_solid_sb_rg8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == RG8);
  c_solid_sb_rgb565 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == RGB565);
  c_solid_sb_rgba8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == RGBA8);
  c_solid_sb_rgb10a2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == RGB10A2);
  c_solid_sb_rgba16f :
  cover property (@(posedge clk_i) disable iff (!rst_ni) solid_sb && sb_fmt == RGBA16F);

endmodule

bind skf_enc_pack_width skf_cover_enc_pack u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tile_valid_q(tile_valid_q),
    .tile_q      (tile_q),
    .raw0        (raw0),
    .raw1        (raw1),
    .solid_d     (solid_d)
);

// ELIMINATION AND MERGE
module skf_cover_sig_cache
  import skf_pkg::*;
#(
    parameter int unsigned NumAb = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input skf_desc_t       [NUM_SURF-1:0] desc_i,
    input skf_ab_event_t                  prefetch_start_i,
    input logic                           prefetch_start_valid_i,
    input logic                           commit_done,
    input logic                           commit_eliminate,
    input logic            [AB_IDX_W-1:0] commit_ab,
    input skf_commit_req_t                commit_req_o,
    input skf_merge_req_t                 merge_req_o,
    input logic                           merge_req_valid_o,
    input logic                           merge_req_ready_i,
    input logic            [   NumAb-1:0] hdr_corrupt_q,
    input logic            [AB_IDX_W-1:0] merge_ab_q,
    input logic            [   NumAb-1:0] r_hdr_hit,
    input logic            [   NumAb-1:0] hdr_retry_q,
    input logic                           r_err,
    input logic                           check_valid,
    input logic                           check_corrupt,
    input skf_hdr_t                       check_hdr,
    input skf_sb_fmt_t                    check_sb_fmt
);

  localparam skf_sb_fmt_t Y8 = '{plane: 1'b0, format: FMT_YUV420_8};
  localparam skf_sb_fmt_t UV8 = '{plane: 1'b1, format: FMT_YUV420_8};
  localparam skf_sb_fmt_t Y10 = '{plane: 1'b0, format: FMT_YUV420_10};
  localparam skf_sb_fmt_t UV10 = '{plane: 1'b1, format: FMT_YUV420_10};

  logic merge_issue;
  logic old_corrupt;

  assign merge_issue = merge_req_valid_o && merge_req_ready_i;
  assign old_corrupt = !merge_req_o.hdr_err && hdr_corrupt_q[merge_ab_q];

  c_eliminated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_done && commit_eliminate);

  c_merge_solid_old :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  merge_issue && !merge_req_o.hdr_err && !old_corrupt &&
                  merge_req_o.hdr.mode == MODE_SOLID);

  c_merge_corrupt_old :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge_issue && old_corrupt);

  c_hdr_retry_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ((r_hdr_hit & hdr_retry_q) != '0) && !r_err);

  // VIDEO PLANES
  // A raw tile is committed with its length equal to T, which no coded plane tile reaches.
  skf_sb_fmt_t commit_sb_fmt;
  logic commit_raw;
  logic commit_solid;

  always_comb begin
    commit_sb_fmt = hdr_sb_fmt(commit_req_o.hdr);
    commit_raw = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if ((LEN_W + 1)'(commit_req_o.hdr.len[tile]) == sb_tile_bytes(commit_sb_fmt)) begin
        commit_raw = 1'b1;
      end
    end
    commit_raw   = commit_done && commit_raw && (commit_req_o.hdr.mode == MODE_COMP);
    commit_solid = commit_done && (commit_req_o.hdr.mode == MODE_SOLID);
  end

  c_raw_tile_y8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_raw && commit_sb_fmt == Y8);
  c_raw_tile_uv8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_raw && commit_sb_fmt == UV8);
  c_raw_tile_y10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_raw && commit_sb_fmt == Y10);
  c_raw_tile_uv10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_raw && commit_sb_fmt == UV10);

  c_solid_sb_y8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_solid && commit_sb_fmt == Y8);
  c_solid_sb_uv8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_solid && commit_sb_fmt == UV8);
  c_solid_sb_y10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_solid && commit_sb_fmt == Y10);
  c_solid_sb_uv10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_solid && commit_sb_fmt == UV10);

  // PARTIAL COMMITS
  // A coded tile may go into a reservation of raw size, and is then written padded with its raw
  // bit clear.
  logic commit_partial;
  skf_region_t commit_region;
  logic coded_in_raw_size;

  always_comb begin
    logic [NUM_TILES-1:0] raw;
    logic [LEN_W:0] tile_bytes;
    raw = hdr_raw(commit_req_o.hdr);
    tile_bytes = sb_tile_bytes(commit_sb_fmt);
    commit_partial = commit_done && commit_req_o.partial;
    commit_region = hdr_region(commit_req_o.hdr);
    coded_in_raw_size = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (commit_req_o.changed[tile] && !raw[tile] &&
          ((LEN_W + 1)'(commit_req_o.hdr.len[tile]) == tile_bytes)) begin
        coded_in_raw_size = 1'b1;
      end
    end
  end

  c_partial_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial);

  c_partial_base_region0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial && commit_region == 2'd0);
  c_partial_base_region1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial && commit_region == 2'd1);
  c_partial_base_region2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial && commit_region == 2'd2);

  c_partial_coded_in_raw_size :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial && coded_in_raw_size);

  c_partial_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_partial && commit_req_o.merged);

  // Surface and plane of every buffer from its prefetch start to its commit
  logic [NumAb-1:0] live_q;
  logic [NumAb-1:0][SURF_W-1:0] live_surf_q;
  logic [NumAb-1:0] live_plane_q;
  logic plane_boundary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      live_surf_q  <= '0;
      live_plane_q <= '0;
    end else begin
      if (commit_done) live_q[commit_ab] <= 1'b0;
      if (prefetch_start_valid_i) begin
        live_q[prefetch_start_i.ab]       <= 1'b1;
        live_surf_q[prefetch_start_i.ab]  <= prefetch_start_i.key.surf;
        live_plane_q[prefetch_start_i.ab] <= prefetch_start_i.sb_fmt.plane;
      end
    end
  end

  always_comb begin
    plane_boundary = 1'b0;
    for (int ab = 0; ab < NumAb; ab++) begin
      for (int other = 0; other < NumAb; other++) begin
        if (live_q[ab] && live_q[other] && (live_surf_q[ab] == live_surf_q[other]) &&
            !live_plane_q[ab] && live_plane_q[other]) begin
          plane_boundary = 1'b1;
        end
      end
    end
  end

  c_plane_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) plane_boundary);

  // A video surface whose chroma offset leaves one plane empty
  skf_desc_t start_desc;

  assign start_desc = desc_i[prefetch_start_i.key.surf];

  c_empty_y_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prefetch_start_valid_i && fmt_video(
      start_desc.format
  ) && (start_desc.plane_pages == '0));

  c_empty_uv_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prefetch_start_valid_i && fmt_video(
      start_desc.format
  ) && (start_desc.plane_pages >= start_desc.size_pages));

  // header fault 3 from the plane bit alone
  c_compact_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_done && !commit_eliminate && commit_req_o.compact && commit_req_o.merged);

  c_plane_fault_old_hdr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  check_valid && !check_corrupt && (check_hdr.mode == MODE_COMP) &&
                  (check_hdr.format == check_sb_fmt.format) &&
                  (check_hdr.plane != check_sb_fmt.plane));

endmodule

bind skf_sig_cache skf_cover_sig_cache #(
    .NumAb(NumAb)
) u_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .desc_i                (desc_i),
    .prefetch_start_i      (prefetch_start_i),
    .prefetch_start_valid_i(prefetch_start_valid_i),
    .commit_done           (commit_done),
    .commit_eliminate      (commit_eliminate),
    .commit_ab             (commit_ab),
    .commit_req_o          (commit_req_o),
    .merge_req_o           (merge_req_o),
    .merge_req_valid_o     (merge_req_valid_o),
    .merge_req_ready_i     (merge_req_ready_i),
    .hdr_corrupt_q         (hdr_corrupt_q),
    .merge_ab_q            (merge_ab_q),
    .r_hdr_hit             (r_hdr_hit),
    .hdr_retry_q           (hdr_retry_q),
    .r_err                 (r_err),
    .check_valid           (hdr_beat_valid_q),
    .check_corrupt         (check_corrupt),
    .check_hdr             (hdr_beat_q),
    .check_sb_fmt          (check_sb_fmt)
);

// COMMIT DECISION
module skf_cover_sig_decide
  import skf_pkg::*;
#(
    parameter int unsigned MaxRuns = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     compare_advance,
    input logic                     tally_advance,
    input logic                     tile_elim,
    input logic                     elim_en,
    input logic                     new_solid,
    input logic     [NUM_TILES-1:0] compare_changed_q,
    input logic                     compare_trust_q,
    input skf_hdr_t                 tally_old,
    input logic                     tally_fit,
    input logic                     tally_candidate_q,
    input logic     [          4:0] tally_runs_q,
    input logic                     head_partial
);

  // A changed SB of a surface with tile_elim and elim_en set, written in full, for each reason
  logic wants_partial;

  assign wants_partial = compare_advance && tile_elim && elim_en && !new_solid &&
      (compare_changed_q != '0);

  c_full_for_trust :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wants_partial && !compare_trust_q);

  c_full_for_fit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wants_partial && compare_trust_q && (tally_old.mode == MODE_COMP) && !tally_fit);

  c_full_for_runs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tally_advance && tally_candidate_q && (32'(tally_runs_q) > MaxRuns));

  c_full_for_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tally_advance && tally_candidate_q && (32'(tally_runs_q) <= MaxRuns) &&
                  !head_partial);

endmodule

bind skf_sig_decide skf_cover_sig_decide #(
    .MaxRuns(MaxRuns)
) u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .compare_advance  (compare_advance),
    .tally_advance    (tally_advance),
    .tile_elim        (slot_tile_elim_i[compare_ab_q]),
    .elim_en          (slot_elim_en_i[compare_ab_q]),
    .new_solid        (slot_enc_i[compare_ab_q].solid),
    .compare_changed_q(compare_changed_q),
    .compare_trust_q  (compare_trust_q),
    .tally_old        (tally_old),
    .tally_fit        (tally_fit),
    .tally_candidate_q(tally_candidate_q),
    .tally_runs_q     (tally_runs_q),
    .head_partial     (head_partial)
);

// COMMIT
module skf_cover_wr_engine #(
    parameter  int unsigned NumCommit = 8,
    localparam int unsigned EntryW    = (NumCommit > 1) ? $clog2(NumCommit) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumCommit-1:0] valid_q,
    input logic [NumCommit-1:0] has_body_q,
    input logic [NumCommit-1:0] war_ok_q,
    input logic [NumCommit-1:0] poison_aw_q,
    input logic [NumCommit-1:0] poison_b_q,
    input logic [NumCommit-1:0] poison_aw_hit,
    input logic                 poison_fail,
    input logic [   EntryW-1:0] head_entry,
    input logic                 war_key_valid_o,
    input logic                 war_busy_i,
    input logic                 aw_load_hdr,
    input logic [   EntryW-1:0] aw_entry,
    input logic                 b_valid_i,
    input logic                 b_err
);

  c_all_entries_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_q == '1);

  c_war_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) war_key_valid_o && war_busy_i);

  // The header request of an entry with a body needs both the body and the signature B.
  c_hdr_after_both_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_load_hdr && has_body_q[aw_entry]);

  c_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i && b_err);

  // poisoned header
  c_poison_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) poison_aw_hit != '0);

  c_poison_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) poison_fail);

  c_body_held_by_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  valid_q[head_entry] && war_ok_q[head_entry] && has_body_q[head_entry] &&
                  poison_aw_q[head_entry] && !poison_b_q[head_entry]);

endmodule

bind skf_wr_engine skf_cover_wr_engine #(
    .NumCommit(NumCommit)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_q        (valid_q),
    .has_body_q     (has_body_q),
    .war_ok_q       (war_ok_q),
    .poison_aw_q    (poison_aw_q),
    .poison_b_q     (poison_b_q),
    .poison_aw_hit  (poison_aw_hit),
    .poison_fail    (poison_fail),
    .head_entry     (head_entry),
    .war_key_valid_o(war_key_valid_o),
    .war_busy_i     (war_busy_i),
    .aw_load_hdr    (aw_load_hdr),
    .aw_entry       (aw_entry),
    .b_valid_i      (b_valid_i),
    .b_err          (b_err)
);

// The write engine sees the readers' busy flags ORed, so the texture-only case is taken at the top.
module skf_cover_top_war (
    input logic clk_i,
    input logic rst_ni,
    input logic war_key_valid,
    input logic war_busy_front,
    input logic war_busy_buf,
    input logic war_busy_tex_front,
    input logic war_busy_tex_buf
);

  c_tex_war_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  war_key_valid && (war_busy_tex_front || war_busy_tex_buf) &&
                  !war_busy_front && !war_busy_buf);

endmodule

bind skf_top skf_cover_top_war u_cover_war (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .war_key_valid     (war_key_valid),
    .war_busy_front    (war_busy_front),
    .war_busy_buf      (war_busy_buf),
    .war_busy_tex_front(war_busy_tex_front),
    .war_busy_tex_buf  (war_busy_tex_buf)
);

// HAZARD CHECK AND PASS-THROUGH PARTS
module skf_cover_rd_front
  import skf_pkg::*;
#(
    parameter bit          Texture = 1'b0,
    parameter int unsigned CreditW = 8,
    parameter int unsigned PtDepth = 128
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                hazard_valid_q,
    input logic                hazard_surface,
    input logic                hazard_clear,
    input logic                part_active_q,
    input logic                part_issue,
    input logic [SLV_ID_W-1:0] part_id,
    input logic [         8:0] part_beats,
    input logic [ CreditW-1:0] credit_q,
    input logic                pt_ar_valid_q,
    input logic                pt_ar_ready_i,
    input logic                walk_emit,
    input logic                walk_first_q,
    input logic                walk_contained_q,
    input logic [SB_OFS_W-1:0] walk_offset_q
);

  logic                last_valid_q;
  logic [SLV_ID_W-1:0] last_id_q;
  logic                ar_free;

  // slave ID of the last part issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q    <= '0;
    end else if (part_issue) begin
      last_valid_q <= 1'b1;
      last_id_q    <= part_id;
    end
  end

  assign ar_free = !pt_ar_valid_q || pt_ar_ready_i;

  // window of the first piece of the burst being walked
  logic [WINDOW_IDX_W-1:0] start_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_window_q <= '0;
    else if (walk_emit && walk_first_q) start_window_q <= walk_offset_q[SB_OFS_W-1:WINDOW_SHIFT];
  end

  c_read_waits_for_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hazard_valid_q && hazard_surface && !hazard_clear);

  c_tex_read_waits_for_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  Texture && hazard_valid_q && hazard_surface && !hazard_clear);

  // A WRAP walked inside its SB comes back to the window it started in.
  c_tex_wrap_two_pieces :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  Texture && walk_emit && !walk_first_q && walk_contained_q &&
                  (walk_offset_q[SB_OFS_W-1:WINDOW_SHIFT] == start_window_q));

  // Credit below the depth means the return queue still holds or expects beats of earlier parts.
  c_pt_id_switch_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  part_issue && last_valid_q && (part_id != last_id_q) &&
                  (credit_q != CreditW'(PtDepth)));

  c_pt_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  part_active_q && ar_free && (9'(credit_q) < part_beats));

endmodule

bind skf_rd_front skf_cover_rd_front #(
    .Texture(Texture),
    .CreditW(CreditW),
    .PtDepth(PtDepth)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hazard_valid_q  (hazard_valid_q),
    .hazard_surface  (hazard_surface),
    .hazard_clear    (hazard_clear),
    .part_active_q   (part_active_q),
    .part_issue      (part_issue),
    .part_id         (part_q.id),
    .part_beats      (part_beats),
    .credit_q        (credit_q),
    .pt_ar_valid_q   (pt_ar_valid_q),
    .pt_ar_ready_i   (pt_ar_ready_i),
    .walk_emit       (walk_emit),
    .walk_first_q    (walk_first_q),
    .walk_contained_q(walk_contained_q),
    .walk_offset_q   (walk_offset_q)
);

// READ SLOTS
module skf_cover_rd_buf_slot #(
    parameter int unsigned NumSlot = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               take_alloc,
    input logic               write_in_flight,
    input logic [NumSlot-1:0] slot_free
);

  c_slot_starts_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_alloc && write_in_flight);

  c_all_slots_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_free == '0);

endmodule

bind skf_rd_buf_slot skf_cover_rd_buf_slot #(
    .NumSlot(NumSlot)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .take_alloc     (u_ctrl.take_alloc),
    .write_in_flight(u_ctrl.write_in_flight),
    .slot_free      (u_ctrl.slot_free)
);

// READ RETURN ORDER
module skf_cover_rd_buf
  import skf_pkg::*;
#(
    parameter int unsigned NumId  = 16,
    parameter int unsigned CountW = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            open_valid_q,
    input logic [SLV_ID_W-1:0]             open_id_q,
    input logic [   NumId-1:0]             nonempty_q,
    input logic [   NumId-1:0][CountW-1:0] id_bursts_q,
    input logic [  CountW-1:0]             total_bursts_q,
    input logic                            current_valid_q,
    input logic [SLV_ID_W-1:0]             current_id_q,
    input logic                            burst_end,
    input logic                            current_pt,
    input logic                            selected_valid_q,
    input logic                            selected_pt,
    input logic [SLV_ID_W-1:0]             selected_id_q
);

  // The open burst of an ID is its head burst, still missing pieces, behind an older burst.
  logic start_held;

  assign start_held = open_valid_q && nonempty_q[open_id_q] &&
      (id_bursts_q[open_id_q] == CountW'(1)) && (total_bursts_q != CountW'(1)) &&
      !(current_valid_q && (current_id_q == open_id_q));

  c_burst_start_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_held);

  // The selected burst loads at the end of the current one, so the next beat issues without a gap.
  c_pt_id_switch_no_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  burst_end && current_pt && selected_valid_q && selected_pt &&
                  (selected_id_q != current_id_q));

endmodule

bind skf_rd_return skf_cover_rd_buf #(
    .NumId (NumId),
    .CountW(CountW)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .open_valid_q    (open_valid_q),
    .open_id_q       (open_id_q),
    .nonempty_q      (nonempty_q),
    .id_bursts_q     (id_bursts_q),
    .total_bursts_q  (total_bursts_q),
    .current_valid_q (current_valid_q),
    .current_id_q    (current_id_q),
    .burst_end       (burst_end),
    .current_pt      (current_piece_q.pt),
    .selected_valid_q(selected_valid_q),
    .selected_pt     (selected_piece.pt),
    .selected_id_q   (selected_id_q)
);

// TEXTURE RETURN BUFFER
module skf_cover_tex_buf
  import skf_pkg::*;
#(
    parameter int unsigned NumSlot = 32,
    localparam int unsigned TagW = $bits(skf_key_t) + WINDOW_IDX_W + NUM_TILES
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  slot_take,
    input logic                                  slot_hit,
    input logic                                  take_alloc,
    input logic                                  write_in_flight,
    input skf_key_t                              intake_key,
    input logic     [WINDOW_IDX_W-1:0]           intake_window,
    input logic     [   NUM_TILES-1:0]           intake_mask,
    input logic     [     NumSlot-1:0]           slot_valid_q,
    input logic     [     NumSlot-1:0]           slot_stale_q,
    input logic     [     NumSlot-1:0]           slot_err_q,
    input logic     [     NumSlot-1:0][TagW-1:0] slot_tag_q,
    input logic                                  burst_end,
    input logic                                  current_pt,
    input logic     [    SLV_ID_W-1:0]           current_id_q,
    input logic                                  selected_valid_q,
    input logic                                  selected_pt,
    input logic     [    SLV_ID_W-1:0]           selected_id_q
);

  // same layout as the buffer's slot tag
  typedef struct packed {
    skf_key_t key;
    logic [WINDOW_IDX_W-1:0] window;
    logic [NUM_TILES-1:0] mask;
  } tag_t;

  tag_t [NumSlot-1:0] slot_tag;
  logic [NumSlot-1:0] window_slot;
  logic [NumSlot-1:0] covering;
  logic [NumSlot-1:0] lacking;

  assign slot_tag = slot_tag_q;

  // slots of the intake piece's window
  always_comb begin
    for (int s = 0; s < NumSlot; s++) begin
      window_slot[s] = slot_valid_q[s] && (slot_tag[s].key == intake_key) &&
          (slot_tag[s].window == intake_window);
      covering[s] = window_slot[s] && ((intake_mask & ~slot_tag[s].mask) == '0);
      lacking[s] = window_slot[s] && !slot_stale_q[s] && !slot_err_q[s] && !covering[s];
    end
  end

  c_tex_slot_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  slot_take && slot_hit && (intake_mask != '1));

  c_tex_slot_miss_mask :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_alloc && (lacking != '0));

  c_tex_slot_miss_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take_alloc && ((covering & slot_stale_q) != '0));

  c_tex_slot_miss_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take_alloc && ((covering & slot_err_q) != '0));

  c_tex_slot_starts_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_alloc && write_in_flight);

  c_tex_pt_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  burst_end && current_pt && selected_valid_q && !selected_pt &&
                  (selected_id_q != current_id_q));

endmodule

bind skf_tex_buf skf_cover_tex_buf #(
    .NumSlot(NumSlot)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_take       (slot_take),
    .slot_hit        (slot_pick.hit),
    .take_alloc      (take_alloc),
    .write_in_flight (u_ctrl.write_in_flight),
    .intake_key      (intake_tag.key),
    .intake_window   (intake_tag.window),
    .intake_mask     (intake_tag.mask),
    .slot_valid_q    (slot_valid),
    .slot_stale_q    (slot_stale),
    .slot_err_q      (slot_err),
    .slot_tag_q      (slot_tag),
    .burst_end       (u_return.burst_end),
    .current_pt      (u_return.current_piece_q.pt),
    .current_id_q    (u_return.current_id_q),
    .selected_valid_q(u_return.selected_valid_q),
    .selected_pt     (u_return.selected_piece.pt),
    .selected_id_q   (u_return.selected_id_q)
);

// WRITE FLOOR
module skf_cover_mst_arb (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       window_last,
    input logic       under_floor,
    input logic       commit_aw_valid_i,
    input logic       ar_fire,
    input logic [2:0] tex_grant,
    input logic [2:0] tex_aged_q,
    input logic [1:0] display_request
);

  c_floor_window_urgent :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  window_last && under_floor && commit_aw_valid_i);

  c_tex_aged_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ar_fire && ((tex_grant & tex_aged_q) != '0) && (display_request != '0));

endmodule

bind skf_mst_arb skf_cover_mst_arb u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .window_last      (window_last),
    .under_floor      (under_floor),
    .commit_aw_valid_i(commit_aw_valid_i),
    .ar_fire          (ar_fire),
    .tex_grant        (ar_grant[SourceTexHdr+:NumTex]),
    .tex_aged_q       (tex_aged_q),
    .display_request  (ar_request[SourceHdr+:2])
);

// HEADER CACHE AND BODY FETCH
module skf_cover_hdr_cache_tags #(
    parameter bit Texture = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lookup_merge,
    input logic update_valid,
    input logic update_drop,
    input logic update_hit
);

  c_mshr_secondary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_merge);

  // header updates from the write path
  c_tex_hdr_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  Texture && update_valid && !update_drop && update_hit);

  c_tex_hdr_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  Texture && update_valid && update_drop && update_hit);

endmodule

bind skf_hdr_cache_tags skf_cover_hdr_cache_tags #(
    .Texture(Texture)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lookup_merge(lookup_merge),
    .update_valid(hdr_update_valid_i),
    .update_drop (hdr_update_i.drop),
    .update_hit  (update_hit != '0)
);

module skf_cover_hdr_cache
  import skf_pkg::*;
#(
    parameter bit Texture = 1'b0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        check1_valid_q,
    input skf_hdr_t                    check_hdr,
    input skf_sb_fmt_t                 check_sb_fmt,
    input logic                        job_planned,
    input skf_sb_fmt_t                 job_sb_fmt,
    input logic        [NUM_TILES-1:0] job_mask
);

  // A masked texture job reads some but not all tiles of its window.
  logic masked_job;
  skf_code_e job_code;

  assign masked_job = Texture && job_planned && (job_mask != '0) && (job_mask != '1);
  assign job_code   = sb_code(job_sb_fmt);

  // header fault 3 from the plane bit alone
  c_plane_fault_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  check1_valid_q && (check_hdr.check == hdr_check_code(
      check_hdr
  )) && (check_hdr.mode == MODE_COMP) && (check_hdr.format == check_sb_fmt.format) &&
      (check_hdr.plane != check_sb_fmt.plane));

  // masked texture jobs
  c_tex_mask_r8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_R8);
  c_tex_mask_rg8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_RG8);
  c_tex_mask_rgb565 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_RGB565);
  c_tex_mask_rgba8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_RGBA8);
  c_tex_mask_rgb10a2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_RGB10A2);
  c_tex_mask_rgba16f :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_RGBA16F);
  c_tex_mask_y10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_Y10);
  c_tex_mask_uv10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked_job && job_code == CODE_UV10);

endmodule

bind skf_hdr_cache skf_cover_hdr_cache #(
    .Texture(Texture)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .check1_valid_q(check1_valid_q),
    .check_hdr     (check1_q.hdr),
    .check_sb_fmt  (check1_q.sb_fmt),
    .job_planned   (check3_valid_q && check3_ready),
    .job_sb_fmt    (check3_job.sb_fmt),
    .job_mask      (check3_job.tile_mask)
);

module skf_cover_hdr_cache_issue
  import skf_pkg::*;
#(
    parameter bit Texture = 1'b0,
    parameter int unsigned RankW = 4,
    localparam int unsigned RunW = 1 + BEAT_W + BEATS_W
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           head_valid,
    input logic                           job_push_ready,
    input logic                           head_needs_body,
    input logic                           room_ok,
    input logic                           lead_ok,
    input logic                           run_issue,
    input logic                           run_first,
    input logic [NUM_TILES-1:0][RunW-1:0] head_runs,
    input logic [    RankW-1:0]           last_run
);

  logic body_wait;
  logic delta_run;  // a run of the head job lies in the delta region

  assign body_wait = head_valid && job_push_ready && head_needs_body;

  // The delta flag is the top bit of each run.
  always_comb begin
    delta_run = 1'b0;
    for (int run = 0; run < NUM_TILES; run++) begin
      if ((RankW'(run) <= last_run) && head_runs[run][RunW-1]) delta_run = 1'b1;
    end
  end

  c_body_held_by_lead :
  cover property (@(posedge clk_i) disable iff (!rst_ni) body_wait && room_ok && !lead_ok);

  c_body_held_by_room :
  cover property (@(posedge clk_i) disable iff (!rst_ni) body_wait && !room_ok);

  c_tex_runs_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  Texture && run_issue && !run_first && delta_run);

endmodule

bind skf_hdr_cache_issue skf_cover_hdr_cache_issue #(
    .Texture(Texture),
    .RankW  (RankW)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .head_valid     (head_valid),
    .job_push_ready (job_push_ready),
    .head_needs_body(head_needs_body),
    .room_ok        (room_ok),
    .lead_ok        (lead_ok),
    .run_issue      (run_issue),
    .run_first      (run_first),
    .head_runs      (head_runs),
    .last_run       (head.last_run)
);

// BODY GATHER
module skf_cover_dec_gather (
    input logic clk_i,
    input logic rst_ni,
    input logic fetch_take_i,
    input logic fetch_emit_o
);

  // Fetched beats taken for the packed beat not yet emitted, one per run
  logic [4:0] pieces_q;
  logic gathered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pieces_q <= '0;
    end else if (fetch_take_i) begin
      pieces_q <= fetch_emit_o ? '0 : pieces_q + 5'd1;
    end
  end

  assign gathered = fetch_take_i && fetch_emit_o;

  c_gather_two_runs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gathered && (pieces_q == 5'd1));
  c_gather_three_runs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gathered && (pieces_q == 5'd2));
  c_gather_four_or_more_runs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gathered && (pieces_q >= 5'd3));

endmodule

bind skf_dec_gather skf_cover_dec_gather u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fetch_take_i(fetch_take_i),
    .fetch_emit_o(fetch_emit_o)
);

// FRAME, INVALIDATE AND COUNTERS
module skf_cover_regs
  import skf_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            hold_o,
    input logic                            drain_frame_q,
    input logic                            idle_i,
    input logic                            apply,
    input logic             [NUM_SURF-1:0] drain_mask_q,
    input logic                            count_valid_i,
    input skf_count_event_t                count_i,
    input logic                            pool_log_valid_i,
    input skf_pool_log_t                   pool_log_i
);

  c_frame_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_o && drain_frame_q && !idle_i);

  c_invalidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply && (drain_mask_q != '0));

  c_tile_elim_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  count_valid_i && (count_i.tiles_kept != '0));

  // pool events
  c_pool_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pool_log_valid_i && (pool_log_i.cause == POOL_CAUSE_EMPTY));
  c_leak_old_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pool_log_valid_i && (pool_log_i.cause == POOL_CAUSE_OLD));

endmodule

bind skf_regs skf_cover_regs u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hold_o       (hold_o),
    .drain_frame_q(drain_frame_q),
    .idle_i       (idle_i),
    .apply        (apply),
    .drain_mask_q (drain_mask_q),
    .count_valid_i(count_valid_i),
    .count_i      (count_i),
    .pool_log_valid_i(pool_log_valid_i),
    .pool_log_i      (pool_log_i)
);

// BODY POOL
module skf_cover_pool
  import skf_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             alloc_fire,
    input skf_alloc_req_t                   alloc_i,
    input skf_alloc_rsp_t                   alloc_rsp_o,
    input logic           [NUM_CLASSES-1:0] wait_q,
    input logic           [NUM_CLASSES-1:0] discard,
    input logic           [NUM_CLASSES-1:0] broken_q
);

  // An allocation waited on a refill if any decision of it found the chosen queue empty.
  logic waited_q;
  logic [NUM_CLASSES-1:0] broken_seen_q;
  logic served;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q      <= 1'b0;
      broken_seen_q <= '0;
    end else begin
      if (alloc_fire) waited_q <= 1'b0;
      else if (wait_q != '0) waited_q <= 1'b1;
      broken_seen_q <= broken_q;
    end
  end

  assign served = alloc_fire && alloc_rsp_o.ok;

  // allocation outcomes
  c_alloc_own_class :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  served && (alloc_rsp_o.block.block_class == alloc_i.min_class));
  c_alloc_larger_class :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  served && (alloc_rsp_o.block.block_class > alloc_i.min_class));
  c_alloc_after_refill_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served && waited_q);
  c_alloc_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire && !alloc_rsp_o.ok);

  // ring entries and refills
  c_bad_entry_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) discard != '0);
  c_refill_failed_twice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (broken_q & ~broken_seen_q) != '0);

endmodule

bind skf_pool skf_cover_pool u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .alloc_fire (alloc_fire),
    .alloc_i    (alloc_i),
    .alloc_rsp_o(alloc_rsp_o),
    .wait_q     (wait_q),
    .discard    (discard),
    .broken_q   (broken_q)
);

module skf_cover_pool_free (
    input logic clk_i,
    input logic rst_ni,
    input logic retry_go,
    input logic retire,
    input logic retire_failed,
    input logic retire_leak,
    input logic request_valid_q,
    input logic request_leak,
    input logic request_drop,
    input logic request_bad_class,
    input logic request_full,
    input logic request_held
);

  c_free_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_go);
  c_held_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && retire_failed);

  // leaks by cause
  c_leak_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  request_drop && request_full && !request_bad_class && !request_held);
  c_leak_held_tail_new :
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_drop && request_held);
  c_leak_held_tail_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire_leak && !retire_failed);
  c_leak_free_leak :
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_valid_q && request_leak);

endmodule

bind skf_pool_free skf_cover_pool_free u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .retry_go         (retry_go),
    .retire           (retire),
    .retire_failed    (flight_failed_q[retire_ptr_q]),
    .retire_leak      (retire_leak),
    .request_valid_q  (request_valid_q),
    .request_leak     (request_leak),
    .request_drop     (request_drop),
    .request_bad_class(request_bad_class),
    .request_full     (request_full),
    .request_held     (request_held)
);

// TEXTURE WRITES
module skf_cover_tex_wr_sink (
    input logic clk_i,
    input logic rst_ni,
    input logic aw_fire
);

  c_tex_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire);

endmodule

bind skf_tex_wr_sink skf_cover_tex_wr_sink u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .aw_fire(aw_fire)
);

`default_nettype wire
