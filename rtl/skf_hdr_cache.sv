// Header cache with MSHRs, header checks, body fetch in job order and decoder job issue.
module skf_hdr_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                     [                  7:0] fetch_lead_i,
    input  logic                                             flush_i,
    input  logic                     [skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output skf_pkg::skf_hdr_error_t                          hdr_err_o,
    output logic                                             hdr_err_valid_o,
    output logic                                             rd_err_o,
    output logic                                             idle_o,
    // lookups from newly allocated slots
    input  skf_pkg::skf_lookup_t                             lookup_i,
    input  logic                                             lookup_valid_i,
    output logic                                             lookup_ready_o,
    // merges of partial assembly buffers
    input  skf_pkg::skf_merge_req_t                          merge_req_i,
    input  logic                                             merge_req_valid_i,
    output logic                                             merge_req_ready_o,
    // header fetch (class HDR) and body fetch (class BODY) on the master
    output skf_pkg::skf_axi_mst_ax_t                         hdr_ar_o,
    output logic                                             hdr_ar_valid_o,
    input  logic                                             hdr_ar_ready_i,
    input  skf_pkg::skf_axi_mst_r_t                          hdr_r_i,
    input  logic                                             hdr_r_valid_i,
    output skf_pkg::skf_axi_mst_ax_t                         body_ar_o,
    output logic                                             body_ar_valid_o,
    input  logic                                             body_ar_ready_i,
    // decoder jobs and body FIFO accounting
    output skf_pkg::skf_dec_job_t                            job_o,
    output logic                                             job_valid_o,
    input  logic                                             job_ready_i,
    input  logic                                             body_pop_i,
    input  logic                                             dec_beat_i,
    // header written by a commit
    input  skf_pkg::skf_hdr_update_t                         hdr_update_i,
    input  logic                                             hdr_update_valid_i
);

  import skf_pkg::*;

  localparam int unsigned BodyFifoBeats = cfg_field(Cfg, CfgBodyFifoBeats);
  localparam int unsigned CreditW = $clog2(BodyFifoBeats + 1);
  localparam int unsigned WorkW = 10;
  localparam int unsigned JobQueueDepth = 4;
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);

  // header under check: from a cache hit, an MSHR fill or a merge
  typedef struct packed {
    skf_hdr_t hdr;
    skf_key_t key;
    skf_sb_fmt_t sb_fmt;
    logic to_ab;
    logic [DEST_IDX_W-1:0] dest;
    logic fetch_err;
  } check_in_t;

  // decoder job with its body fetch
  typedef struct packed {
    skf_dec_job_t job;
    logic [ADDR_W-1:0] body_addr;
  } issue_t;

  // TAGS, LINES AND MSHRS
  skf_lookup_t hit;
  skf_hdr_t hit_hdr;
  logic hit_valid;
  logic hit_grant;
  skf_lookup_t fill;
  skf_hdr_t fill_hdr;
  logic fill_err;
  logic fill_valid;
  logic fill_grant;
  logic tags_idle;

  skf_hdr_cache_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .flush_i           (flush_i),
      .flush_mask_i      (flush_mask_i),
      .rd_err_o          (rd_err_o),
      .idle_o            (tags_idle),
      .lookup_i          (lookup_i),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ready_o    (lookup_ready_o),
      .hdr_ar_o          (hdr_ar_o),
      .hdr_ar_valid_o    (hdr_ar_valid_o),
      .hdr_ar_ready_i    (hdr_ar_ready_i),
      .hdr_r_i           (hdr_r_i),
      .hdr_r_valid_i     (hdr_r_valid_i),
      .hdr_update_i      (hdr_update_i),
      .hdr_update_valid_i(hdr_update_valid_i),
      .hit_o             (hit),
      .hit_hdr_o         (hit_hdr),
      .hit_valid_o       (hit_valid),
      .hit_ready_i       (hit_grant),
      .fill_o            (fill),
      .fill_hdr_o        (fill_hdr),
      .fill_err_o        (fill_err),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_grant)
  );

  // HIT AND FILL INPUTS
  check_in_t hit_check;
  check_in_t fill_check;

  always_comb begin
    hit_check        = '0;
    hit_check.hdr    = hit_hdr;
    hit_check.key    = hit.key;
    hit_check.sb_fmt = hit.sb_fmt;
    hit_check.dest   = DEST_IDX_W'(hit.slot);
  end

  always_comb begin
    fill_check           = '0;
    fill_check.hdr       = fill_hdr;
    fill_check.key       = fill.key;
    fill_check.sb_fmt    = fill.sb_fmt;
    fill_check.dest      = DEST_IDX_W'(fill.slot);
    fill_check.fetch_err = fill_err;
  end

  // MERGE INPUT
  check_in_t merge_check;
  logic merge_grant;

  always_comb begin
    merge_check           = '0;
    merge_check.hdr       = merge_req_i.hdr;
    merge_check.key       = merge_req_i.key;
    merge_check.sb_fmt    = merge_req_i.sb_fmt;
    merge_check.to_ab     = 1'b1;
    merge_check.dest      = DEST_IDX_W'(merge_req_i.ab);
    merge_check.fetch_err = merge_req_i.hdr_err;
  end

  assign merge_req_ready_o = merge_grant;

  // CHECK INPUT ARBITRATION
  logic [2:0] check_request;
  logic [2:0] check_grant;
  logic check_grant_valid;
  logic check_in_ready;
  check_in_t check_pick;

  assign check_request = {merge_req_valid_i, fill_valid, hit_valid};

  skf_rr_arb #(
      .NumReq(3)
  ) u_check_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (check_request),
      .accept_i(check_in_ready),
      .grant_o (check_grant),
      .grant_index_o(),
      .valid_o (check_grant_valid)
  );

  assign hit_grant   = check_grant[0] && check_in_ready;
  assign fill_grant  = check_grant[1] && check_in_ready;
  assign merge_grant = check_grant[2] && check_in_ready;

  always_comb begin
    unique case (1'b1)
      check_grant[0]: check_pick = hit_check;
      check_grant[1]: check_pick = fill_check;
      default: check_pick = merge_check;
    endcase
  end

  // CHECK STAGE 1: CHECK CODE, LENGTH SUM, FIELD TESTS
  logic check1_valid_q;
  check_in_t check1_q;
  logic check1_ready;
  logic check1_fault;
  logic [11:0] length_sum;
  logic lengths_bad;
  logic [LEN_W:0] tile_bytes;

  assign check_in_ready = !check1_valid_q || check1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_valid_q <= 1'b0;
    end else if (check_in_ready) begin
      check1_valid_q <= check_grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_in_ready && check_grant_valid) check1_q <= check_pick;
  end

  always_comb begin
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    lengths     = check1_q.hdr.len;
    tile_bytes  = sb_tile_bytes(check1_q.sb_fmt);
    length_sum  = '0;
    lengths_bad = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      length_sum = length_sum + 12'(lengths[tile]);
      if ((lengths[tile] == '0) || ((LEN_W + 1)'(lengths[tile]) > tile_bytes)) lengths_bad = 1'b1;
    end
    check1_fault = (check1_q.hdr.check != hdr_check_code(check1_q.hdr)) ||
        (check1_q.hdr.mode == MODE_RSVD2) || (check1_q.hdr.mode == MODE_RSVD3) ||
        ((check1_q.hdr.mode == MODE_COMP) &&
         ((hdr_sb_fmt(check1_q.hdr) != check1_q.sb_fmt) || lengths_bad));
  end

  // CHECK STAGE 2: JOB BUILD
  logic check2_valid_q;
  logic check2_ready;
  check_in_t check2_q;
  logic check2_fault_q;
  logic [11:0] length_sum_q;
  issue_t check2_issue;
  logic job_queue_ready;

  assign check1_ready = !check2_valid_q || check2_ready;
  assign check2_ready = job_queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check2_valid_q <= 1'b0;
    end else if (check1_ready) begin
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check1_ready && check1_valid_q) begin
      check2_q       <= check1_q;
      check2_fault_q <= check1_fault;
      length_sum_q   <= length_sum;
    end
  end

  always_comb begin
    check2_issue                = '0;
    check2_issue.job.to_ab      = check2_q.to_ab;
    check2_issue.job.dest       = check2_q.dest;
    check2_issue.job.sb_fmt     = check2_q.sb_fmt;
    check2_issue.job.err        = check2_fault_q || check2_q.fetch_err;
    check2_issue.job.solid      = (check2_q.hdr.mode == MODE_SOLID);
    check2_issue.job.len        = check2_q.hdr.len;
    check2_issue.job.colour     = check2_q.hdr.colour;
    check2_issue.job.body_beats = '0;
    if (!check2_issue.job.err && !check2_issue.job.solid) begin
      check2_issue.job.body_beats = BEATS_W'((length_sum_q + 12'(BEAT_BYTES - 1)) >> BEAT_SHIFT);
    end
    check2_issue.body_addr = body_addr(desc_i[check2_q.key.surf], check2_q.sb_fmt, check2_q.key.sb,
                                       hdr_region(check2_q.hdr));
  end

  assign hdr_err_valid_o = check2_valid_q && check2_ready && check2_fault_q && !check2_q.fetch_err;
  assign hdr_err_o.key   = check2_q.key;
  assign hdr_err_o.merge = check2_q.to_ab;

  // JOB QUEUE AND BODY ISSUE
  // A body read is issued with its job only when the body FIFO has room for all its beats and
  // the decode work already queued is within the fetch lead, so bodies arrive just in time.
  issue_t head;
  logic head_valid;
  logic head_ready;
  logic head_needs_body;
  logic body_ar_push_ready;
  logic job_push_ready;
  logic [CreditW-1:0] body_credit_q;
  logic [WorkW-1:0] queued_work_q;
  logic room_ok;
  logic lead_ok;
  logic issue;
  skf_axi_mst_ax_t body_ar;

  skf_fifo #(
      .data_t(issue_t),
      .Depth (JobQueueDepth)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (check2_issue),
      .in_valid_i (check2_valid_q),
      .in_ready_o (job_queue_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .count_o    ()
  );

  assign head_needs_body = (head.job.body_beats != '0);
  assign room_ok = (body_credit_q >= CreditW'(head.job.body_beats));
  assign lead_ok = (queued_work_q <= WorkW'(fetch_lead_i));
  assign issue = head_valid && job_push_ready &&
      (!head_needs_body || (room_ok && lead_ok && body_ar_push_ready));
  assign head_ready = issue;

  always_comb begin
    body_ar       = '0;
    body_ar.id    = mst_id(ID_BODY, '0);
    body_ar.addr  = head.body_addr;
    body_ar.len   = 8'(head.job.body_beats - 1'b1);
    body_ar.size  = AxSizeBeat;
    body_ar.burst = BURST_INCR;
    body_ar.cache = AxCache;
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_body_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (body_ar),
      .in_valid_i (issue && head_needs_body),
      .in_ready_o (body_ar_push_ready),
      .out_data_o (body_ar_o),
      .out_valid_o(body_ar_valid_o),
      .out_ready_i(body_ar_ready_i),
      .count_o    ()
  );

  skf_fifo #(
      .data_t(skf_dec_job_t),
      .Depth (2)
  ) u_job_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head.job),
      .in_valid_i (issue),
      .in_ready_o (job_push_ready),
      .out_data_o (job_o),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_credit_q <= CreditW'(BodyFifoBeats);
      queued_work_q <= '0;
    end else begin
      body_credit_q <= body_credit_q - ((issue && head_needs_body) ?
          CreditW'(head.job.body_beats) : '0) + CreditW'(body_pop_i);
      queued_work_q <= queued_work_q + (issue ? WorkW'(sb_beats(
          head.job.sb_fmt
      )) : '0) - WorkW'(dec_beat_i);
    end
  end

  // STATUS
  assign idle_o = tags_idle && !check1_valid_q && !check2_valid_q && !head_valid && !job_valid_o &&
      !body_ar_valid_o && (queued_work_q == '0) && (body_credit_q == CreditW'(BodyFifoBeats));

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_body_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_credit_q <= CreditW'(BodyFifoBeats));
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));
`endif

endmodule
