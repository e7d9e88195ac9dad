// Per-ID return of read pieces in burst order, from the slots, the pass-through queue or zeros.
module skf_rd_return #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    output logic                                                 idle_o,
    // pieces from the read front
    input  skf_pkg::skf_piece_t                                  piece_i,
    input  logic                                                 piece_valid_i,
    output logic                                                 piece_ready_o,
    output logic                       [  skf_pkg::SLV_ID_W-1:0] burst_done_id_o,
    output logic                                                 burst_done_valid_o,
    // slot of the piece at the intake, and the surface piece taken into it
    input  skf_pkg::skf_rd_slot_pick_t                           pick_i,
    output logic                                                 take_o,
    // piece leaving its slot
    output logic                                                 detach_o,
    output logic                       [skf_pkg::SLOT_IDX_W-1:0] detach_slot_o,
    // state of the next beat to return: row of the SB in its slot
    output logic                       [skf_pkg::SLOT_IDX_W-1:0] beat_slot_o,
    output logic                       [    skf_pkg::BEAT_W-1:0] beat_row_o,
    input  logic                                                 beat_written_i,
    input  logic                                                 beat_err_i,
    // slot reads, data one cycle later
    output skf_pkg::skf_rd_slot_read_t                           slot_read_o,
    output logic                                                 slot_read_valid_o,
    input  logic                       [    skf_pkg::DATA_W-1:0] slot_read_data_i,
    // pass-through read data (class PT)
    input  skf_pkg::skf_axi_mst_r_t                              pt_r_i,
    input  logic                                                 pt_r_valid_i,
    output logic                                                 pt_pop_o,
    // slave read data
    output skf_pkg::skf_axi_slv_r_t                              r_o,
    output logic                                                 r_valid_o,
    input  logic                                                 r_ready_i
);

  import skf_pkg::*;

  localparam int unsigned NumEntry = cfg_field(Cfg, CfgPieceQueue);
  localparam int unsigned NumId = 1 << SLV_ID_W;
  localparam int unsigned EntryW = $clog2(NumEntry);
  localparam int unsigned CountW = $clog2(NumEntry + 1);
  localparam int unsigned OutDepth = 3;  // output register and two skid entries
  localparam int unsigned SkidCountW = 2;

  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic pt;
    logic err;
    logic [SB_OFS_W-1:0] offset;
    logic [2:0] size;
    logic [SB_OFS_W-1:0] wrap_mask;
    logic [8:0] beats;
    logic burst_last;
  } entry_t;

  typedef enum logic [1:0] {
    SourceSlot = 2'd0,
    SourcePt   = 2'd1,
    SourceZero = 2'd2
  } source_e;

  // PIECE TABLE AND PER-ID LISTS
  entry_t [NumEntry-1:0] entry_q;
  logic [NumEntry-1:0] entry_free_q;
  logic [NumEntry-1:0][EntryW-1:0] next_q;
  logic [NumId-1:0][EntryW-1:0] head_q;
  logic [NumId-1:0][EntryW-1:0] tail_q;
  logic [NumId-1:0] nonempty_q;
  logic [NumId-1:0] head_pt_q;  // copy of entry_q[head_q[k]].pt
  logic [NumId-1:0][CountW-1:0] id_bursts_q;  // bursts taken in and not yet issued
  logic [CountW-1:0] total_bursts_q;
  logic open_valid_q;  // a burst whose last piece has not been taken
  logic [SLV_ID_W-1:0] open_id_q;

  // RETURN STATE
  logic current_valid_q;
  logic current_have_q;  // current_entry_q holds the burst's next piece
  logic [SLV_ID_W-1:0] current_id_q;
  logic [EntryW-1:0] current_entry_q;
  entry_t current_piece_q;  // copy of entry_q[current_entry_q]
  logic [SB_OFS_W-1:0] current_offset_q;
  logic [8:0] current_left_q;
  logic current_last_q;  // current_left_q is one
  logic [SLOT_IDX_W-1:0] ram_slot_q;  // slot RAM read slot
  logic [BEAT_W-1:0] ram_row_q;  // slot RAM read row
  logic selected_valid_q;
  logic [SLV_ID_W-1:0] selected_id_q;
  logic [EntryW-1:0] selected_entry_q;

  // PASS-THROUGH QUEUE
  skf_rd_pt_head_t pt_head;
  logic pt_order_pop;
  logic pt_pop_select;  // a selected burst leaves the pass-through order
  logic pt_pop_continue;  // the current ID goes straight on to its next pass-through burst
  logic [DATA_W-1:0] pt_rdata;
  logic pt_idle;

  // READ PIPELINE AND OUTPUT
  logic read_valid_q;
  logic [SLV_ID_W-1:0] read_id_q;
  logic read_last_q;
  logic [1:0] read_resp_q;
  source_e read_source_q;
  skf_axi_slv_r_t read_beat;
  logic out_valid_q;
  skf_axi_slv_r_t out_q;
  skf_axi_slv_r_t skid_head;
  logic skid_valid;
  logic skid_ready;
  logic skid_push;
  logic skid_pop;
  logic [SkidCountW-1:0] skid_count;
  logic out_pop;
  logic out_load;
  logic burst_done_valid_q;
  logic [SLV_ID_W-1:0] burst_done_id_q;

  // INTAKE
  logic piece_surface;
  logic [EntryW-1:0] new_entry;
  logic take;
  entry_t new_piece;

  assign piece_surface = !piece_i.pt && !piece_i.err;

  always_comb begin
    new_entry = '0;
    for (int e = NumEntry - 1; e >= 0; e--) begin
      if (entry_free_q[e]) new_entry = EntryW'(e);
    end
  end

  assign piece_ready_o = (entry_free_q != '0) && (!piece_surface || pick_i.hit || pick_i.free);
  assign take = piece_valid_i && piece_ready_o;

  always_comb begin
    new_piece            = '0;
    new_piece.slot       = pick_i.slot;
    new_piece.pt         = piece_i.pt;
    new_piece.err        = piece_i.err;
    new_piece.offset     = piece_i.offset;
    new_piece.size       = piece_i.size;
    new_piece.wrap_mask  = piece_i.wrap_mask;
    new_piece.beats      = piece_i.beats;
    new_piece.burst_last = piece_i.burst_last;
  end

  // RETURN SELECTION
  // An ID may start its head burst once every piece of that burst holds a slot, or when the
  // burst is the oldest one left. Only the youngest burst can still miss pieces. A pass-through
  // burst also has to be the next one in the pass-through order.
  logic [NumId-1:0] id_request;
  logic [NumId-1:0] id_grant;
  logic id_grant_valid;
  logic [SLV_ID_W-1:0] grant_id;
  logic selected_load;

  always_comb begin
    for (int k = 0; k < NumId; k++) begin
      id_request[k] = nonempty_q[k] && !(current_valid_q && (current_id_q == SLV_ID_W'(k)));
      if (open_valid_q && (open_id_q == SLV_ID_W'(k)) && (id_bursts_q[k] == CountW'(1)) &&
          (total_bursts_q != CountW'(1))) begin
        id_request[k] = 1'b0;
      end
      if (head_pt_q[k] && !(pt_head.next_valid && (pt_head.next_id == SLV_ID_W'(k)))) begin
        id_request[k] = 1'b0;
      end
    end
    grant_id = '0;
    for (int k = 0; k < NumId; k++) begin
      if (id_grant[k]) grant_id = SLV_ID_W'(k);
    end
  end

  skf_rr_arb #(
      .NumReq(NumId)
  ) u_id_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (id_request),
      .accept_i(selected_load),
      .grant_o (id_grant),
      .grant_index_o(),
      .valid_o (id_grant_valid)
  );

  assign selected_load = !selected_valid_q && id_grant_valid;

  // BEAT ISSUE
  logic [BEAT_W-1:0] beat_row;
  logic beat_avail;
  logic out_room;
  logic issue;
  logic issue_pt;
  logic piece_end;
  logic burst_end;
  logic [SB_OFS_W-1:0] step;
  logic [SB_OFS_W-1:0] next_offset;
  logic [EntryW-1:0] current_next_entry;
  entry_t next_piece;
  entry_t selected_piece;
  logic current_load;
  logic [EntryW-1:0] load_entry;
  entry_t load_piece;
  logic has_next_piece;
  logic append_current;
  logic next_burst_ready;
  logic continue_id;
  logic detach;
  source_e issue_source;
  logic [1:0] issue_resp;

  assign beat_row = current_offset_q[SB_OFS_W-1:BEAT_SHIFT];
  assign beat_slot_o = current_piece_q.slot;
  assign beat_row_o = beat_row;
  assign step = SB_OFS_W'(1) << current_piece_q.size;
  assign next_offset = (current_offset_q & ~current_piece_q.wrap_mask) |
      ((current_offset_q + step) & current_piece_q.wrap_mask);

  always_comb begin
    if (current_piece_q.err) beat_avail = 1'b1;
    else if (current_piece_q.pt) beat_avail = pt_head.beat_valid;
    else beat_avail = beat_written_i;
  end

  // Issue needs room for every beat already in the RAM read stage, so the output never
  // overflows and r_ready_i does not reach the RAM address.
  assign out_room = (SkidCountW'(out_valid_q) + skid_count + SkidCountW'(read_valid_q)) <
      SkidCountW'(OutDepth);
  assign issue = current_valid_q && current_have_q && beat_avail && out_room;
  assign issue_pt = issue && current_piece_q.pt;
  assign piece_end = issue && current_last_q;
  assign burst_end = piece_end && current_piece_q.burst_last;
  assign detach = piece_end && !current_piece_q.pt && !current_piece_q.err;

  assign current_next_entry = next_q[current_entry_q];
  assign next_piece = entry_q[current_next_entry];
  assign selected_piece = entry_q[selected_entry_q];
  assign has_next_piece = (tail_q[current_id_q] != current_entry_q);
  assign append_current = take && (piece_i.id == current_id_q);

  // The same ID goes on to its next burst without a bubble when no other ID is waiting.
  assign next_burst_ready = !(open_valid_q && (open_id_q == current_id_q) &&
                              (id_bursts_q[current_id_q] == CountW'(2))) ||
      (total_bursts_q == CountW'(2));
  assign continue_id = !selected_valid_q && (id_bursts_q[current_id_q] >= CountW'(2)) &&
      next_burst_ready &&
      (!next_piece.pt || (pt_head.next_valid && (pt_head.next_id == current_id_q)));

  // A pass-through burst leaves the pass-through order once it is selected, so the next one can
  // be selected while it returns.
  assign pt_pop_select = selected_load && ((id_grant & head_pt_q) != '0);
  assign pt_pop_continue = burst_end && !selected_valid_q && continue_id && next_piece.pt;
  assign pt_order_pop = pt_pop_select || pt_pop_continue;

  always_comb begin
    issue_source = SourceSlot;
    issue_resp   = RESP_OKAY;
    if (current_piece_q.err) begin
      issue_source = SourceZero;
      issue_resp   = RESP_SLVERR;
    end else if (current_piece_q.pt) begin
      issue_source = SourcePt;
      issue_resp   = pt_head.resp;
    end else if (beat_err_i) begin
      issue_source = SourceZero;
      issue_resp   = RESP_SLVERR;
    end
  end

  // PIECE LOAD
  // The piece is copied out of the table together with its entry number, so the table read
  // stays off the issue and piece-end path. Table entries never change while allocated.
  always_comb begin
    current_load = 1'b0;
    load_entry   = current_next_entry;
    load_piece   = next_piece;
    if (piece_end) begin
      if (burst_end) begin
        if (selected_valid_q) begin
          current_load = 1'b1;
          load_entry   = selected_entry_q;
          load_piece   = selected_piece;
        end else begin
          current_load = continue_id;
        end
      end else if (has_next_piece) begin
        current_load = 1'b1;
      end else if (append_current) begin
        current_load = 1'b1;
        load_entry   = new_entry;
        load_piece   = new_piece;
      end
    end else if (!current_valid_q && selected_valid_q) begin
      current_load = 1'b1;
      load_entry   = selected_entry_q;
      load_piece   = selected_piece;
    end else if (current_valid_q && !current_have_q && append_current) begin
      current_load = 1'b1;
      load_entry   = new_entry;
      load_piece   = new_piece;
    end
  end

  // RETURN CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q  <= 1'b0;
      current_have_q   <= 1'b0;
      current_id_q     <= '0;
      current_entry_q  <= '0;
      current_piece_q  <= '0;
      current_offset_q <= '0;
      current_left_q   <= '0;
      current_last_q   <= 1'b0;
      ram_slot_q       <= '0;
      ram_row_q        <= '0;
      selected_valid_q <= 1'b0;
      selected_id_q    <= '0;
      selected_entry_q <= '0;
    end else begin
      if (selected_load) begin
        selected_valid_q <= 1'b1;
        selected_id_q    <= grant_id;
        selected_entry_q <= head_q[grant_id];
      end

      if (issue) begin
        current_offset_q <= next_offset;
        current_left_q   <= current_left_q - 9'd1;
        current_last_q   <= (current_left_q == 9'd2);
        if (burst_end) begin
          if (selected_valid_q) begin
            current_id_q     <= selected_id_q;
            selected_valid_q <= 1'b0;
          end else if (!continue_id) begin
            current_valid_q <= 1'b0;
            current_have_q  <= 1'b0;
          end
        end else if (piece_end && !has_next_piece && !append_current) begin
          current_have_q <= 1'b0;
        end
      end else if (!current_valid_q && selected_valid_q) begin
        current_valid_q  <= 1'b1;
        current_have_q   <= 1'b1;
        current_id_q     <= selected_id_q;
        selected_valid_q <= 1'b0;
      end else if (current_valid_q && !current_have_q && append_current) begin
        current_have_q <= 1'b1;
      end

      if (current_load) begin
        current_entry_q  <= load_entry;
        current_piece_q  <= load_piece;
        current_offset_q <= load_piece.offset;
        current_left_q   <= load_piece.beats;
        current_last_q   <= (load_piece.beats == 9'd1);
      end

      // The slot RAM address has registers of its own, so the read address pins of the slot
      // macros do not load the written-row lookup and the issue logic behind it. Pass-through
      // pieces leave them alone, which also keeps synthesis from merging them with
      // current_piece_q and current_offset_q.
      if (current_load && !load_piece.pt) begin
        ram_slot_q <= load_piece.slot;
        ram_row_q  <= load_piece.offset[SB_OFS_W-1:BEAT_SHIFT];
      end else if (issue && !current_piece_q.pt) begin
        ram_row_q <= next_offset[SB_OFS_W-1:BEAT_SHIFT];
      end
    end
  end

  // PIECE TABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= '0;
      entry_free_q   <= '1;
      next_q         <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      nonempty_q     <= '0;
      head_pt_q      <= '0;
      id_bursts_q    <= '0;
      total_bursts_q <= '0;
      open_valid_q   <= 1'b0;
      open_id_q      <= '0;
    end else begin
      if (piece_end) begin
        entry_free_q[current_entry_q] <= 1'b1;
        if (head_q[current_id_q] == tail_q[current_id_q]) nonempty_q[current_id_q] <= 1'b0;
        else begin
          head_q[current_id_q]    <= next_q[head_q[current_id_q]];
          head_pt_q[current_id_q] <= entry_q[next_q[head_q[current_id_q]]].pt;
        end
      end

      if (take) begin
        entry_q[new_entry]      <= new_piece;
        entry_free_q[new_entry] <= 1'b0;
        tail_q[piece_i.id]      <= new_entry;
        nonempty_q[piece_i.id]  <= 1'b1;
        if (!nonempty_q[piece_i.id] ||
            (piece_end && (piece_i.id == current_id_q) &&
             (head_q[current_id_q] == tail_q[current_id_q])))
        begin
          head_q[piece_i.id]    <= new_entry;
          head_pt_q[piece_i.id] <= new_piece.pt;
        end else begin
          next_q[tail_q[piece_i.id]] <= new_entry;
        end
        if (piece_i.burst_first && !piece_i.burst_last) begin
          open_valid_q <= 1'b1;
          open_id_q    <= piece_i.id;
        end else if (piece_i.burst_last) begin
          open_valid_q <= 1'b0;
        end
      end

      for (int k = 0; k < NumId; k++) begin
        if (take && piece_i.burst_first && (piece_i.id == SLV_ID_W'(k))) begin
          if (!(burst_end && (current_id_q == SLV_ID_W'(k))))
            id_bursts_q[k] <= id_bursts_q[k] + 1'b1;
        end else if (burst_end && (current_id_q == SLV_ID_W'(k))) begin
          id_bursts_q[k] <= id_bursts_q[k] - 1'b1;
        end
      end
      if (take && piece_i.burst_first && !burst_end) total_bursts_q <= total_bursts_q + 1'b1;
      else if (burst_end && !(take && piece_i.burst_first)) total_bursts_q <= total_bursts_q - 1'b1;
    end
  end

  // SLOT SIDE
  assign take_o = take && piece_surface;
  assign detach_o = detach;
  assign detach_slot_o = current_piece_q.slot;
  assign slot_read_valid_o = issue && (issue_source == SourceSlot);
  assign slot_read_o.slot = ram_slot_q;
  assign slot_read_o.row = ram_row_q;

  // PASS-THROUGH QUEUE
  skf_rd_buf_pt #(
      .Cfg(Cfg)
  ) u_pt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .idle_o      (pt_idle),
      .pt_r_i      (pt_r_i),
      .pt_r_valid_i(pt_r_valid_i),
      .pt_pop_o    (pt_pop_o),
      .order_id_i  (piece_i.id),
      .order_push_i(take && piece_i.pt),
      .order_pop_i (pt_order_pop),
      .head_o      (pt_head),
      .read_i      (issue_pt),
      .read_data_o (pt_rdata)
  );

  // READ STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_id_q     <= current_id_q;
      read_last_q   <= burst_end;
      read_resp_q   <= issue_resp;
      read_source_q <= issue_source;
    end
  end

  always_comb begin
    read_beat      = '0;
    read_beat.id   = read_id_q;
    read_beat.resp = read_resp_q;
    read_beat.last = read_last_q;
    unique case (read_source_q)
      SourceSlot: read_beat.data = slot_read_data_i;
      SourcePt: read_beat.data = pt_rdata;
      default: read_beat.data = '0;
    endcase
  end

  // OUTPUT REGISTER AND SKID
  assign out_pop   = out_valid_q && r_ready_i;
  assign out_load  = !out_valid_q || out_pop;
  assign skid_pop  = out_load && skid_valid;
  assign skid_push = read_valid_q && (!out_load || skid_valid);

  skf_fifo #(
      .data_t(skf_axi_slv_r_t),
      .Depth (OutDepth - 1)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (read_beat),
      .in_valid_i (skid_push),
      .in_ready_o (skid_ready),
      .out_data_o (skid_head),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .count_o    (skid_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q        <= 1'b0;
      burst_done_valid_q <= 1'b0;
      burst_done_id_q    <= '0;
    end else begin
      if (out_load) out_valid_q <= skid_valid || read_valid_q;
      burst_done_valid_q <= out_pop && out_q.last;
      if (out_pop && out_q.last) burst_done_id_q <= out_q.id;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      if (skid_valid) out_q <= skid_head;
      else if (read_valid_q) out_q <= read_beat;
    end
  end

  assign r_o = out_q;
  assign r_valid_o = out_valid_q;
  assign burst_done_valid_o = burst_done_valid_q;
  assign burst_done_id_o = burst_done_id_q;

  // IDLE
  assign idle_o = (entry_free_q == '1) && !current_valid_q && !selected_valid_q && pt_idle &&
      !read_valid_q && !out_valid_q && !skid_valid;

  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = skid_ready;  // room is checked before issue
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_piece_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   piece_valid_i && !piece_ready_o |=> piece_valid_i && $stable(
      piece_i
  ));
  a_piece_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> piece_i.beats != '0);
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));
  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_o |-> !$isunknown(r_o));
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> skid_ready);
  a_pt_order_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_pop_select |-> !pt_pop_continue && pt_head.next_id == grant_id);
  a_pt_order_continue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_pop_continue |-> pt_head.next_id == current_id_q);
  a_burst_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_end |-> total_bursts_q != '0);
  a_current_piece_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   current_valid_q && current_have_q |-> !entry_free_q[current_entry_q] &&
                   (current_piece_q == entry_q[current_entry_q]));
  a_current_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   current_valid_q && current_have_q |-> current_left_q != '0 &&
                   (current_last_q == (current_left_q == 9'd1)));
  for (genvar k = 0; k < NumId; k++) begin : g_head_pt
    a_head_pt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     nonempty_q[k] |-> head_pt_q[k] == entry_q[head_q[k]].pt);
  end
  a_ram_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue && (issue_source == SourceSlot) |-> ram_slot_q == current_piece_q.slot &&
                   ram_row_q == beat_row);
`endif

endmodule
