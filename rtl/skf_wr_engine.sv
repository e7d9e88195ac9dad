// Commit table: body, signature and header writes in order, response tracking and retirement.
module skf_wr_engine #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    localparam int unsigned NumCommit = skf_pkg::cfg_field(Cfg, skf_pkg::CfgNumCommit)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // commit requests
    input  skf_pkg::skf_commit_req_t                          commit_req_i,
    input  logic                                              commit_req_valid_i,
    output logic                                              commit_req_ready_o,
    // assembly buffer read-out and release
    output skf_pkg::skf_ab_read_t                             ab_read_o,
    output logic                                              ab_read_valid_o,
    input  logic                      [  skf_pkg::DATA_W-1:0] ab_read_data_i,
    output logic                      [skf_pkg::AB_IDX_W-1:0] ab_release_o,
    output logic                                              ab_release_valid_o,
    // commit entry state for hazards
    output logic                      [        NumCommit-1:0] ce_valid_o,
    output skf_pkg::skf_key_t         [        NumCommit-1:0] ce_key_o,
    output skf_pkg::skf_ce_alloc_t                            ce_alloc_o,
    output logic                                              ce_alloc_valid_o,
    output logic                      [        NumCommit-1:0] ce_retire_o,
    // write after read
    output skf_pkg::skf_key_t                                 war_key_o,
    output logic                                              war_key_valid_o,
    input  logic                                              war_busy_i,
    // master writes (class BODY)
    output skf_pkg::skf_axi_mst_ax_t                          aw_o,
    output logic                                              aw_valid_o,
    input  logic                                              aw_ready_i,
    output skf_pkg::skf_axi_w_t                               w_o,
    output logic                                              w_valid_o,
    input  logic                                              w_ready_i,
    input  skf_pkg::skf_axi_mst_b_t                           b_i,
    input  logic                                              b_valid_i,
    // header cache, counters, errors
    output skf_pkg::skf_hdr_update_t                          hdr_update_o,
    output logic                                              hdr_update_valid_o,
    output skf_pkg::skf_count_event_t                         count_o,
    output logic                                              count_valid_o,
    output logic                                              wr_err_o,
    output logic                                              idle_o
);

  import skf_pkg::*;

  localparam int unsigned NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int unsigned EntryW = (NumCommit > 1) ? $clog2(NumCommit) : 1;
  localparam int unsigned CountW = $clog2(NumCommit + 1);
  localparam int unsigned WarSettle = 2;  // busy low for WarSettle + 1 cycles with one key

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [AB_IDX_W-1:0] ab_index_t;

  function automatic entry_t next_entry(entry_t ptr);
    return (ptr == entry_t'(NumCommit - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [NumCommit-1:0] entry_onehot(entry_t entry);
    return NumCommit'(1) << entry;
  endfunction

  function automatic logic [NumAb-1:0] ab_onehot(ab_index_t ab);
    return NumAb'(1) << ab;
  endfunction

  // ENTRY CONTROL
  logic [NumCommit-1:0] valid_q;
  logic [NumCommit-1:0] has_body_q;
  logic [NumCommit-1:0] poison_q;
  logic [NumCommit-1:0] war_ok_q;
  logic [NumCommit-1:0] poison_aw_q;
  logic [NumCommit-1:0] body_aw_q;
  logic [NumCommit-1:0] sig_aw_q;
  logic [NumCommit-1:0] hdr_aw_q;
  logic [NumCommit-1:0] poison_b_q;
  logic [NumCommit-1:0] body_b_q;
  logic [NumCommit-1:0] sig_b_q;
  logic [NumCommit-1:0] err_q;
  skf_key_t [NumCommit-1:0] key_q;

  // ENTRY DATA
  ab_index_t ab_q[NumCommit];
  skf_hdr_t hdr_q[NumCommit];
  logic [SIG_BEATS-1:0][DATA_W-1:0] sig_q[NumCommit];
  logic [ADDR_W-1:0] hdr_address_q[NumCommit];
  logic [ADDR_W-1:0] sig_address_q[NumCommit];
  logic [ADDR_W-1:0] body_address_q[NumCommit];
  logic [BEATS_W-1:0] body_beats_q[NumCommit];
  logic [SB_OFS_W:0] saved_q[NumCommit];

  // ACCEPT
  logic accept;
  logic accept_entry;
  logic accept_eliminate;
  logic free_any;
  entry_t free_entry;
  logic [NumCommit-1:0] alloc_hit;
  logic elim_hold_q;
  skf_count_event_t elim_count_q;
  logic ce_alloc_valid_q;
  skf_ce_alloc_t ce_alloc_q;

  // ENTRY ORDER
  entry_t order_q[NumCommit];
  entry_t head_q;
  entry_t war_q;
  entry_t tail_q;
  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] war_pending_q;
  entry_t head_entry;
  entry_t war_entry;
  logic order_pop;

  // WRITE AFTER READ
  logic [1:0] war_low_q;
  logic war_pass;
  logic [NumCommit-1:0] war_pass_hit;

  // AW ISSUE
  logic data_req;
  logic poison_wait;
  skf_wr_kind_e data_kind;
  logic [NumCommit-1:0] hdr_req;
  logic hdr_grant_valid;
  entry_t hdr_entry;
  logic aw_ready;
  logic aw_load_hdr;
  logic aw_load_data;
  logic aw_load;
  entry_t aw_entry;
  skf_wr_kind_e aw_kind;
  logic [BEATS_W-1:0] aw_beats;
  skf_wr_burst_t aw_burst;
  logic [ADDR_W-1:0] aw_addr;
  logic [NumCommit-1:0] poison_aw_hit;
  logic [NumCommit-1:0] body_aw_hit;
  logic [NumCommit-1:0] sig_aw_hit;
  logic [NumCommit-1:0] hdr_aw_hit;

  // W DATA
  skf_wr_beat_t w_beat;
  entry_t w_entry;
  logic [DATA_W-1:0] w_beat_data;
  logic release_accept;
  logic release_poison;
  logic [NumAb-1:0] release_unread;
  logic wdata_idle;

  // RESPONSES
  entry_t b_entry;
  logic b_err;
  logic b_is_poison;
  logic b_is_body;
  logic b_is_sig;
  logic b_is_hdr;
  logic b_err_after;
  logic b_data_done_after;
  logic poison_fail;
  logic retire_now;
  logic [NumCommit-1:0] b_hit;
  logic [NumCommit-1:0] retire_hit;
  logic [NumCommit-1:0] retire_q;
  logic hdr_update_valid_q;
  skf_hdr_update_t hdr_update_q;
  logic count_valid_q;
  skf_count_event_t count_q;
  logic wr_err_q;

  // ACCEPT
  always_comb begin
    free_entry = '0;
    for (int entry = NumCommit - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_entry = entry_t'(entry);
      end
    end
  end

  assign free_any = (valid_q != '1);
  assign commit_req_ready_o = !elim_hold_q && (commit_req_i.eliminate || free_any);
  assign accept = commit_req_valid_i && commit_req_ready_o;
  assign accept_eliminate = accept && commit_req_i.eliminate;
  assign accept_entry = accept && !commit_req_i.eliminate;
  assign alloc_hit = accept_entry ? entry_onehot(free_entry) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_alloc_valid_q <= 1'b0;
      ce_alloc_q       <= '0;
      key_q            <= '0;
    end else begin
      ce_alloc_valid_q <= accept_entry;
      if (accept_entry) begin
        ce_alloc_q.ab     <= commit_req_i.ab;
        ce_alloc_q.entry  <= CE_IDX_W'(free_entry);
        key_q[free_entry] <= commit_req_i.key;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_entry) begin
      ab_q[free_entry] <= commit_req_i.ab;
      hdr_q[free_entry] <= commit_req_i.hdr;
      sig_q[free_entry] <= commit_req_i.sig;
      hdr_address_q[free_entry] <= commit_req_i.hdr_addr;
      sig_address_q[free_entry] <= commit_req_i.sig_addr;
      body_address_q[free_entry] <= commit_req_i.body_addr;
      body_beats_q[free_entry] <= commit_req_i.body_beats;
      saved_q[free_entry] <= commit_req_i.sb_bytes -
          ((SB_OFS_W + 1)'(commit_req_i.body_beats) << BEAT_SHIFT);
    end
  end

  assign ce_alloc_o = ce_alloc_q;
  assign ce_alloc_valid_o = ce_alloc_valid_q;
  assign ce_valid_o = valid_q;
  assign ce_key_o = key_q;

  // ENTRY ORDER
  // Entries are queued in allocation order. The write-after-read pointer runs ahead of the head.
  assign head_entry = order_q[head_q];
  assign war_entry = order_q[war_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      war_q         <= '0;
      tail_q        <= '0;
      queued_q      <= '0;
      war_pending_q <= '0;
    end else begin
      if (accept_entry) begin
        tail_q <= next_entry(tail_q);
      end
      if (order_pop) begin
        head_q <= next_entry(head_q);
      end
      if (war_pass) begin
        war_q <= next_entry(war_q);
      end
      if (accept_entry && !order_pop) begin
        queued_q <= queued_q + 1'b1;
      end else if (order_pop && !accept_entry) begin
        queued_q <= queued_q - 1'b1;
      end
      if (accept_entry && !war_pass) begin
        war_pending_q <= war_pending_q + 1'b1;
      end else if (war_pass && !accept_entry) begin
        war_pending_q <= war_pending_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_entry) begin
      order_q[tail_q] <= free_entry;
    end
  end

  // WRITE AFTER READ
  // Busy may answer for a key up to two cycles late, so the first write of an entry waits until
  // busy has been low for three cycles with that key presented.
  assign war_key_valid_o = (war_pending_q != '0);
  assign war_key_o = key_q[war_entry];
  assign war_pass = war_key_valid_o && !war_busy_i && (war_low_q == 2'(WarSettle));
  assign war_pass_hit = war_pass ? entry_onehot(war_entry) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_low_q <= '0;
    end else if (!war_key_valid_o || war_pass || war_busy_i) begin
      war_low_q <= '0;
    end else if (war_low_q != 2'(WarSettle)) begin
      war_low_q <= war_low_q + 1'b1;
    end
  end

  // AW ISSUE
  // Headers go first because each one retires an entry. Data writes follow in entry order, and a
  // poisoned entry holds the head from its poisoned header AW until that B returns.
  assign poison_wait = poison_aw_q[head_entry] && !poison_b_q[head_entry];
  assign data_req = (queued_q != '0) && war_ok_q[head_entry] && !poison_wait;

  always_comb begin
    data_kind = WR_SIG;
    if (has_body_q[head_entry] && !body_aw_q[head_entry]) begin
      data_kind = WR_BODY;
    end
    if (poison_q[head_entry] && !poison_aw_q[head_entry]) begin
      data_kind = WR_POISON;
    end
  end

  assign hdr_req = valid_q & sig_b_q & (body_b_q | ~has_body_q) & ~err_q & ~hdr_aw_q;

  skf_rr_arb #(
      .NumReq(NumCommit)
  ) u_hdr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (hdr_req),
      .accept_i     (aw_load_hdr),
      .grant_o      (),
      .grant_index_o(hdr_entry),
      .valid_o      (hdr_grant_valid)
  );

  assign aw_load_hdr = aw_ready && hdr_grant_valid;
  assign aw_load_data = aw_ready && !hdr_grant_valid && data_req;
  assign aw_load = aw_load_hdr || aw_load_data;
  assign aw_entry = aw_load_hdr ? hdr_entry : head_entry;

  always_comb begin
    if (aw_load_hdr) begin
      aw_kind = WR_HDR;
    end else begin
      aw_kind = data_kind;
    end
  end

  // A failed poisoned header retires the head entry, which leaves the queue with it.
  assign order_pop = (aw_load_data && (data_kind == WR_SIG)) || poison_fail;

  always_comb begin
    unique case (aw_kind)
      WR_BODY: aw_beats = body_beats_q[aw_entry];
      WR_SIG:  aw_beats = BEATS_W'(SIG_BEATS);
      default: aw_beats = BEATS_W'(1);
    endcase
  end

  assign poison_aw_hit = (aw_load && aw_kind == WR_POISON) ? entry_onehot(aw_entry) : '0;
  assign body_aw_hit = (aw_load && aw_kind == WR_BODY) ? entry_onehot(aw_entry) : '0;
  assign sig_aw_hit = (aw_load && aw_kind == WR_SIG) ? entry_onehot(aw_entry) : '0;
  assign hdr_aw_hit = (aw_load && aw_kind == WR_HDR) ? entry_onehot(aw_entry) : '0;

  assign aw_burst.entry = CE_IDX_W'(aw_entry);
  assign aw_burst.ab = ab_q[aw_entry];
  assign aw_burst.kind = aw_kind;
  assign aw_burst.beats = aw_beats;

  always_comb begin
    unique case (aw_kind)
      WR_BODY: aw_addr = body_address_q[aw_entry];
      WR_SIG:  aw_addr = sig_address_q[aw_entry];
      default: aw_addr = hdr_address_q[aw_entry];
    endcase
  end

  // W DATA
  // The signature or header beat of the entry is looked up here and registered in the W path.
  assign w_entry = entry_t'(w_beat.entry);

  always_comb begin
    unique case (w_beat.kind)
      WR_SIG:    w_beat_data = sig_q[w_entry][w_beat.beat[0]];
      WR_POISON: w_beat_data = HDR_POISON;
      default:   w_beat_data = hdr_q[w_entry];
    endcase
  end

  // A buffer with nothing to read goes back at acceptance. A failed poisoned header leaves its
  // body unread, so that buffer goes back with the retirement.
  assign release_accept = accept && (commit_req_i.eliminate || commit_req_i.body_beats == '0);
  assign release_poison = poison_fail && has_body_q[b_entry];
  assign release_unread = (release_accept ? ab_onehot(
      commit_req_i.ab
  ) : '0) | (release_poison ? ab_onehot(
      ab_q[b_entry]
  ) : '0);

  skf_wr_engine_bus #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .burst_i           (aw_burst),
      .burst_addr_i      (aw_addr),
      .burst_valid_i     (aw_load),
      .burst_ready_o     (aw_ready),
      .beat_o            (w_beat),
      .beat_data_i       (w_beat_data),
      .ab_read_o         (ab_read_o),
      .ab_read_valid_o   (ab_read_valid_o),
      .ab_read_data_i    (ab_read_data_i),
      .release_i         (release_unread),
      .ab_release_o      (ab_release_o),
      .ab_release_valid_o(ab_release_valid_o),
      .idle_o            (wdata_idle),
      .aw_o              (aw_o),
      .aw_valid_o        (aw_valid_o),
      .aw_ready_i        (aw_ready_i),
      .w_o               (w_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i)
  );

  // RESPONSES
  // Per entry the B responses return in AW order: poisoned header, body, signatures, then the
  // header. An entry whose body or signature write failed retires at its last data response, with
  // no header, and one whose poisoned header failed retires at that response.
  assign b_entry = b_i.id[EntryW-1:0];
  assign b_err = b_i.resp[1];
  assign b_is_poison = poison_q[b_entry] && !poison_b_q[b_entry];
  assign b_is_body = !b_is_poison && has_body_q[b_entry] && !body_b_q[b_entry];
  assign b_is_sig = !b_is_poison && !b_is_body && !sig_b_q[b_entry];
  assign b_is_hdr = !b_is_poison && !b_is_body && !b_is_sig;
  assign b_err_after = err_q[b_entry] || (!b_is_hdr && b_err);
  assign b_data_done_after = (!has_body_q[b_entry] || body_b_q[b_entry] || b_is_body) &&
      (sig_b_q[b_entry] || b_is_sig);
  assign poison_fail = b_valid_i && b_is_poison && b_err;
  assign retire_now = (b_valid_i && (b_is_hdr || (b_err_after && b_data_done_after))) ||
      poison_fail;
  assign b_hit = b_valid_i ? entry_onehot(b_entry) : '0;
  assign retire_hit = retire_now ? entry_onehot(b_entry) : '0;

  // ENTRY CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      has_body_q  <= '0;
      poison_q    <= '0;
      war_ok_q    <= '0;
      poison_aw_q <= '0;
      body_aw_q   <= '0;
      sig_aw_q    <= '0;
      hdr_aw_q    <= '0;
      poison_b_q  <= '0;
      body_b_q    <= '0;
      sig_b_q     <= '0;
      err_q       <= '0;
    end else begin
      valid_q     <= (valid_q | alloc_hit) & ~retire_hit;
      has_body_q  <= (has_body_q & ~alloc_hit) | ((commit_req_i.body_beats != '0) ? alloc_hit : '0);
      poison_q    <= (poison_q & ~alloc_hit) | (commit_req_i.poison ? alloc_hit : '0);
      war_ok_q    <= (war_ok_q & ~alloc_hit) | war_pass_hit;
      poison_aw_q <= (poison_aw_q & ~alloc_hit) | poison_aw_hit;
      body_aw_q   <= (body_aw_q & ~alloc_hit) | body_aw_hit;
      sig_aw_q    <= (sig_aw_q & ~alloc_hit) | sig_aw_hit;
      hdr_aw_q    <= (hdr_aw_q & ~alloc_hit) | hdr_aw_hit;
      poison_b_q  <= (poison_b_q & ~alloc_hit) | (b_is_poison ? b_hit : '0);
      body_b_q    <= (body_b_q & ~alloc_hit) | (b_is_body ? b_hit : '0);
      sig_b_q     <= (sig_b_q & ~alloc_hit) | (b_is_sig ? b_hit : '0);
      err_q       <= (err_q & ~alloc_hit) | ((b_err && !b_is_hdr) ? b_hit : '0);
    end
  end

  // RETIREMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q           <= '0;
      hdr_update_valid_q <= 1'b0;
      count_valid_q      <= 1'b0;
      elim_hold_q        <= 1'b0;
      wr_err_q           <= 1'b0;
    end else begin
      retire_q           <= retire_hit;
      hdr_update_valid_q <= retire_now;
      wr_err_q           <= b_valid_i && b_err;
      if (retire_now && b_is_hdr && !b_err) begin
        count_valid_q <= 1'b1;
      end else if (elim_hold_q) begin
        count_valid_q <= 1'b1;
        elim_hold_q   <= 1'b0;
      end else begin
        count_valid_q <= 1'b0;
      end
      if (accept_eliminate) begin
        elim_hold_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_now) begin
      hdr_update_q.key  <= key_q[b_entry];
      hdr_update_q.drop <= !b_is_hdr || b_err;
      hdr_update_q.hdr  <= hdr_q[b_entry];
    end
    if (retire_now && b_is_hdr && !b_err) begin
      count_q.surf        <= key_q[b_entry].surf;
      count_q.eliminated  <= 1'b0;
      count_q.bytes_saved <= saved_q[b_entry];
    end else if (elim_hold_q) begin
      count_q <= elim_count_q;
    end
    if (accept_eliminate) begin
      elim_count_q.surf        <= commit_req_i.key.surf;
      elim_count_q.eliminated  <= 1'b1;
      elim_count_q.bytes_saved <= commit_req_i.sb_bytes;
    end
  end

  assign ce_retire_o = retire_q;
  assign hdr_update_o = hdr_update_q;
  assign hdr_update_valid_o = hdr_update_valid_q;
  assign count_o = count_q;
  assign count_valid_o = count_valid_q;
  assign wr_err_o = wr_err_q;

  // STATUS
  assign idle_o = (valid_q == '0) && !elim_hold_q && wdata_idle;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [NumAb-1:0] owned_q;  // buffers handed over and not yet released

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q | (accept ? ab_onehot(commit_req_i.ab) : '0)) & ~(
          ab_release_valid_o ? ab_onehot(ab_release_o) : '0);
    end
  end

  a_commit_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_req_valid_i && !commit_req_ready_o |=>
                   commit_req_valid_i && $stable(
      commit_req_i
  ));
  a_accept_unowned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !owned_q[commit_req_i.ab]);
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ab_release_valid_o |-> owned_q[ab_release_o]);
  a_retire_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retire_hit & ~valid_q) == '0);
  a_retire_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retire_q));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_hit & valid_q) == '0);
  a_hdr_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_hdr |-> sig_b_q[hdr_entry] && !err_q[hdr_entry] &&
                   (body_b_q[hdr_entry] || !has_body_q[hdr_entry]));
  a_first_write_after_war :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data |-> war_ok_q[head_entry] && valid_q[head_entry]);
  a_data_after_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load_data && data_kind != WR_POISON && poison_q[head_entry] |->
                   poison_b_q[head_entry] && !err_q[head_entry]);
  a_poison_fail_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   poison_fail |-> queued_q != '0 && b_entry == head_entry &&
                   !body_aw_q[b_entry] && !sig_aw_q[b_entry]);
  a_b_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> b_i.id[MST_ID_W-1-:ID_CLASS_W] == ID_BODY);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> valid_q[b_entry] &&
                   (b_is_poison ? poison_aw_q[b_entry] :
                    b_is_body ? body_aw_q[b_entry] :
                    b_is_sig ? sig_aw_q[b_entry] : hdr_aw_q[b_entry]));
  a_queue_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queued_q <= CountW'(NumCommit) && war_pending_q <= queued_q);
  a_war_key_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   war_key_valid_o && !war_pass |=> war_key_valid_o && $stable(
      war_key_o
  ));
`endif

endmodule
