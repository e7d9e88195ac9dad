// Streaming decoder of SB bodies into client bytes at 32 bytes a cycle.
module skf_dec #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  skf_pkg::skf_dec_job_t   job_i,
    input  logic                    job_valid_i,
    output logic                    job_ready_o,
    input  skf_pkg::skf_body_beat_t body_i,
    input  logic                    body_valid_i,
    output logic                    body_pop_o,
    output skf_pkg::skf_dec_write_t write_o,
    output logic                    write_valid_o,
    output logic                    idle_o
);

  import skf_pkg::*;

  localparam int unsigned FifoBeats = cfg_field(Cfg, CfgBodyFifoBeats);
  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned WindowBeats = 8;
  localparam int unsigned SlotW = $clog2(WindowBeats);
  localparam int unsigned CountW = 8;  // body beat counters, compared as signed differences
  localparam int unsigned OffsetW = SB_OFS_W + 1;
  localparam int unsigned PrefixW = LEN_W + 2;
  localparam int unsigned GroupW = 4;
  localparam int unsigned Lanes = 4;
  localparam int unsigned RecordW = 8 * TILE_BYTES_MAX;
  localparam int unsigned SecondW = 128;
  localparam int unsigned TagW = 1 + DEST_IDX_W + BEAT_W + 2;
  localparam int unsigned FaultW = BEAT_SHIFT + 1;

  // job with its coding format in place of the SB format
  typedef struct packed {
    logic to_ab;
    logic [DEST_IDX_W-1:0] destination;
    skf_code_e code;
    logic solid;
    logic error;
    logic [NUM_TILES-1:0] raw;
    logic [COLOUR_W-1:0] colour;
    logic [BEATS_W-1:0] body_beats;  // packed beats
  } job_t;

  typedef struct packed {
    job_t job;
    logic [NUM_TILES-1:0][OffsetW-1:0] tile_end;  // gathered body byte after each reservation
    logic [GroupW-1:0] first_group;
    logic [NUM_TILES-1:0] later_groups;  // masked groups after the first
  } job_entry_t;

  typedef struct packed {
    logic to_ab;
    logic [DEST_IDX_W-1:0] destination;
    logic [BEAT_W-1:0] beat;
    logic last;
    logic error;
  } tag_t;

  // log2 of the group beats
  function automatic logic [1:0] group_shift(skf_code_e code);
    return 2'(code_group_beats(code) >> 1);
  endfunction

  function automatic logic [GroupW-1:0] lowest_index(logic [NUM_TILES-1:0] mask);
    logic [GroupW-1:0] index;
    index = '0;
    for (int tile = NUM_TILES - 1; tile >= 0; tile--) begin
      if (mask[tile]) index = GroupW'(tile);
    end
    return index;
  endfunction

  // JOB INTAKE
  // Room is counted over both prefix stages and the queue, so the prefix stages never stall.
  logic job_accept;
  logic job_pop;
  logic [BEATS_W-1:0] job_fetch_beats;
  logic [JobCountW-1:0] jobs_pending_q;

  assign job_ready_o = jobs_pending_q < JobCountW'(JobDepth);
  assign job_accept = job_valid_i && job_ready_o;
  assign job_fetch_beats = (job_i.solid || job_i.err) ? '0 : job_i.fetch_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) jobs_pending_q <= '0;
    else jobs_pending_q <= jobs_pending_q + JobCountW'(job_accept) - JobCountW'(job_pop);
  end

  // PREFIX SUMS, STAGE 1
  // A masked job fetches only the beats from floor(O_first/32) on, so its gathered body starts
  // there. Lengths outside the masked tiles' span are dropped and the offsets start at O_first mod
  // 32, which keeps every byte in its lane. A full mask leaves the sums as they were.
  logic prefix_valid_q;
  job_t prefix_job_q;
  logic [NUM_TILES-1:0] prefix_run_start_q;
  logic [NUM_TILES-1:0][PrefixW-1:0] prefix_sum_q;  // inclusive sum inside each group of four
  logic [BEAT_SHIFT-1:0] prefix_phase_q;  // O_first mod 32
  logic [GroupW-1:0] prefix_first_group_q;
  logic [NUM_TILES-1:0] prefix_later_groups_q;
  logic [NUM_TILES-1:0][PrefixW-1:0] prefix;
  logic [NUM_TILES-1:0][LEN_W-1:0] job_full_length;
  logic [NUM_TILES-1:0][LEN_W-1:0] job_length;
  logic [NUM_TILES-1:0] job_mask;
  logic [NUM_TILES-1:0] mask_first;  // lowest masked tile
  logic [NUM_TILES-1:0] mask_reached;  // tiles from the lowest masked one up
  logic [NUM_TILES-1:0] mask_span;  // tiles from the lowest masked one to the highest
  logic [NUM_TILES-1:0] job_run_start;
  logic [BEAT_SHIFT-1:0] job_phase;
  logic [NUM_TILES-1:0] job_groups;
  logic [GroupW-1:0] job_first_group;

  assign job_mask   = job_i.tile_mask;
  assign mask_first = job_mask & (~job_mask + 1'b1);

  always_comb begin
    logic [NUM_TILES-1:0] from_above;
    logic seen;
    seen = 1'b0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      seen = seen || job_mask[tile];
      mask_reached[tile] = seen;
    end
    seen = 1'b0;
    for (int tile = NUM_TILES - 1; tile >= 0; tile--) begin
      seen = seen || job_mask[tile];
      from_above[tile] = seen;
    end
    mask_span = mask_reached & from_above;
  end

  assign job_full_length = job_i.len;

  always_comb begin
    job_phase = '0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      job_length[tile] = mask_span[tile] ? job_full_length[tile] : '0;
      if (!mask_reached[tile]) job_phase += BEAT_SHIFT'(job_full_length[tile]);
    end
  end

  // The first run opens at tile 0, ahead of tiles of zero length, so the gather starts at bit 0.
  assign job_run_start = (job_i.run_start & mask_span & ~mask_first) | NUM_TILES'(1);

  // groups to decode: tile pairs in R8, tiles otherwise
  always_comb begin
    job_groups = job_mask;
    if (sb_code(job_i.sb_fmt) == CODE_R8) begin
      job_groups = '0;
      for (int unsigned group = 0; group < NUM_TILES / 2; group++) begin
        job_groups[group] = job_mask[2*group] || job_mask[2*group+1];
      end
    end
    job_first_group = lowest_index(job_groups);
  end

  always_comb begin
    for (int unsigned group = 0; group < NUM_TILES / 4; group++) begin
      logic [PrefixW-1:0] sum;
      sum = '0;
      for (int unsigned index = 0; index < 4; index++) begin
        sum += PrefixW'(job_length[4*group+index]);
        prefix[4*group+index] = sum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefix_valid_q <= 1'b0;
    else prefix_valid_q <= job_accept;
  end

  always_ff @(posedge clk_i) begin
    if (job_accept) begin
      prefix_job_q.to_ab <= job_i.to_ab;
      prefix_job_q.destination <= job_i.dest;
      prefix_job_q.code <= sb_code(job_i.sb_fmt);
      prefix_job_q.solid <= job_i.solid;
      prefix_job_q.error <= job_i.err;
      prefix_job_q.raw <= job_i.raw;
      prefix_job_q.colour <= job_i.colour;
      prefix_job_q.body_beats <= '0;
      prefix_run_start_q <= job_run_start;
      prefix_sum_q <= prefix;
      prefix_phase_q <= job_phase;
      prefix_first_group_q <= job_first_group;
      prefix_later_groups_q <= job_groups & (job_groups - 1'b1);
    end
  end

  // PREFIX SUMS, STAGE 2
  logic entry_valid_q;
  job_entry_t entry_q;
  logic [NUM_TILES-1:0] entry_run_start_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] tile_end;

  logic [3:0][OffsetW-1:0] group_base;

  assign group_base[0] = OffsetW'(prefix_phase_q);
  assign group_base[1] = group_base[0] + OffsetW'(prefix_sum_q[3]);
  assign group_base[2] = group_base[1] + OffsetW'(prefix_sum_q[7]);
  assign group_base[3] = group_base[2] + OffsetW'(prefix_sum_q[11]);

  always_comb begin
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      tile_end[tile] = group_base[tile/4] + OffsetW'(prefix_sum_q[tile]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) entry_valid_q <= 1'b0;
    else entry_valid_q <= prefix_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (prefix_valid_q) begin
      entry_q.job <= prefix_job_q;
      entry_q.tile_end <= tile_end;
      entry_q.first_group <= prefix_first_group_q;
      entry_q.later_groups <= prefix_later_groups_q;
      entry_run_start_q <= prefix_run_start_q;
    end
  end

  // JOB QUEUE
  // From here on body_beats holds the gathered beats of the job, zero without a body.
  job_entry_t entry_body;
  job_entry_t queue_entry;
  logic queue_valid;
  logic queue_in_ready;
  logic [$clog2(JobDepth+1)-1:0] queue_count;

  always_comb begin
    logic [OffsetW-1:0] total;
    total = entry_q.tile_end[NUM_TILES-1];
    entry_body = entry_q;
    if (!entry_q.job.solid && !entry_q.job.error) begin
      entry_body.job.body_beats = BEATS_W'(total >> BEAT_SHIFT) +
          BEATS_W'(total[BEAT_SHIFT-1:0] != '0);
    end
  end

  skf_fifo #(
      .data_t(job_entry_t),
      .Depth (JobDepth)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (entry_body),
      .in_valid_i (entry_valid_q),
      .in_ready_o (queue_in_ready),
      .out_data_o (queue_entry),
      .out_valid_o(queue_valid),
      .out_ready_i(job_pop),
      .count_o    (queue_count)
  );

  // RUN PLAN
  // Fetched beats of one packed beat index come from the runs that share it, and the plan gives
  // each its byte range.
  logic gather_ready;
  logic [STRB_W-1:0] gather_mask;
  logic gather_emit;
  logic gather_job_last;
  logic gather_idle;

  skf_dec_gather #(
      .PlanDepth(JobDepth)
  ) u_gather (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .plan_valid_i    (entry_valid_q && (entry_body.job.body_beats != '0)),
      .tile_end_i      (entry_q.tile_end),
      .run_start_i     (entry_run_start_q),
      .fetch_ready_o   (gather_ready),
      .fetch_mask_o    (gather_mask),
      .fetch_emit_o    (gather_emit),
      .fetch_job_last_o(gather_job_last),
      .fetch_take_i    (body_pop_o),
      .idle_o          (gather_idle)
  );

  // BODY FIFO AND WINDOW
  logic [CountW-1:0] head_q;
  logic [CountW-1:0] tail;
  logic [WindowBeats-1:0][DATA_W-1:0] window;
  logic [WindowBeats-1:0][FaultW-1:0] window_fault;
  logic body_empty;

  skf_dec_body #(
      .FifoBeats  (FifoBeats),
      .WindowBeats(WindowBeats),
      .CountW     (CountW)
  ) u_body (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .body_i           (body_i),
      .body_valid_i     (body_valid_i),
      .body_pop_o       (body_pop_o),
      .gather_ready_i   (gather_ready),
      .gather_mask_i    (gather_mask),
      .gather_emit_i    (gather_emit),
      .gather_job_last_i(gather_job_last),
      .assign_valid_i   (job_accept),
      .assign_beats_i   (job_fetch_beats),
      .head_i           (head_q),
      .tail_o           (tail),
      .window_o         (window),
      .window_fault_o   (window_fault),
      .empty_o          (body_empty)
  );

  // CURRENT JOB
  logic current_valid_q;
  job_t current_job_q;
  logic [NUM_TILES-1:0][OffsetW-1:0] current_end_q;
  logic [NUM_TILES-1:0][BEATS_W-1:0] current_need_q;  // body beats loaded before the tile can go
  logic [GroupW-1:0] group_q;
  logic [NUM_TILES-1:0] later_q;  // masked groups still to issue after the current one
  logic [1:0] spacing_q;  // cycles until the output stage takes another group
  logic [CountW-1:0] base_q;  // first body beat of the current job
  logic error_sticky_q;

  logic [NUM_TILES-1:0][BEATS_W-1:0] need;
  logic [NUM_TILES-1:0][OffsetW-1:0] queue_end;
  logic [BEATS_W-1:0] queue_beats;

  assign queue_end   = queue_entry.tile_end;
  assign queue_beats = queue_entry.job.body_beats;

  always_comb begin
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      logic [BEATS_W-1:0] ceiling;
      logic [OffsetW-1:0] end_offset;
      end_offset = queue_end[tile];
      ceiling = BEATS_W'(end_offset >> BEAT_SHIFT) + BEATS_W'(|end_offset[BEAT_SHIFT-1:0]);
      need[tile] = (ceiling < queue_beats) ? ceiling : queue_beats;
    end
  end

  // GROUP ISSUE
  // A group is two R8 tiles or one tile of any other format, and becomes one to four output beats.
  logic pair;
  logic no_body;
  logic last_group;
  logic [3:0] tile_first;
  logic [3:0] tile_last;
  logic [OffsetW-1:0] start_offset;
  logic [7:0] second_offset;
  logic [OffsetW-1:0] end_offset;
  logic [BEATS_W-1:0] start_beat;
  logic [BEATS_W-1:0] next_beat;
  logic [BEATS_W-1:0] group_need;
  logic [CountW-1:0] loaded;
  logic body_ready;
  logic issue;
  logic [WindowBeats-1:0] group_slots;
  logic [WindowBeats-1:0] group_faults;
  logic [FaultW-1:0] group_reach;
  logic body_error;
  logic [Lanes-1:0] raw;
  logic [NUM_TILES-1:0] current_raw;
  logic [COLOUR_W-1:0] current_colour;

  assign current_raw = current_job_q.raw;
  assign current_colour = current_job_q.colour;
  assign pair = (current_job_q.code == CODE_R8);
  assign no_body = current_job_q.solid || current_job_q.error;
  assign last_group = (later_q == '0);
  assign tile_first = pair ? {group_q[2:0], 1'b0} : group_q;
  assign tile_last = pair ? {group_q[2:0], 1'b1} : group_q;
  assign start_offset = (tile_first == '0) ? '0 : current_end_q[tile_first-1'b1];
  assign second_offset = 8'(current_end_q[tile_first]);
  assign end_offset = current_end_q[tile_last];
  assign group_need = current_need_q[tile_last];

  always_comb begin
    logic [BEATS_W-1:0] start_floor;
    logic [BEATS_W-1:0] end_floor;
    start_floor = BEATS_W'(start_offset >> BEAT_SHIFT);
    end_floor   = BEATS_W'(end_offset >> BEAT_SHIFT);
    start_beat  = (start_floor < current_job_q.body_beats) ? start_floor : current_job_q.body_beats;
    next_beat   = (end_floor < current_job_q.body_beats) ? end_floor : current_job_q.body_beats;
    group_reach = FaultW'(STRB_W);
    if (end_floor < current_job_q.body_beats && end_offset[BEAT_SHIFT-1:0] != '0)
      group_reach = FaultW'(end_offset[BEAT_SHIFT-1:0]);
  end

  assign loaded = tail - base_q;
  assign body_ready = no_body || ($signed(loaded) >= $signed(CountW'(group_need)));
  assign issue = current_valid_q && (spacing_q == '0) && body_ready;
  assign job_pop = queue_valid && (!current_valid_q || (issue && last_group));

  // BODY ERRORS
  // A group takes an error when it reads a byte at or above the lowest failed byte of a beat. It
  // reads every byte of its beats but the last, and of that one the bytes below its reach.
  always_comb begin
    logic [  SlotW-1:0] first;
    logic [  SlotW-1:0] last;
    logic [BEATS_W-1:0] count;
    first = base_q[SlotW-1:0] + SlotW'(start_beat);
    last  = base_q[SlotW-1:0] + SlotW'(group_need) - 1'b1;
    count = (group_need > start_beat) ? group_need - start_beat : '0;
    for (int unsigned slot = 0; slot < WindowBeats; slot++) begin
      logic [ SlotW-1:0] distance;
      logic [FaultW-1:0] fault;
      distance = SlotW'(slot) - first;
      fault = window_fault[slot];
      group_slots[slot] = (count >= BEATS_W'(WindowBeats)) || (BEATS_W'(distance) < count);
      group_faults[slot] = (SlotW'(slot) == last) ? (fault < group_reach) : !fault[BEAT_SHIFT];
    end
    body_error = !no_body && (error_sticky_q || |(group_slots & group_faults));
  end

  always_comb begin
    if (no_body) begin
      raw = '1;
    end else if (pair) begin
      raw = {2'b11, current_raw[tile_last], current_raw[tile_first]};
    end else begin
      raw = {Lanes{current_raw[tile_first]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_job_q <= '0;
      group_q <= '0;
      later_q <= '0;
      spacing_q <= '0;
      base_q <= '0;
      head_q <= '0;
      error_sticky_q <= 1'b0;
    end else begin
      if (issue) begin
        spacing_q <= 2'(code_group_beats(current_job_q.code) - 3'd1);
        group_q <= lowest_index(later_q);
        later_q <= later_q & (later_q - 1'b1);
        error_sticky_q <= error_sticky_q || body_error;
        if (last_group) begin
          base_q <= base_q + CountW'(current_job_q.body_beats);
          head_q <= base_q + CountW'(current_job_q.body_beats);
        end else begin
          head_q <= base_q + CountW'(next_beat);
        end
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end

      if (job_pop) begin
        current_valid_q <= 1'b1;
        current_job_q <= queue_entry.job;
        group_q <= queue_entry.first_group;
        later_q <= queue_entry.later_groups;
        error_sticky_q <= 1'b0;
      end else if (issue && last_group) begin
        current_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop) begin
      current_end_q  <= queue_entry.tile_end;
      current_need_q <= need;
    end
  end

  // RECORD ALIGN
  // The window is a ring of beats. Five beats from the record's first beat cover any record, and a
  // byte shift inside them puts the record at bit 0.
  localparam int unsigned SpanBeats = RecordW / DATA_W + 1;

  logic [7:0] first_rotate;
  logic [7:0] second_rotate;
  logic [SpanBeats*DATA_W-1:0] first_span;
  logic [2*DATA_W-1:0] second_span;
  logic [RecordW-1:0] pattern;
  logic [RecordW-1:0] record;
  logic [SecondW-1:0] second;

  assign first_rotate  = {base_q[SlotW-1:0], 5'd0} + start_offset[7:0];
  assign second_rotate = {base_q[SlotW-1:0], 5'd0} + second_offset;

  always_comb begin
    for (int unsigned index = 0; index < SpanBeats; index++) begin
      first_span[DATA_W*index+:DATA_W] = window[first_rotate[7:5]+SlotW'(index)];
    end
    for (int unsigned index = 0; index < 2; index++) begin
      second_span[DATA_W*index+:DATA_W] = window[second_rotate[7:5]+SlotW'(index)];
    end
  end

  always_comb begin
    unique case (code_pix_shift(
        current_job_q.code
    ))
      2'd0: pattern = {(RecordW / 8) {current_colour[7:0]}};
      2'd1: pattern = {(RecordW / 16) {current_colour[15:0]}};
      2'd2: pattern = {(RecordW / 32) {current_colour[31:0]}};
      default: pattern = {(RecordW / 64) {current_colour}};
    endcase
  end

  assign record = current_job_q.solid ? pattern : RecordW'(first_span >> {first_rotate[4:0], 3'd0});
  assign second = current_job_q.solid ? pattern[SecondW-1:0] :
      SecondW'(second_span >> {second_rotate[4:0], 3'd0});

  logic align_valid_q;
  skf_code_e align_code_q;
  logic [Lanes-1:0] align_raw_q;
  tag_t align_tag_q;
  logic [RecordW-1:0] align_record_q;
  logic [SecondW-1:0] align_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) align_valid_q <= 1'b0;
    else align_valid_q <= issue;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      align_code_q <= current_job_q.code;
      align_raw_q <= raw;
      align_tag_q.to_ab <= current_job_q.to_ab;
      align_tag_q.destination <= current_job_q.destination;
      align_tag_q.beat <= BEAT_W'(group_q) << group_shift(current_job_q.code);
      align_tag_q.last <= last_group;
      align_tag_q.error <= current_job_q.error || body_error;
      align_record_q <= record;
      align_second_q <= second;
    end
  end

  // FIELD EXTRACTION
  logic unpack_valid;
  skf_code_e unpack_code;
  logic [Lanes-1:0] unpack_raw;
  logic [TagW-1:0] unpack_tag;
  logic [Lanes-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] sample;
  logic unpack_busy;

  skf_dec_unpack #(
      .TagW(TagW)
  ) u_unpack (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (align_valid_q),
      .code_i  (align_code_q),
      .raw_i   (align_raw_q),
      .tag_i   (align_tag_q),
      .record_i(align_record_q),
      .second_i(align_second_q),
      .valid_o (unpack_valid),
      .code_o  (unpack_code),
      .raw_o   (unpack_raw),
      .tag_o   (unpack_tag),
      .sample_o(sample),
      .busy_o  (unpack_busy)
  );

  // INVERSE PREDICTION
  logic predict_valid;
  skf_code_e predict_code;
  logic [Lanes-1:0] predict_raw;
  tag_t predict_tag;
  logic [Lanes-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] value;
  logic predict_busy;

  skf_dec_predict #(
      .TagW(TagW)
  ) u_predict (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (unpack_valid),
      .code_i  (unpack_code),
      .raw_i   (unpack_raw),
      .tag_i   (unpack_tag),
      .sample_i(sample),
      .valid_o (predict_valid),
      .code_o  (predict_code),
      .raw_o   (predict_raw),
      .tag_o   (predict_tag),
      .value_o (value),
      .busy_o  (predict_busy)
  );

  // INVERSE TRANSFORM, PACK AND OUTPUT
  logic pack_busy;

  skf_dec_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (predict_valid),
      .code_i       (predict_code),
      .raw_i        (predict_raw),
      .to_ab_i      (predict_tag.to_ab),
      .destination_i(predict_tag.destination),
      .beat_i       (predict_tag.beat),
      .last_i       (predict_tag.last),
      .error_i      (predict_tag.error),
      .value_i      (value),
      .write_o      (write_o),
      .write_valid_o(write_valid_o),
      .busy_o       (pack_busy)
  );

  assign idle_o = !prefix_valid_q && !entry_valid_q && !queue_valid && !current_valid_q &&
      !align_valid_q && !unpack_busy && !predict_busy && !pack_busy && body_empty && gather_idle;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_job_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_q |-> queue_in_ready);
  a_job_queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= JobCountW'(JobDepth));
  a_jobs_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_pending_q <= JobCountW'(JobDepth));
  a_job_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> !$isunknown(
      {job_i.sb_fmt, job_i.solid, job_i.err, job_i.body_beats, job_i.fetch_beats, job_i.run_start}
  ));
  a_job_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_accept && (job_fetch_beats != '0) && (job_mask == '1) |->
                   job_i.run_start[0] && (job_fetch_beats >= job_i.body_beats));
  a_job_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_accept |-> job_mask != '0);
  // A run ends where the next one opens, so runs over a mask with a hole would leave out the
  // beats that the hole skips.
  a_job_runs_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_accept && ((job_run_start & (job_run_start - 1'b1)) != '0) |->
                   job_mask == mask_span);
  a_job_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_accept && (sb_code(
      job_i.sb_fmt
  ) == CODE_R8) |-> (job_mask & 16'h5555) == ((job_mask >> 1) & 16'h5555));
  a_issue_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && !no_body |-> $signed(
      tail - base_q
  ) >= $signed(
      CountW'(group_need)
  ));
  a_head_behind_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      tail - head_q
  ) <= $signed(
      CountW'(WindowBeats)
  ));
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !write_valid_o && !body_pop_o);
`endif

endmodule
