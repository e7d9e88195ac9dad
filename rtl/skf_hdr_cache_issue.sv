// Body run reads and decoder job push of the header cache, in job order.
module skf_hdr_cache_issue #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    parameter bit Texture = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] fetch_lead_i,
    output logic idle_o,
    // checked job with its body runs
    input skf_pkg::skf_dec_job_t plan_job_i,
    input logic [skf_pkg::NUM_TILES-1:0] plan_run_delta_i,
    input logic [skf_pkg::NUM_TILES-1:0][skf_pkg::BEAT_W-1:0] plan_run_first_i,
    input logic [skf_pkg::NUM_TILES-1:0][skf_pkg::BEATS_W-1:0] plan_run_beats_i,
    input logic [skf_pkg::RUN_IDX_W-1:0] plan_last_run_i,
    input logic [1:0][skf_pkg::ADDR_W-1:0] plan_region_addr_i,
    input logic plan_valid_i,
    output logic plan_ready_o,
    // body fetch (class BODY) on the master
    output skf_pkg::skf_axi_mst_ax_t body_ar_o,
    output logic body_ar_valid_o,
    input logic body_ar_ready_i,
    // decoder jobs and body FIFO accounting
    output skf_pkg::skf_dec_job_t job_o,
    output logic job_valid_o,
    input logic job_ready_i,
    input logic body_pop_i,
    input logic dec_beat_i
);

  import skf_pkg::*;

  localparam int unsigned BodyFifoBeats = cfg_field(Cfg, CfgBodyFifoBeats);
  localparam int unsigned CreditW = $clog2(BodyFifoBeats + 1);
  localparam int unsigned WorkW = 10;
  localparam int unsigned BusyW = WorkW + 1;  // queued work plus one fetch lead and one body
  localparam int unsigned RankW = RUN_IDX_W;
  localparam int unsigned JobQueueDepth = 4;
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);
  localparam logic [ID_INDEX_W-1:0] BodyIndex = Texture ? TEX_BODY_READ_INDEX : BODY_READ_INDEX;

  // body read of one run: beats first_beat to first_beat + beats - 1 of its region
  typedef struct packed {
    logic delta;  // run lies in the delta region
    logic [BEAT_W-1:0] first_beat;
    logic [BEATS_W-1:0] beats;
  } run_t;

  // decoder job with its body runs
  typedef struct packed {
    skf_dec_job_t job;
    run_t [NUM_TILES-1:0] run;
    logic [RankW-1:0] last_run;
    logic [1:0][ADDR_W-1:0] region_addr;  // base region, delta region
  } issue_t;

  // Client beats that the decoder writes for a job: the beats holding a masked tile
  function automatic logic [BEATS_W-1:0] masked_beats(skf_sb_fmt_t sb_fmt,
                                                      logic [NUM_TILES-1:0] tiles);
    logic [BEATS_W-1:0] count;
    count = '0;
    if (sb_code(sb_fmt) == CODE_R8) begin
      for (int pair = 0; pair < NUM_TILES / 2; pair++) begin
        count += BEATS_W'(tiles[2*pair] || tiles[2*pair+1]);
      end
    end else begin
      for (int tile = 0; tile < NUM_TILES; tile++) count += BEATS_W'(tiles[tile]);
      count = count << (sb_shift(sb_fmt) - 4'd9);
    end
    return count;
  endfunction

  issue_t plan;
  run_t [NUM_TILES-1:0] plan_runs;

  // Icarus Verilog 13 takes no variable index into a struct member, so the runs are gathered in
  // an array of their own before they go into the plan.
  always_comb begin
    run_t entry;
    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      entry.delta = plan_run_delta_i[run];
      entry.first_beat = plan_run_first_i[run];
      entry.beats = plan_run_beats_i[run];
      plan_runs[run] = entry;
    end
  end

  always_comb begin
    plan = '0;
    plan.job = plan_job_i;
    plan.run = plan_runs;
    plan.last_run = plan_last_run_i;
    plan.region_addr = plan_region_addr_i;
  end

  // FETCHED BEATS (TEXTURE PATH)
  // Masked runs may leave gaps, so the fetch is the sum of the run lengths rather than the body
  // plus the shared beats. The sum gets a stage of its own to keep it off the run table.
  issue_t queue_in;
  logic   queue_in_valid;
  logic   queue_in_ready;
  logic   fetch_idle;

  if (Texture) begin : g_fetch_stage
    logic fetch_valid_q;
    issue_t fetch_q;
    run_t [NUM_TILES-1:0] fetch_runs;

    assign plan_ready_o = !fetch_valid_q || queue_in_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_valid_q <= 1'b0;
      end else if (plan_ready_o) begin
        fetch_valid_q <= plan_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (plan_ready_o && plan_valid_i) fetch_q <= plan;
    end

    assign fetch_runs = fetch_q.run;

    always_comb begin
      logic [BEATS_W-1:0] total;
      total = '0;
      for (int unsigned run = 0; run < NUM_TILES; run++) total += fetch_runs[run].beats;
      queue_in = fetch_q;
      if (fetch_q.job.body_beats != '0) queue_in.job.fetch_beats = total;
    end

    assign queue_in_valid = fetch_valid_q;
    assign fetch_idle = !fetch_valid_q;
  end else begin : g_no_fetch_stage
    assign plan_ready_o = queue_in_ready;
    assign queue_in = plan;
    assign queue_in_valid = plan_valid_i;
    assign fetch_idle = 1'b1;
  end

  // JOB QUEUE AND BODY ISSUE
  // Each run of a body is read by its own AR, in tile order, once the body FIFO has room for that
  // run's beats. The job goes to the decoder with the first AR, when lead_ok allows it.
  issue_t head;
  logic head_valid;
  logic head_ready;
  logic head_needs_body;
  logic body_ar_push_ready;
  logic job_push_ready;
  logic [CreditW-1:0] body_credit_q;
  logic [WorkW-1:0] queued_work_q;
  logic [RankW-1:0] run_q;  // next run of the head job to issue
  logic [BEATS_W-1:0] head_work;  // beats the decoder will write
  run_t [NUM_TILES-1:0] head_runs;
  logic [1:0][ADDR_W-1:0] head_region_addr;
  logic [ADDR_W-1:0] run_region_addr;  // region of the run at the head
  run_t run;
  logic run_first;
  logic run_last;
  logic room_ok;
  logic lead_ok;
  logic job_issue;
  logic run_issue;
  skf_axi_mst_ax_t body_ar;

  skf_fifo #(
      .data_t(issue_t),
      .Depth (JobQueueDepth)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (queue_in),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .count_o    ()
  );

  if (Texture) begin : g_masked_work
    assign head_work = masked_beats(head.job.sb_fmt, head.job.tile_mask);
  end else begin : g_whole_work
    assign head_work = sb_beats(head.job.sb_fmt);
  end

  assign head_runs = head.run;
  assign head_region_addr = head.region_addr;
  assign run_region_addr = run.delta ? head_region_addr[1] : head_region_addr[0];
  assign run = head_runs[run_q];
  assign run_first = (run_q == '0);
  assign run_last = (run_q == head.last_run);
  assign head_needs_body = (head.job.fetch_beats != '0);
  assign room_ok = (body_credit_q >= CreditW'(run.beats));
  assign job_issue = head_valid && run_first && job_push_ready &&
      (!head_needs_body || (room_ok && lead_ok && body_ar_push_ready));
  assign run_issue = head_valid && head_needs_body && room_ok && body_ar_push_ready &&
      (!run_first || (job_push_ready && lead_ok));
  assign head_ready = head_needs_body ? (run_issue && run_last) : job_issue;

  // The run's first beat is added, not ORed, because a compacted block starts at any beat of its
  // page. Every run stays inside one 4 KB page, so the add is limited to the in-page bits.
  always_comb begin
    logic [PAGE_SHIFT-1:0] in_page;
    in_page = run_region_addr[PAGE_SHIFT-1:0] +
        PAGE_SHIFT'({run.first_beat, {BEAT_SHIFT{1'b0}}});
    body_ar = '0;
    body_ar.id = mst_id(ID_BODY, BodyIndex);
    body_ar.addr = {run_region_addr[ADDR_W-1:PAGE_SHIFT], in_page};
    body_ar.len = 8'(run.beats - 1'b1);
    body_ar.size = AxSizeBeat;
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
      .in_valid_i (run_issue),
      .in_ready_o (body_ar_push_ready),
      .out_data_o (body_ar_o),
      .out_valid_o(body_ar_valid_o),
      .out_ready_i(body_ar_ready_i),
      .count_o    ()
  );

  // JOB LEAD (TEXTURE PATH)
  // A one-tile job decodes in two cycles, far less than its body read takes to return, so the
  // texture path queues a job for every read credit ahead of the decoder. The decoder's own
  // queue alone would hold the body reads in flight to about seven.
  skf_dec_job_t lead_job;
  logic lead_valid;
  logic lead_ready;
  logic lead_idle;

  if (Texture) begin : g_job_lead
    localparam int unsigned LeadJobs = cfg_field(Cfg, CfgRdCredits);

    skf_fifo #(
        .data_t(skf_dec_job_t),
        .Depth (LeadJobs)
    ) u_job_lead (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  (head.job),
        .in_valid_i (job_issue),
        .in_ready_o (job_push_ready),
        .out_data_o (lead_job),
        .out_valid_o(lead_valid),
        .out_ready_i(lead_ready),
        .count_o    ()
    );

    assign lead_idle = !lead_valid;
  end else begin : g_no_job_lead
    assign lead_job = head.job;
    assign lead_valid = job_issue;
    assign job_push_ready = lead_ready;
    assign lead_idle = 1'b1;
  end

  skf_fifo #(
      .data_t(skf_dec_job_t),
      .Depth (2)
  ) u_job_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (lead_job),
      .in_valid_i (lead_valid),
      .in_ready_o (lead_ready),
      .out_data_o (job_o),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .count_o    ()
  );

  // DECODER BUSY TIME
  // A body is due FETCH_LEAD plus its own beats after its AR, and its job decodes from then or once
  // the decoder is free, whichever is later. A job without a body decodes no earlier than DecStart
  // after its issue. A body AR leaves only when the decoder is due to be free by the time its body
  // is due. The busy time includes the wait for bodies in flight and never drops below the queued
  // work. The texture path decodes a job in a few cycles and compares the queued work with the lead.
  if (Texture) begin : g_queued_lead
    assign lead_ok = (queued_work_q <= WorkW'(fetch_lead_i));
  end else begin : g_busy_lead
    // Job issue to the first decoded beat of an idle decoder: the job FIFO, four decoder stages up
    // to the group issue and nine from there to the write.
    localparam int unsigned DecStart = 14;

    logic [BusyW-1:0] busy_q;  // cycles until the decoder is due to be free
    logic [BusyW-1:0] busy_left;
    logic [BusyW-1:0] busy_start;
    logic [BusyW-1:0] start_floor;  // earliest start of the head job's decode
    logic [BusyW-1:0] lead_limit;

    assign lead_limit = BusyW'(fetch_lead_i) + BusyW'(head.job.fetch_beats);
    assign lead_ok = (busy_q <= lead_limit);
    assign busy_left = (busy_q > BusyW'(queued_work_q)) ? busy_q - 1'b1 :
        BusyW'(queued_work_q - WorkW'(dec_beat_i));
    assign start_floor = head_needs_body ? lead_limit : BusyW'(DecStart);
    assign busy_start = (busy_left < start_floor) ? start_floor : busy_left;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= '0;
      end else begin
        busy_q <= job_issue ? busy_start + BusyW'(head_work) : busy_left;
      end
    end

`ifndef SKF_NO_ASSERT
    a_busy_covers_work :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q >= BusyW'(queued_work_q));
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_credit_q <= CreditW'(BodyFifoBeats);
      queued_work_q <= '0;
      run_q <= '0;
    end else begin
      body_credit_q <= body_credit_q - (run_issue ? CreditW'(run.beats) : '0) +
          CreditW'(body_pop_i);
      queued_work_q <= queued_work_q + (job_issue ? WorkW'(head_work) : '0) - WorkW'(dec_beat_i);
      if (head_ready) run_q <= '0;
      else if (run_issue) run_q <= run_q + 1'b1;
    end
  end

  // STATUS
  assign idle_o = fetch_idle && lead_idle && !head_valid && !job_valid_o && !body_ar_valid_o &&
      (queued_work_q == '0) && (body_credit_q == CreditW'(BodyFifoBeats));

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_body_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_credit_q <= CreditW'(BodyFifoBeats));
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  // beats issued for the head job so far, and the end of its last run
  logic [BEATS_W-1:0] issued_q;
  logic [BEATS_W-1:0] issued_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      issued_end_q <= '0;
    end else if (head_ready) begin
      issued_q <= '0;
      issued_end_q <= '0;
    end else if (run_issue) begin
      issued_q <= issued_q + run.beats;
      issued_end_q <= BEATS_W'(run.first_beat) + run.beats;
    end
  end

  // byte after the run inside its 4 KB page
  logic [PAGE_SHIFT:0] run_page_end;

  assign run_page_end = {1'b0, run_region_addr[PAGE_SHIFT-1:0]} +
      (PAGE_SHIFT + 1)'({run.first_beat, {BEAT_SHIFT{1'b0}}}) +
      (PAGE_SHIFT + 1)'({run.beats, {BEAT_SHIFT{1'b0}}});

  // A mask with a gap can fetch fewer beats than the gathered body spans.
  logic head_tiles_contiguous;

  assign head_tiles_contiguous = ((head.job.tile_mask + (head.job.tile_mask & -head.job.tile_mask)) &
      head.job.tile_mask) == '0;

  a_run_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue |-> run_page_end <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));
  a_run_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue |->
                   body_ar.addr == run_region_addr +
                   ADDR_W'({run.first_beat, {BEAT_SHIFT{1'b0}}}));
  a_credit_covers_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue |-> body_credit_q >= CreditW'(run.beats));
  a_run_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue |-> run.beats != '0 && run.beats <= BEATS_W'(SB_BEATS_MAX));
  a_run_first_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue && run_first && (head.job.tile_mask == '1) |-> run.first_beat == '0);
  a_run_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_issue && !run_first && (head.job.tile_mask == '1) |->
                   (BEATS_W'(run.first_beat) == issued_end_q) ||
                   (BEATS_W'(run.first_beat) + 1'b1 == issued_end_q));
  a_run_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue && !run_first |->
                   BEATS_W'(run.first_beat) + 1'b1 >= issued_end_q);
  a_run_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> run_q <= head.last_run);
  a_run_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_issue && run_last |->
                   issued_q + run.beats == head.job.fetch_beats);
  a_job_with_first_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_issue && head_needs_body |-> run_issue && run_first);
  a_body_beats_gathered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid && head_needs_body |->
                   head.job.body_beats != '0 &&
                   (!head_tiles_contiguous || head.job.body_beats <= head.job.fetch_beats));
  a_job_tiles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> job_o.tile_mask != '0 &&
                   (job_o.run_start & ~job_o.tile_mask) == '0 &&
                   (job_o.err || job_o.solid || job_o.run_start != '0));

  if (!Texture) begin : g_display_checks
    a_job_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> job_o.tile_mask == '1);
  end
`endif

endmodule
