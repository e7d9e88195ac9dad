// Decoder body run plan: the bytes that each fetched beat supplies to the packed body.
module skf_dec_gather #(
    parameter  int unsigned PlanDepth = 4,
    localparam int unsigned OffsetW   = skf_pkg::SB_OFS_W + 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // accepted job with a body: record ends in the packed body and the tiles that open a run
    input  logic                                       plan_valid_i,
    input  logic [skf_pkg::NUM_TILES-1:0][OffsetW-1:0] tile_end_i,
    input  logic [skf_pkg::NUM_TILES-1:0]              run_start_i,
    // next fetched beat of the body stream
    output logic                                       fetch_ready_o,
    output logic [   skf_pkg::STRB_W-1:0]              fetch_mask_o,
    output logic                                       fetch_emit_o,
    output logic                                       fetch_job_last_o,
    input  logic                                       fetch_take_i,
    output logic                                       idle_o
);

  import skf_pkg::*;

  localparam int unsigned RankW = RUN_IDX_W;

  // Run k of a job covers packed bytes [start, end). Its fetched beats are floor(start/32) to
  // ceil(end/32) - 1, and the first beat of the next run is its last one when end is not aligned.
  typedef struct packed {
    logic [BEAT_SHIFT-1:0] first_byte;
    logic [BEAT_W-1:0] last_beat;
    logic [BEAT_SHIFT-1:0] end_byte;  // zero when the run ends on a beat boundary
    logic shared;  // last beat shared with the next run
    logic last;  // last run of the job
  } run_t;

  typedef run_t [NUM_TILES-1:0] plan_t;

  // RUN RANKS
  logic rank_valid_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] rank_end_q;
  logic [NUM_TILES-1:0] rank_start_q;
  logic [NUM_TILES-1:0][RankW-1:0] rank_q;  // run index of each run's first tile
  logic [NUM_TILES-1:0][RankW-1:0] rank;

  always_comb begin
    logic [RankW:0] count;
    count = '0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      count += (RankW + 1)'(run_start_i[tile]);
      rank[tile] = RankW'(count - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rank_valid_q <= 1'b0;
    else rank_valid_q <= plan_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (plan_valid_i) begin
      rank_end_q   <= tile_end_i;
      rank_start_q <= run_start_i;
      rank_q       <= rank;
    end
  end

  // RUN TABLE
  plan_t plan;

  always_comb begin
    skf_run_spans_t spans;
    spans = run_spans(rank_end_q, rank_start_q, rank_q);
    for (int unsigned run = 0; run < NUM_TILES; run++) begin
      skf_run_span_t span;
      run_t entry;
      span = spans[run];
      entry.first_byte = BEAT_SHIFT'(span.start);
      entry.last_beat = BEAT_W'(span.stop[OffsetW-1:BEAT_SHIFT]) -
          BEAT_W'(span.stop[BEAT_SHIFT-1:0] == '0);
      entry.end_byte = span.stop[BEAT_SHIFT-1:0];
      entry.shared = span.more && (span.stop[BEAT_SHIFT-1:0] != '0);
      entry.last = !span.more;
      plan[run] = entry;
    end
  end

  // PLAN QUEUE
  plan_t head;
  logic  head_valid;
  logic  head_pop;
  logic  queue_in_ready;

  skf_fifo #(
      .data_t(plan_t),
      .Depth (PlanDepth)
  ) u_plan_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (plan),
      .in_valid_i (rank_valid_q),
      .in_ready_o (queue_in_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    ()
  );

  // RUN WALK
  // The current run sits in entry 0 and the table shifts down at each run end, so the next run
  // never needs an index.
  logic walk_valid_q;
  plan_t runs_q;
  logic [BEAT_W-1:0] beat_q;  // index of the next fetched beat in the packed body
  logic first_q;  // the next fetched beat is the first of its run
  logic at_last;
  logic job_end;
  logic [STRB_W-1:0] low_mask;
  logic [STRB_W-1:0] high_mask;

  assign at_last = (beat_q == runs_q[0].last_beat);
  assign job_end = at_last && runs_q[0].last;
  assign head_pop = head_valid && (!walk_valid_q || (fetch_take_i && job_end));

  assign low_mask = first_q ? ({STRB_W{1'b1}} << runs_q[0].first_byte) : {STRB_W{1'b1}};
  assign high_mask = (at_last && (runs_q[0].end_byte != '0)) ?
      ~({STRB_W{1'b1}} << runs_q[0].end_byte) : {STRB_W{1'b1}};

  assign fetch_ready_o = walk_valid_q;
  assign fetch_mask_o = low_mask & high_mask;
  assign fetch_emit_o = !(at_last && runs_q[0].shared);
  assign fetch_job_last_o = job_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      runs_q <= '0;
      beat_q <= '0;
      first_q <= 1'b0;
    end else if (head_pop) begin
      walk_valid_q <= 1'b1;
      runs_q <= head;
      beat_q <= '0;
      first_q <= 1'b1;
    end else if (fetch_take_i && walk_valid_q) begin
      if (job_end) begin
        walk_valid_q <= 1'b0;
      end else if (at_last) begin
        runs_q  <= {run_t'('0), runs_q[NUM_TILES-1:1]};
        beat_q  <= runs_q[0].shared ? beat_q : beat_q + 1'b1;
        first_q <= 1'b1;
      end else begin
        beat_q  <= beat_q + 1'b1;
        first_q <= 1'b0;
      end
    end
  end

  assign idle_o = !rank_valid_q && !head_valid && !walk_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_plan_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_valid_q |-> queue_in_ready);
  a_take_planned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_take_i |-> walk_valid_q);
  a_plan_first_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_valid_i |-> run_start_i[0]);
  a_mask_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid_q |-> fetch_mask_o != '0);
  a_walk_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid_q |->
                   beat_q <= runs_q[0].last_beat);
`endif

endmodule
