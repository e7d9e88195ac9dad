module fv_wr_engine (
`ifdef FORMAL
    input logic        clk_i,
    input logic [14:0] choice_bits
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  function automatic skf_cfg_t small_cfg();
    skf_cfg_t cfg;
    cfg = SKF_CFG_DEFAULT;
    cfg.num_ab = 2;
    cfg.num_commit = 2;
    return cfg;
  endfunction

  localparam skf_cfg_t Cfg = small_cfg();
  localparam int unsigned NumCommit = 2;
  localparam int unsigned NumAb = 2;
  localparam int unsigned Kinds = 4;
  localparam int unsigned TagW = 4;  // write kind and buffer, carried in addresses and data
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam logic [1:0] KindBody = 2'd0;
  localparam logic [1:0] KindSig = 2'd1;
  localparam logic [1:0] KindHdr = 2'd2;
  localparam logic [1:0] KindPoison = 2'd3;  // written to the header address, told apart by order

  typedef struct packed {
    logic req_valid;
    logic req_ab;
    logic req_elim;
    logic req_poison;
    logic [1:0] req_beats;
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic b_entry;
    logic [1:0] b_resp;
    logic war_busy;
  } choice_t;

  typedef struct packed {
    logic entry;
    logic [1:0] kind;
    logic [TagW-1:0] tag;
    logic [1:0] beats;
  } burst_t;

  function automatic logic [TagW-1:0] tag(logic [1:0] kind, logic ab);
    return {kind, 1'b0, ab};
  endfunction

  // RESET AND FREE CHOICES
`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;
  choice_t choice;

  assign choice = choice_t'(choice_bits);
`else
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20000;
  choice_t choice;
  int unsigned cycle = 0;
  int unsigned headers = 0;
  int unsigned drops = 0;

  always @(negedge clk_i) begin
    choice <= choice_t'($urandom);
    if ($urandom % 8 != 0) choice.b_resp <= RESP_OKAY;  // mostly good responses
    cycle <= cycle + 1;
    if (cycle == RunCycles) begin
      $display("PASS fv_wr_engine %0d cycles, %0d headers written, %0d entries dropped", cycle,
               headers, drops);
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

  // DESIGN
  skf_commit_req_t commit_req;
  logic commit_req_valid;
  logic commit_req_ready;
  skf_ab_read_t ab_read;
  logic ab_read_valid;
  logic [DATA_W-1:0] ab_read_data;
  logic [AB_IDX_W-1:0] ab_release;
  logic ab_release_valid;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_ce_alloc_t ce_alloc;
  logic ce_alloc_valid;
  logic [NumCommit-1:0] ce_retire;
  skf_key_t war_key;
  logic war_key_valid;
  skf_axi_mst_ax_t aw;
  logic aw_valid;
  skf_axi_w_t w;
  logic w_valid;
  skf_axi_mst_b_t b;
  logic b_valid;
  skf_hdr_update_t hdr_update;
  logic hdr_update_valid;
  skf_count_event_t count;
  logic count_valid;
  logic wr_err;
  logic idle;

  skf_wr_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_req_i      (commit_req),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .ab_read_o         (ab_read),
      .ab_read_valid_o   (ab_read_valid),
      .ab_read_data_i    (ab_read_data),
      .ab_release_o      (ab_release),
      .ab_release_valid_o(ab_release_valid),
      .ce_valid_o        (ce_valid),
      .ce_key_o          (ce_key),
      .ce_alloc_o        (ce_alloc),
      .ce_alloc_valid_o  (ce_alloc_valid),
      .ce_retire_o       (ce_retire),
      .war_key_o         (war_key),
      .war_key_valid_o   (war_key_valid),
      .war_busy_i        (choice.war_busy),
      .aw_o              (aw),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (choice.aw_ready),
      .w_o               (w),
      .w_valid_o         (w_valid),
      .w_ready_i         (choice.w_ready),
      .b_i               (b),
      .b_valid_i         (b_valid),
      .hdr_update_o      (hdr_update),
      .hdr_update_valid_o(hdr_update_valid),
      .count_o           (count),
      .count_valid_o     (count_valid),
      .wr_err_o          (wr_err),
      .idle_o            (idle)
  );

  // COMMIT REQUESTS
  // A request is held until it is taken, and names only a buffer the engine does not own.
  logic hold_q;
  logic held_ab_q;
  logic held_elim_q;
  logic held_poison_q;
  logic [1:0] held_beats_q;
  logic [NumAb-1:0] owned_q;
  logic req_ab;
  logic req_elim;
  logic req_poison;
  logic [1:0] req_beats;
  logic accept;

  assign req_ab = hold_q ? held_ab_q : choice.req_ab;
  assign req_elim = hold_q ? held_elim_q : choice.req_elim;
  assign req_poison = hold_q ? held_poison_q : choice.req_poison;
  assign req_beats = hold_q ? held_beats_q : choice.req_beats;
  assign commit_req_valid = hold_q || (choice.req_valid && !owned_q[choice.req_ab]);
  assign accept = commit_req_valid && commit_req_ready;

  always_comb begin
    commit_req = '0;
    commit_req.ab = AB_IDX_W'(req_ab);
    commit_req.eliminate = req_elim;
    commit_req.poison = req_poison;
    commit_req.body_beats = BEATS_W'(req_beats);
    commit_req.sb_bytes = (SB_OFS_W + 1)'(256);
    commit_req.body_addr = ADDR_W'(tag(KindBody, req_ab));
    commit_req.sig_addr = ADDR_W'(tag(KindSig, req_ab));
    commit_req.hdr_addr = ADDR_W'(tag(KindHdr, req_ab));
    commit_req.hdr = skf_hdr_t'(DATA_W'(tag(KindHdr, req_ab)));
    commit_req.sig = {SIG_BEATS{DATA_W'(tag(KindSig, req_ab))}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      held_ab_q     <= 1'b0;
      held_elim_q   <= 1'b0;
      held_poison_q <= 1'b0;
      held_beats_q  <= '0;
      owned_q       <= '0;
    end else begin
      hold_q        <= commit_req_valid && !commit_req_ready;
      held_ab_q     <= req_ab;
      held_elim_q   <= req_elim;
      held_poison_q <= req_poison;
      held_beats_q  <= req_beats;
      for (int ab = 0; ab < NumAb; ab++) begin
        if (accept && req_ab == ab[0]) owned_q[ab] <= 1'b1;
        else if (ab_release_valid && ab_release == AB_IDX_W'(ab)) owned_q[ab] <= 1'b0;
      end
    end
  end

  // Buffer data arrives a cycle after the read and carries the buffer's tag.
  logic [TagW-1:0] body_tag_q;

  always_ff @(posedge clk_i) begin
    body_tag_q <= tag(KindBody, ab_read.ab[0]);
  end

  assign ab_read_data = DATA_W'(body_tag_q);

  // ENTRY SCOREBOARD
  // Allocation is seen on ce_alloc a cycle after the request was taken.
  logic alloc_pend_q;
  logic alloc_ab_q;
  logic alloc_body_q;
  logic alloc_poison_q;
  logic [1:0] alloc_beats_q;
  logic alloc_entry;
  logic [NumCommit-1:0] live_q;
  logic [NumCommit-1:0] has_body_q;
  logic [NumCommit-1:0] poison_q;
  logic [NumCommit-1:0] entry_ab_q;
  logic [NumCommit-1:0][1:0] entry_beats_q;
  logic [NumCommit-1:0][Kinds-1:0] issued_q;
  logic [NumCommit-1:0][Kinds-1:0] w_done_q;
  logic [NumCommit-1:0][Kinds-1:0] returned_q;
  logic [NumCommit-1:0][Kinds-1:0] okay_q;

  assign alloc_entry = ce_alloc.entry[0];

  // AW SIDE
  logic aw_take;
  logic aw_entry;
  logic [1:0] aw_kind;
  logic aw_ab;
  logic [1:0] aw_beats;

  assign aw_take = aw_valid && choice.aw_ready;
  assign aw_entry = aw.id[0];
  assign aw_kind = (aw.addr[3:2] == KindHdr && poison_q[aw_entry] &&
                    !issued_q[aw_entry][KindPoison]) ? KindPoison : aw.addr[3:2];
  assign aw_ab = aw.addr[0];
  assign aw_beats = 2'(aw.len + 8'd1);

  // W SIDE
  // Accepted AWs queue here, and each W beat must carry the tag of the oldest open burst.
  burst_t burst_q[QueueDepth];
  logic [QueuePtrW-1:0] burst_head_q;
  logic [QueuePtrW-1:0] burst_tail_q;
  logic [QueuePtrW:0] burst_count_q;
  logic [1:0] beat_q;
  burst_t burst_head;
  logic w_take;
  logic w_burst_end;

  assign burst_head = burst_q[burst_head_q];
  assign w_take = w_valid && choice.w_ready;
  assign w_burst_end = w_take && burst_count_q != '0 && beat_q == burst_head.beats - 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_head_q  <= '0;
      burst_tail_q  <= '0;
      burst_count_q <= '0;
      beat_q        <= '0;
    end else begin
      if (aw_take) burst_tail_q <= burst_tail_q + 1'b1;
      if (w_burst_end) burst_head_q <= burst_head_q + 1'b1;
      burst_count_q <= burst_count_q + (QueuePtrW + 1)'(aw_take) - (QueuePtrW + 1)'(w_burst_end);
      if (w_take) beat_q <= w_burst_end ? 2'd0 : beat_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      burst_q[burst_tail_q].entry <= aw_entry;
      burst_q[burst_tail_q].kind  <= aw_kind;
      burst_q[burst_tail_q].tag   <= aw.addr[TagW-1:0];
      burst_q[burst_tail_q].beats <= aw_beats;
    end
  end

  // B SIDE
  // Responses per ID come in AW order, and only after the burst's last W beat.
  logic [NumCommit-1:0][1:0] b_kind;
  logic [NumCommit-1:0] b_allowed;
  logic b_entry;
  logic b_okay;

  always_comb begin
    for (int entry = 0; entry < NumCommit; entry++) begin
      if (issued_q[entry][KindPoison] && !returned_q[entry][KindPoison]) b_kind[entry] = KindPoison;
      else if (issued_q[entry][KindBody] && !returned_q[entry][KindBody]) b_kind[entry] = KindBody;
      else if (issued_q[entry][KindSig] && !returned_q[entry][KindSig]) b_kind[entry] = KindSig;
      else b_kind[entry] = KindHdr;
      b_allowed[entry] = issued_q[entry][b_kind[entry]] && !returned_q[entry][b_kind[entry]] &&
          w_done_q[entry][b_kind[entry]];
    end
  end

  assign b_entry = choice.b_entry;
  assign b_valid = choice.b_valid && b_allowed[b_entry];
  assign b.id = mst_id(ID_BODY, ID_INDEX_W'(b_entry));
  assign b.resp = choice.b_resp[1] ? choice.b_resp : RESP_OKAY;  // no EXOKAY without exclusives
  assign b_okay = (b.resp == RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pend_q   <= 1'b0;
      alloc_ab_q     <= 1'b0;
      alloc_body_q   <= 1'b0;
      alloc_poison_q <= 1'b0;
      alloc_beats_q  <= '0;
      live_q         <= '0;
      has_body_q     <= '0;
      poison_q       <= '0;
      entry_ab_q     <= '0;
      entry_beats_q  <= '0;
      issued_q       <= '0;
      w_done_q       <= '0;
      returned_q     <= '0;
      okay_q         <= '0;
    end else begin
      alloc_pend_q  <= accept && !req_elim;
      alloc_ab_q    <= req_ab;
      alloc_body_q  <= (req_beats != '0);
      alloc_poison_q <= req_poison;
      alloc_beats_q <= req_beats;
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (ce_alloc_valid && alloc_entry == entry[0]) begin
          live_q[entry]        <= 1'b1;
          has_body_q[entry]    <= alloc_body_q;
          poison_q[entry]      <= alloc_poison_q;
          entry_ab_q[entry]    <= alloc_ab_q;
          entry_beats_q[entry] <= alloc_beats_q;
          issued_q[entry]      <= '0;
          w_done_q[entry]      <= '0;
          returned_q[entry]    <= '0;
          okay_q[entry]        <= '0;
        end else begin
          if (ce_retire[entry]) live_q[entry] <= 1'b0;
          if (aw_take && aw_entry == entry[0]) issued_q[entry][aw_kind] <= 1'b1;
          if (w_burst_end && burst_head.entry == entry[0]) begin
            w_done_q[entry][burst_head.kind] <= 1'b1;
          end
          if (b_valid && b_entry == entry[0]) begin
            returned_q[entry][b_kind[entry]] <= 1'b1;
            okay_q[entry][b_kind[entry]] <= b_okay;
          end
        end
      end
    end
  end

  // PROPERTY TERMS
  logic hdr_issue;
  logic hdr_ready_to_go;
  logic aw_fresh;
  logic aw_in_order;
  logic aw_matches_entry;
  logic data_allowed;
  logic retire_entry;
  logic retire_failed;
  logic retire_clean;
  logic w_in_order;

  assign hdr_issue = aw_valid && aw_kind == KindHdr;
  assign hdr_ready_to_go = okay_q[aw_entry][KindSig] &&
      (okay_q[aw_entry][KindBody] || !has_body_q[aw_entry]);

  // Body and signatures of a poisoned entry go out only after its poisoned header's OKAY.
  assign data_allowed = !poison_q[aw_entry] || okay_q[aw_entry][KindPoison];
  assign aw_fresh = live_q[aw_entry] && !issued_q[aw_entry][aw_kind];
  assign aw_in_order = (aw_kind == KindPoison) ? (issued_q[aw_entry] == '0) :
      (aw_kind == KindBody) ? (has_body_q[aw_entry] && data_allowed) :
      (aw_kind == KindSig) ? ((issued_q[aw_entry][KindBody] || !has_body_q[aw_entry]) &&
                              data_allowed) : 1'b1;
  assign aw_matches_entry = aw.id == mst_id(
      ID_BODY, ID_INDEX_W'(aw_entry)
  ) && aw_ab == entry_ab_q[aw_entry] && aw.addr[1] == 1'b0 && aw_beats ==
      ((aw_kind == KindBody) ? entry_beats_q[aw_entry] : (aw_kind == KindSig) ? 2'd2 : 2'd1) &&
      aw.len[7:2] == '0;

  assign retire_entry = ce_retire[0] ? 1'b0 : 1'b1;
  // An entry retires at its header B, at a failed poisoned header, or after an error once its
  // signature B is back.
  assign retire_failed = (returned_q[retire_entry] & ~okay_q[retire_entry]) != '0;
  assign retire_clean = live_q[retire_entry] &&
      returned_q[retire_entry] == issued_q[retire_entry] &&
      (returned_q[retire_entry][KindHdr] ||
       (retire_failed && (returned_q[retire_entry][KindSig] ||
                          (returned_q[retire_entry][KindPoison] &&
                           !okay_q[retire_entry][KindPoison]))));

  assign w_in_order = burst_count_q != '0 &&
      ((burst_head.kind == KindPoison) ? (w.data == DATA_W'(HDR_POISON)) :
       (w.data[TagW-1:0] == burst_head.tag)) && w.last == (beat_q == burst_head.beats - 2'd1);

  // PROOF PROPERTIES
  // Written as single expressions, which is what the proof front end takes.
  f_hdr_after_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hdr_issue || hdr_ready_to_go);
  f_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_fresh);
  f_aw_kind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_in_order);
  f_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_valid || aw_matches_entry);
  f_alloc_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ce_alloc_valid == alloc_pend_q &&
                   (!ce_alloc_valid ||
                    (!live_q[alloc_entry] && ce_alloc.entry[CE_IDX_W-1:1] == '0 &&
                     ce_alloc.ab == AB_IDX_W'(alloc_ab_q))));
  f_retire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ce_retire & (ce_retire - 1'b1)) == '0 &&
                   (ce_retire == '0 || retire_clean));
  f_retire_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_update_valid == (ce_retire != '0));
  f_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_take || w_in_order);
  f_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_take || burst_count_q != (QueuePtrW + 1)'(QueueDepth));
  f_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ab_release_valid || (ab_release[AB_IDX_W-1:1] == '0 && owned_q[ab_release[0]]));

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_hdr_after_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_issue |-> hdr_ready_to_go);
  a_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_fresh);
  a_aw_kind_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_in_order);
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_matches_entry);
  a_alloc_follows_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && accept && !req_elim |=> ce_alloc_valid && !live_q[alloc_entry] &&
                   ce_alloc.ab == $past(
      commit_req.ab
  ));
  a_retire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_retire != '0 |-> $onehot(
      ce_retire
  ) && retire_clean);
  a_retire_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_retire != '0 |-> hdr_update_valid);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> w_in_order);
  a_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_take |-> burst_count_q != (QueuePtrW + 1)'(QueueDepth));
  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_release_valid |-> owned_q[ab_release[0]]);

  // stimulus reaches the interesting cases
  c_hdr_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hdr_issue && choice.aw_ready);
  c_error_retire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hdr_update_valid && hdr_update.drop);
  c_poison_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_take && aw_kind == KindPoison);
`endif

`ifndef FORMAL
  // STIMULUS REACH
  always @(posedge clk_i) begin
    if (rst_ni && hdr_issue && choice.aw_ready) headers <= headers + 1;
    if (rst_ni && hdr_update_valid && hdr_update.drop) drops <= drops + 1;
  end
`endif

endmodule
