// Assembly buffers: allocation, byte-valid masks, closing, merge writes, body read-out and release.
module skf_ab_ctrl #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumAb = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumAb),
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit),
    localparam int unsigned NumReaders = 2  // read fronts: display, texture
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // fill beats from the write slave
    input  logic                                            fill_valid_i,
    input  skf_pkg::skf_key_t                               fill_key_i,
    input  skf_pkg::skf_sb_fmt_t                            fill_sb_fmt_i,
    input  logic                    [  skf_pkg::BEAT_W-1:0] fill_row_i,
    input  logic                    [  skf_pkg::DATA_W-1:0] fill_data_i,
    input  logic                    [  skf_pkg::STRB_W-1:0] fill_strb_i,
    output logic                                            fill_ready_o,
    // SBs that the burst in progress can still write
    input  logic                                            pin_valid_i,
    input  skf_pkg::skf_key_t                               pin_lo_i,
    input  skf_pkg::skf_key_t                               pin_hi_i,
    input  logic                                            front_busy_i,
    // close requests and older writes of the same SB
    input  skf_pkg::skf_key_t       [       NumReaders-1:0] close_req_i,
    input  logic                    [       NumReaders-1:0] close_req_valid_i,
    input  logic                                            close_all_i,
    input  logic                    [        NumCommit-1:0] ce_valid_i,
    input  skf_pkg::skf_key_t       [        NumCommit-1:0] ce_key_i,
    // buffer state
    output logic                    [            NumAb-1:0] ab_busy_o,
    output skf_pkg::skf_key_t       [            NumAb-1:0] ab_key_o,
    output logic                    [            NumAb-1:0] ab_free_o,
    output skf_pkg::skf_ab_event_t                          ab_alloc_o,
    output logic                                            ab_alloc_valid_o,
    output skf_pkg::skf_ab_event_t                          prefetch_start_o,
    output logic                                            prefetch_start_valid_o,
    output skf_pkg::skf_ab_close_t                          ab_close_o,
    output logic                                            ab_close_valid_o,
    // encode pass
    output skf_pkg::skf_enc_beat_t                          enc_beat_o,
    output logic                                            enc_beat_valid_o,
    input  logic                                            enc_beat_ready_i,
    input  skf_pkg::skf_ab_write_t                          enc_write_i,
    input  logic                                            enc_write_valid_i,
    // merge writes
    // verilator lint_off UNUSEDSIGNAL
    // The decoder already writes zeros on a faulty job, so its error flag is not needed here.
    input  skf_pkg::skf_dec_write_t                         dec_write_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            dec_write_valid_i,
    // body read-out and release
    input  skf_pkg::skf_ab_read_t                           ab_read_i,
    input  logic                                            ab_read_valid_i,
    output logic                    [  skf_pkg::DATA_W-1:0] ab_read_data_o,
    input  logic                    [skf_pkg::AB_IDX_W-1:0] ab_release_i,
    input  logic                                            ab_release_valid_i,
    output logic                                            idle_o
);

  import skf_pkg::*;

  localparam int unsigned Rows = SB_BEATS_MAX;

  typedef enum logic [2:0] {
    AbFree,
    AbFill,
    AbMerge,   // closed partial, holes filled by the decoder
    AbQueued,  // waiting for the encode pass
    AbEncode,
    AbCommit   // body read-out by the write engine
  } ab_state_e;

  ab_state_e [NumAb-1:0] state_q;
  skf_key_t [NumAb-1:0] key_q;
  skf_sb_fmt_t [NumAb-1:0] sb_fmt_q;
  logic [NumAb-1:0] prefetch_done_q;
  logic [NumAb-1:0] close_pending_q;
  logic [STRB_W-1:0] mask_q[NumAb][Rows];
  logic [NumAb-1:0] older_q[NumAb];  // [i][j]: i written less recently than j
  logic drain_q;

  // lowest set bit as an index
  function automatic logic [AB_IDX_W-1:0] first_index(logic [NumAb-1:0] vector);
    logic [AB_IDX_W-1:0] index;
    index = '0;
    for (int ab = NumAb - 1; ab >= 0; ab--) begin
      if (vector[ab]) index = AB_IDX_W'(ab);
    end
    return index;
  endfunction

  function automatic logic [NumAb-1:0] onehot(logic [AB_IDX_W-1:0] index);
    return NumAb'(1) << index;
  endfunction

  // BUFFER LOOKUP
  logic [NumAb-1:0] is_fill;
  logic [NumAb-1:0] is_free;
  logic [NumAb-1:0] hit;
  logic fill_hit;
  logic fill_alloc;
  logic fill_go;
  logic need_buffer;
  logic [AB_IDX_W-1:0] fill_ab;
  logic [AB_IDX_W-1:0] alloc_ab;

  always_comb begin
    for (int ab = 0; ab < NumAb; ab++) begin
      is_fill[ab] = (state_q[ab] == AbFill);
      is_free[ab] = (state_q[ab] == AbFree);
      hit[ab] = is_fill[ab] && (key_q[ab] == fill_key_i);
    end
  end

  assign fill_hit = (hit != '0);
  assign alloc_ab = first_index(is_free);
  assign fill_ab = fill_hit ? first_index(hit) : alloc_ab;
  assign fill_alloc = fill_valid_i && !fill_hit && (is_free != '0);
  assign fill_go = fill_valid_i && (fill_hit || (is_free != '0));
  assign need_buffer = fill_valid_i && !fill_hit && (is_free == '0);
  assign fill_ready_o = fill_go;

  // FULL DETECTION
  logic [NumAb-1:0] full;

  always_comb begin
    for (int ab = 0; ab < NumAb; ab++) begin
      logic [Rows-1:0] row_full;
      logic [  Rows:0] used_rows;
      used_rows = ((Rows + 1)'(1) << sb_beats(sb_fmt_q[ab])) - 1'b1;
      for (int row = 0; row < Rows; row++) begin
        row_full[row] = (&mask_q[ab][row]) || !used_rows[row];
      end
      full[ab] = &row_full;
    end
  end

  // MERGE WRITE STAGE
  logic dec_valid_q;
  logic [AB_IDX_W-1:0] dec_ab_q;
  logic [BEAT_W-1:0] dec_row_q;
  logic dec_last_q;
  logic [DATA_W-1:0] dec_data_q;
  logic merge_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_ab_q    <= '0;
      dec_row_q   <= '0;
      dec_last_q  <= 1'b0;
    end else begin
      dec_valid_q <= dec_write_valid_i && dec_write_i.to_ab;
      if (dec_write_valid_i && dec_write_i.to_ab) begin
        dec_ab_q   <= AB_IDX_W'(dec_write_i.dest);
        dec_row_q  <= dec_write_i.beat;
        dec_last_q <= dec_write_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_write_valid_i && dec_write_i.to_ab) dec_data_q <= dec_write_i.data;
  end

  assign merge_done = dec_valid_q && dec_last_q;

  // CLOSE SELECTION
  // A buffer written by the beat in this cycle stays open, and a full close waits one cycle when a
  // merge completes, because the encode queue takes one buffer a cycle.
  logic [NumAb-1:0] closable;
  logic [NumAb-1:0] pinned;
  logic [NumAb-1:0] full_pick;
  logic [NumAb-1:0] pending_pick;
  logic [NumAb-1:0] spare;
  logic [NumAb-1:0] oldest_pick;
  logic close_go;
  logic [AB_IDX_W-1:0] close_ab;
  logic close_full;

  always_comb begin
    for (int ab = 0; ab < NumAb; ab++) begin
      pinned[ab] = pin_valid_i && ((key_q[ab] == pin_lo_i) || (key_q[ab] == pin_hi_i));
      closable[ab] = is_fill[ab] && prefetch_done_q[ab] && !(fill_valid_i && hit[ab]) &&
          !(full[ab] && merge_done);
      full_pick[ab] = closable[ab] && full[ab];
      pending_pick[ab] = closable[ab] && !pinned[ab] && (close_pending_q[ab] || drain_q);
      spare[ab] = closable[ab] && !pinned[ab];
    end
    for (int ab = 0; ab < NumAb; ab++) begin
      oldest_pick[ab] = need_buffer && spare[ab];
      for (int other = 0; other < NumAb; other++) begin
        if (other != ab && spare[other] && !older_q[ab][other]) oldest_pick[ab] = 1'b0;
      end
    end
  end

  always_comb begin
    close_go = 1'b1;
    if (full_pick != '0) close_ab = first_index(full_pick);
    else if (pending_pick != '0) close_ab = first_index(pending_pick);
    else if (oldest_pick != '0) close_ab = first_index(oldest_pick);
    else begin
      close_ab = '0;
      close_go = 1'b0;
    end
    close_full = full[close_ab];
  end

  // PREFETCH START
  // A buffer waits while another buffer or a commit entry holds its key.
  logic [NumAb-1:0] prefetch_ready;
  logic prefetch_go;
  logic [AB_IDX_W-1:0] prefetch_ab;

  always_comb begin
    for (int ab = 0; ab < NumAb; ab++) begin
      logic conflict;
      conflict = 1'b0;
      for (int other = 0; other < NumAb; other++) begin
        if (other != ab && !is_free[other] && key_q[other] == key_q[ab]) conflict = 1'b1;
      end
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (ce_valid_i[entry] && ce_key_i[entry] == key_q[ab]) conflict = 1'b1;
      end
      prefetch_ready[ab] = is_fill[ab] && !prefetch_done_q[ab] && !conflict;
    end
  end

  assign prefetch_go = (prefetch_ready != '0);
  assign prefetch_ab = first_index(prefetch_ready);

  // ENCODE PASS
  logic enc_push;
  logic [AB_IDX_W-1:0] enc_push_ab;
  logic enc_start;
  logic [AB_IDX_W-1:0] enc_start_ab;
  logic enc_done;
  logic [AB_IDX_W-1:0] enc_done_ab;
  logic enc_rd_en;
  logic [AB_IDX_W-1:0] enc_rd_ab;
  logic [BEAT_W-1:0] enc_rd_beat;
  logic [NumAb-1:0][DATA_W-1:0] rd_data;
  logic enc_idle;

  assign enc_push = (close_go && close_full) || merge_done;
  assign enc_push_ab = merge_done ? dec_ab_q : close_ab;

  skf_ab_enc #(
      .NumAb(NumAb)
  ) u_enc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (enc_push),
      .push_ab_i    (enc_push_ab),
      .ab_sb_fmt_i  (sb_fmt_q),
      .start_valid_o(enc_start),
      .start_ab_o   (enc_start_ab),
      .done_valid_o (enc_done),
      .done_ab_o    (enc_done_ab),
      .rd_en_o      (enc_rd_en),
      .rd_ab_o      (enc_rd_ab),
      .rd_beat_o    (enc_rd_beat),
      .rd_data_i    (rd_data),
      .beat_o       (enc_beat_o),
      .beat_valid_o (enc_beat_valid_o),
      .beat_ready_i (enc_beat_ready_i),
      .idle_o       (enc_idle)
  );

  // BUFFER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= {NumAb{AbFree}};
      key_q           <= '0;
      sb_fmt_q        <= '0;
      prefetch_done_q <= '0;
      close_pending_q <= '0;
    end else begin
      for (int ab = 0; ab < NumAb; ab++) begin
        if (fill_alloc && alloc_ab == AB_IDX_W'(ab)) begin
          state_q[ab]         <= AbFill;
          key_q[ab]           <= fill_key_i;
          sb_fmt_q[ab]        <= fill_sb_fmt_i;
          prefetch_done_q[ab] <= 1'b0;
          close_pending_q[ab] <= 1'b0;
        end
        for (int reader = 0; reader < NumReaders; reader++) begin
          if (close_req_valid_i[reader] && is_fill[ab] && key_q[ab] == close_req_i[reader]) begin
            close_pending_q[ab] <= 1'b1;
          end
        end
        if (prefetch_go && prefetch_ab == AB_IDX_W'(ab)) prefetch_done_q[ab] <= 1'b1;
        if (close_go && close_ab == AB_IDX_W'(ab)) state_q[ab] <= close_full ? AbQueued : AbMerge;
        if (merge_done && dec_ab_q == AB_IDX_W'(ab)) state_q[ab] <= AbQueued;
        if (enc_start && enc_start_ab == AB_IDX_W'(ab)) state_q[ab] <= AbEncode;
        if (enc_done && enc_done_ab == AB_IDX_W'(ab)) state_q[ab] <= AbCommit;
        if (ab_release_valid_i && ab_release_i == AB_IDX_W'(ab)) state_q[ab] <= AbFree;
      end
    end
  end

  // Close requests from FRAME stay armed until the bursts accepted before it have drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (close_all_i) begin
      drain_q <= 1'b1;
    end else if (!front_busy_i && is_fill == '0) begin
      drain_q <= 1'b0;
    end
  end

  // LEAST RECENTLY WRITTEN ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ab = 0; ab < NumAb; ab++) begin
        for (int other = 0; other < NumAb; other++) older_q[ab][other] <= (ab < other);
      end
    end else if (fill_go) begin
      for (int other = 0; other < NumAb; other++) begin
        if (AB_IDX_W'(other) != fill_ab) begin
          older_q[fill_ab][other] <= 1'b0;
          older_q[other][fill_ab] <= 1'b1;
        end
      end
    end
  end

  // BYTE-VALID MASKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ab = 0; ab < NumAb; ab++) begin
        for (int row = 0; row < Rows; row++) mask_q[ab][row] <= '0;
      end
    end else begin
      for (int ab = 0; ab < NumAb; ab++) begin
        if (fill_go && fill_ab == AB_IDX_W'(ab)) begin
          for (int row = 0; row < Rows; row++) begin
            if (BEAT_W'(row) == fill_row_i) begin
              mask_q[ab][row] <= (fill_alloc ? '0 : mask_q[ab][row]) | fill_strb_i;
            end else if (fill_alloc) begin
              mask_q[ab][row] <= '0;
            end
          end
        end
        for (int row = 0; row < Rows; row++) begin
          if (dec_valid_q && dec_ab_q == AB_IDX_W'(ab) && dec_row_q == BEAT_W'(row)) begin
            mask_q[ab][row] <= '1;
          end
        end
      end
    end
  end

  // RAM WRITE PORTS
  // Fill, merge and encoder writes target buffers in different states, so each RAM takes at most
  // one of them a cycle.
  logic [NumAb-1:0] wr_en_q;
  logic [NumAb-1:0][BEAT_W-1:0] wr_row_q;
  logic [NumAb-1:0][DATA_W-1:0] wr_data_q;
  logic [NumAb-1:0][STRB_W-1:0] wr_strb_q;
  logic [STRB_W-1:0] hole_strb;

  always_comb begin
    hole_strb = '0;
    for (int ab = 0; ab < NumAb; ab++) begin
      for (int row = 0; row < Rows; row++) begin
        if (dec_ab_q == AB_IDX_W'(ab) && dec_row_q == BEAT_W'(row)) hole_strb = ~mask_q[ab][row];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int ab = 0; ab < NumAb; ab++) begin
        wr_en_q[ab] <= (fill_go && fill_ab == AB_IDX_W'(ab)) ||
            (dec_valid_q && dec_ab_q == AB_IDX_W'(ab)) ||
            (enc_write_valid_i && enc_write_i.ab == AB_IDX_W'(ab));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ab = 0; ab < NumAb; ab++) begin
      if (fill_go && fill_ab == AB_IDX_W'(ab)) begin
        wr_row_q[ab]  <= fill_row_i;
        wr_data_q[ab] <= fill_data_i;
        wr_strb_q[ab] <= fill_strb_i;
      end else if (dec_valid_q && dec_ab_q == AB_IDX_W'(ab)) begin
        wr_row_q[ab]  <= dec_row_q;
        wr_data_q[ab] <= dec_data_q;
        wr_strb_q[ab] <= hole_strb;
      end else if (enc_write_valid_i && enc_write_i.ab == AB_IDX_W'(ab)) begin
        wr_row_q[ab]  <= enc_write_i.beat;
        wr_data_q[ab] <= enc_write_i.data;
        wr_strb_q[ab] <= enc_write_i.strb;
      end
    end
  end

  // RAMS
  logic [AB_IDX_W-1:0] read_ab_q;

  for (genvar ab = 0; ab < NumAb; ab++) begin : g_ram
    logic engine_read;
    logic rd_en;
    logic [BEAT_W-1:0] rd_addr;

    assign engine_read = ab_read_valid_i && (ab_read_i.ab == AB_IDX_W'(ab));
    assign rd_en = engine_read || (enc_rd_en && enc_rd_ab == AB_IDX_W'(ab));
    assign rd_addr = engine_read ? ab_read_i.beat : enc_rd_beat;

    skf_ram_1r1w #(
        .Depth(Rows),
        .Width(DATA_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q[ab]),
        .wr_addr_i(wr_row_q[ab]),
        .wr_data_i(wr_data_q[ab]),
        .wr_strb_i(wr_strb_q[ab]),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data[ab])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ab_q <= '0;
    end else if (ab_read_valid_i) begin
      read_ab_q <= ab_read_i.ab;
    end
  end

  assign ab_read_data_o = rd_data[read_ab_q];

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_free_o              <= '0;
      ab_alloc_valid_o       <= 1'b0;
      ab_alloc_o             <= '0;
      prefetch_start_valid_o <= 1'b0;
      prefetch_start_o       <= '0;
      ab_close_valid_o       <= 1'b0;
      ab_close_o             <= '0;
    end else begin
      ab_free_o <= ab_release_valid_i ? onehot(ab_release_i) : '0;
      ab_alloc_valid_o <= fill_alloc;
      if (fill_alloc) begin
        ab_alloc_o.ab     <= alloc_ab;
        ab_alloc_o.key    <= fill_key_i;
        ab_alloc_o.sb_fmt <= fill_sb_fmt_i;
      end
      prefetch_start_valid_o <= prefetch_go;
      if (prefetch_go) begin
        prefetch_start_o.ab     <= prefetch_ab;
        prefetch_start_o.key    <= key_q[prefetch_ab];
        prefetch_start_o.sb_fmt <= sb_fmt_q[prefetch_ab];
      end
      ab_close_valid_o <= close_go;
      if (close_go) begin
        ab_close_o.ab      <= close_ab;
        ab_close_o.partial <= !close_full;
      end
    end
  end

  assign ab_busy_o = ~is_free;
  assign ab_key_o = key_q;
  assign idle_o = (is_free == '1) && enc_idle;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [NumAb-1:0] wr_targets_fill;
  logic [NumAb-1:0] wr_targets_dec;
  logic [NumAb-1:0] wr_targets_enc;

  assign wr_targets_fill = fill_go ? onehot(fill_ab) : '0;
  assign wr_targets_dec  = dec_valid_q ? onehot(dec_ab_q) : '0;
  assign wr_targets_enc  = enc_write_valid_i ? onehot(enc_write_i.ab) : '0;

  a_one_fill_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));
  a_write_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((wr_targets_fill & wr_targets_dec) | (wr_targets_fill & wr_targets_enc) |
                    (wr_targets_dec & wr_targets_enc)) == '0);
  a_dec_into_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_q |-> state_q[dec_ab_q] == AbMerge);
  a_enc_write_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_write_valid_i |->
                   state_q[enc_write_i.ab] inside {AbEncode, AbCommit});
  a_release_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_release_valid_i |-> state_q[ab_release_i] == AbCommit);
  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_read_valid_i |-> state_q[ab_read_i.ab] == AbCommit);
  a_read_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ab_read_valid_i && enc_rd_en && ab_read_i.ab == enc_rd_ab));
  a_close_after_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_go |-> prefetch_done_q[close_ab]);
  a_close_from_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_go |-> is_fill[close_ab]);
  a_enc_push_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_done && close_go && close_full));
  a_enc_start_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_start |-> state_q[enc_start_ab] == AbQueued);
  a_prefetch_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prefetch_go |-> !prefetch_done_q[prefetch_ab]);
  a_fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> !$isunknown(
      {fill_key_i, fill_row_i, fill_strb_i}
  ));
  a_fill_same_sb_fmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_valid_i && fill_hit |-> sb_fmt_q[fill_ab] == fill_sb_fmt_i);
  a_uv_video :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_valid_i && fill_sb_fmt_i.plane |-> fmt_video(
      fill_sb_fmt_i.format
  ));
`endif

endmodule
