// Unit testbench of the decoder against reference-model vectors in every coding format and layout.
module tb_dec;

  import skf_pkg::*;

  localparam int unsigned Formats = 8;
  localparam int unsigned MaxRecords = 1280;
  localparam int unsigned MaxBeats = 65536;
  localparam int unsigned MaxJobs = 1024;
  localparam int unsigned FifoBeats = cfg_field(SKF_CFG_DEFAULT, CfgBodyFifoBeats);
  localparam int unsigned Watchdog = 20000;

  typedef enum int unsigned {
    KindData,
    KindJobError,
    KindBodyError
  } kind_e;

  // DUT
  logic clk;
  logic rst_n;
  skf_dec_job_t job;
  logic job_valid;
  logic job_ready;
  skf_body_beat_t body;
  logic body_valid;
  logic body_pop;
  skf_dec_write_t write;
  logic write_valid;
  logic idle;

  skf_dec #(
      .Cfg(SKF_CFG_DEFAULT)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .body_i       (body),
      .body_valid_i (body_valid),
      .body_pop_o   (body_pop),
      .write_o      (write),
      .write_valid_o(write_valid),
      .idle_o       (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // RANDOM NUMBERS
  logic [31:0] random_state;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic string format_name(logic [2:0] code);
    case (code)
      3'd0: return "R8";
      3'd1: return "RG8";
      3'd2: return "RGB565";
      3'd3: return "RGBA8";
      3'd4: return "RGB10A2";
      3'd5: return "RGBA16F";
      3'd6: return "Y10";
      default: return "UV10";
    endcase
  endfunction

  // SB format of a coding format. R8 and RG8 are also the Y and UV planes of YUV420_8.
  function automatic skf_sb_fmt_t sb_format(logic [2:0] code, logic video);
    skf_sb_fmt_t sb_fmt;
    sb_fmt.plane  = 1'b0;
    sb_fmt.format = skf_fmt_e'(code);
    unique case (skf_code_e'(code))
      CODE_Y10: sb_fmt.format = FMT_YUV420_10;
      CODE_UV10: begin
        sb_fmt.plane  = 1'b1;
        sb_fmt.format = FMT_YUV420_10;
      end
      CODE_R8, CODE_RG8: begin
        sb_fmt.plane = video && (code == 3'(CODE_RG8));
        if (video) sb_fmt.format = FMT_YUV420_8;
      end
      default:  ;
    endcase
    return sb_fmt;
  endfunction

  // VECTORS
  int unsigned record_count;
  int unsigned client_used;
  int unsigned body_used;
  logic [2:0] record_format[MaxRecords];
  logic record_solid[MaxRecords];
  logic [NUM_TILES*LEN_W-1:0] record_length[MaxRecords];
  logic [COLOUR_W-1:0] record_colour[MaxRecords];
  logic [NUM_TILES-1:0] record_raw[MaxRecords];
  logic [NUM_TILES-1:0] record_run_start[MaxRecords];
  logic [NUM_TILES-1:0] record_mask[MaxRecords];
  logic record_masked[MaxRecords];
  int unsigned record_body_beats[MaxRecords];  // packed beats
  int unsigned record_fetch_beats[MaxRecords];  // beats of the body stream
  int unsigned record_client[MaxRecords];
  int unsigned record_body[MaxRecords];
  logic [DATA_W-1:0] client_memory[MaxBeats];
  logic [DATA_W-1:0] body_memory[MaxBeats];
  int unsigned body_index[MaxBeats];  // packed beat of each fetched beat
  int unsigned body_reader[MaxBeats];  // masked records: first tile that a failure of the beat zeroes
  int unsigned format_first[Formats];
  int unsigned format_count[Formats];
  int unsigned layout_first[Formats];  // three-region records
  int unsigned layout_count[Formats];
  int unsigned masked_first[Formats];
  int unsigned masked_count[Formats];

  task automatic load_vectors(input string path, input int unsigned code);
    int file;
    int status;
    int unsigned file_format;
    int unsigned count;
    int unsigned mode;
    int unsigned length;
    int unsigned beats;
    logic [DATA_W-1:0] data;
    logic [COLOUR_W-1:0] colour;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL tb_dec cannot open %s", path);
    status = $fscanf(file, "fmt %h %h", file_format, count);
    if (status != 2 || file_format != code) $fatal(1, "FAIL tb_dec bad header in %s", path);
    format_first[code] = record_count;
    format_count[code] = count;
    for (int unsigned index = 0; index < count; index++) begin
      record_format[record_count] = 3'(code);
      record_client[record_count] = client_used;
      for (int unsigned beat = 0; beat < 32'(code_sb_beats(skf_code_e'(code))); beat++) begin
        status = $fscanf(file, "%h", data);
        if (status != 1) $fatal(1, "FAIL tb_dec short client data in %s", path);
        client_memory[client_used] = data;
        client_used++;
      end
      status = $fscanf(file, " hdr %h", mode);
      if (status != 1) $fatal(1, "FAIL tb_dec missing hdr line in %s", path);
      record_solid[record_count] = (mode == 0);
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        status = $fscanf(file, "%h", length);
        record_length[record_count][LEN_W*tile+:LEN_W] = LEN_W'(length);
      end
      status = $fscanf(file, "%h %h", colour, beats);
      if (status != 2) $fatal(1, "FAIL tb_dec bad hdr line in %s", path);
      record_colour[record_count] = colour;
      record_body_beats[record_count] = beats;
      record_fetch_beats[record_count] = beats;
      record_run_start[record_count] = 16'h0001;
      record_mask[record_count] = '1;
      record_masked[record_count] = 1'b0;
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        record_raw[record_count][tile] = (mode != 0) &&
            ({1'b0, record_length[record_count][LEN_W*tile+:LEN_W]} ==
             code_tile_bytes(skf_code_e'(code)));
      end
      record_body[record_count] = body_used;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        status = $fscanf(file, "%h", data);
        if (status != 1) $fatal(1, "FAIL tb_dec short body in %s", path);
        body_memory[body_used] = data;
        body_index[body_used]  = beat;
        body_used++;
      end
      record_count++;
    end
    $fclose(file);
  endtask

  // Three-region records: reservations, raw and delta masks, and the fetched beats of every run
  // with their packed beat index.
  task automatic load_layouts(input string path, input int unsigned code);
    int file;
    int status;
    int unsigned file_format;
    int unsigned count;
    int unsigned length;
    int unsigned beats;
    int unsigned fetched;
    int unsigned index;
    logic [NUM_TILES-1:0] raw;
    logic [NUM_TILES-1:0] delta;
    logic [DATA_W-1:0] data;
    string word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL tb_dec cannot open %s", path);
    status = $fscanf(file, "fmt %h %h", file_format, count);
    if (status != 2 || file_format != code) $fatal(1, "FAIL tb_dec bad header in %s", path);
    layout_first[code] = record_count;
    layout_count[code] = count;
    for (int unsigned record = 0; record < count; record++) begin
      record_format[record_count] = 3'(code);
      record_client[record_count] = client_used;
      for (int unsigned beat = 0; beat < 32'(code_sb_beats(skf_code_e'(code))); beat++) begin
        status = $fscanf(file, "%h", data);
        if (status != 1) $fatal(1, "FAIL tb_dec short client data in %s", path);
        client_memory[client_used] = data;
        client_used++;
      end
      status = $fscanf(file, " %s", word);
      if (status != 1 || word != "lay") $fatal(1, "FAIL tb_dec missing lay line in %s", path);
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        status = $fscanf(file, "%h", length);
        if (status != 1) $fatal(1, "FAIL tb_dec bad lay line in %s", path);
        record_length[record_count][LEN_W*tile+:LEN_W] = LEN_W'(length);
      end
      status = $fscanf(file, "%h %h %h %h", raw, delta, beats, fetched);
      if (status != 4) $fatal(1, "FAIL tb_dec bad lay line in %s", path);
      record_solid[record_count] = 1'b0;
      record_colour[record_count] = '0;
      record_raw[record_count] = raw;
      record_run_start[record_count] = {delta[NUM_TILES-1:1] ^ delta[NUM_TILES-2:0], 1'b1};
      record_mask[record_count] = '1;
      record_masked[record_count] = 1'b0;
      record_body_beats[record_count] = beats;
      record_fetch_beats[record_count] = fetched;
      record_body[record_count] = body_used;
      for (int unsigned beat = 0; beat < fetched; beat++) begin
        status = $fscanf(file, "%h %h", index, data);
        if (status != 2) $fatal(1, "FAIL tb_dec short body in %s", path);
        body_memory[body_used] = data;
        body_index[body_used]  = index;
        body_used++;
      end
      record_count++;
    end
    $fclose(file);
  endtask

  // Masked records: the tiles of a texture piece, with the runs that the header cache fetches for
  // them and the expected bytes of the masked tiles.
  task automatic load_masked(input string path, input int unsigned code);
    int file;
    int status;
    int unsigned file_format;
    int unsigned count;
    int unsigned mode;
    int unsigned length;
    int unsigned beats;
    int unsigned fetched;
    int unsigned index;
    int unsigned reader;
    logic [NUM_TILES-1:0] raw;
    logic [NUM_TILES-1:0] mask;
    logic [NUM_TILES-1:0] runs;
    logic [COLOUR_W-1:0] colour;
    logic [DATA_W-1:0] data;
    string word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL tb_dec cannot open %s", path);
    status = $fscanf(file, "fmt %h %h", file_format, count);
    if (status != 2 || file_format != code) $fatal(1, "FAIL tb_dec bad header in %s", path);
    masked_first[code] = record_count;
    masked_count[code] = count;
    for (int unsigned record = 0; record < count; record++) begin
      record_format[record_count] = 3'(code);
      record_client[record_count] = client_used;
      for (int unsigned beat = 0; beat < 32'(code_sb_beats(skf_code_e'(code))); beat++) begin
        status = $fscanf(file, "%h", data);
        if (status != 1) $fatal(1, "FAIL tb_dec short client data in %s", path);
        client_memory[client_used] = data;
        client_used++;
      end
      status = $fscanf(file, " %s %h", word, mode);
      if (status != 2 || word != "msk") $fatal(1, "FAIL tb_dec missing msk line in %s", path);
      for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
        status = $fscanf(file, "%h", length);
        if (status != 1) $fatal(1, "FAIL tb_dec bad msk line in %s", path);
        record_length[record_count][LEN_W*tile+:LEN_W] = LEN_W'(length);
      end
      status = $fscanf(file, "%h %h %h %h %h %h", raw, colour, mask, runs, beats, fetched);
      if (status != 6) $fatal(1, "FAIL tb_dec bad msk line in %s", path);
      record_solid[record_count] = (mode == 0);
      record_colour[record_count] = colour;
      record_raw[record_count] = raw;
      record_mask[record_count] = mask;
      record_masked[record_count] = 1'b1;
      record_run_start[record_count] = runs;
      record_body_beats[record_count] = beats;
      record_fetch_beats[record_count] = fetched;
      record_body[record_count] = body_used;
      for (int unsigned beat = 0; beat < fetched; beat++) begin
        status = $fscanf(file, "%h %h %h", index, reader, data);
        if (status != 3) $fatal(1, "FAIL tb_dec short body in %s", path);
        body_memory[body_used] = data;
        body_index[body_used]  = index;
        body_reader[body_used] = reader;
        body_used++;
      end
      record_count++;
    end
    $fclose(file);
  endtask

  // JOB LIST OF A PHASE
  int unsigned job_total;
  int unsigned job_record[MaxJobs];
  kind_e job_kind[MaxJobs];
  int unsigned job_error_beat[MaxJobs];
  logic [DEST_IDX_W-1:0] job_destination[MaxJobs];
  logic job_to_ab[MaxJobs];
  logic [NUM_TILES-1:0] job_mask[MaxJobs];
  skf_sb_fmt_t job_sb_fmt[MaxJobs];
  int job_first_write[MaxJobs];
  int job_body_first[MaxJobs];
  int job_body_last[MaxJobs];
  int body_cycle[SB_BEATS_MAX];  // when each body beat of the first job was taken

  function automatic logic has_body(int unsigned index);
    return !record_solid[job_record[index]] && (job_kind[index] != KindJobError) &&
        (record_fetch_beats[job_record[index]] != 0);
  endfunction

  // first tile that output beat `beat` of the record holds
  function automatic int unsigned first_beat_tile(int unsigned record, int unsigned beat);
    int unsigned tile_bytes;
    tile_bytes = 32'(code_tile_bytes(skf_code_e'(record_format[record])));
    return (tile_bytes < 32) ? 2 * beat : beat * 32 / tile_bytes;
  endfunction

  // next output beat of the job at or after `beat` whose tile is masked, or the SB's beats
  function automatic int unsigned masked_beat(int unsigned job_index, int unsigned beat);
    int unsigned record;
    int unsigned beats;
    int unsigned next;
    record = job_record[job_index];
    beats  = 32'(code_sb_beats(skf_code_e'(record_format[record])));
    next   = beat;
    while (next < beats && !job_mask[job_index][first_beat_tile(record, next)]) next++;
    return next;
  endfunction

  task automatic add_job(input int unsigned record, input int unsigned error_percent);
    int unsigned roll;
    job_record[job_total] = record;
    job_mask[job_total] = record_mask[record];
    job_kind[job_total] = KindData;
    job_error_beat[job_total] = 0;
    job_destination[job_total] = DEST_IDX_W'(next_random());
    job_to_ab[job_total] = next_random() % 4 == 0;
    job_sb_fmt[job_total] = sb_format(record_format[record], next_random() % 2 == 0);
    roll = next_random() % 100;
    if (roll < error_percent) begin
      job_kind[job_total] = KindJobError;
    end else if (roll < 2 * error_percent && !record_solid[record] &&
                 record_fetch_beats[record] != 0) begin
      job_kind[job_total] = KindBodyError;
      job_error_beat[job_total] = next_random() % record_fetch_beats[record];
    end
    job_first_write[job_total] = -1;
    job_total++;
  endtask

  // job whose body gets SLVERR on one fetched beat
  task automatic add_error_job(input int unsigned record, input int unsigned error_beat);
    add_job(record, 0);
    job_kind[job_total-1] = KindBodyError;
    job_error_beat[job_total-1] = error_beat;
  endtask

  // DRIVERS
  logic running;
  logic body_hold;
  int unsigned job_gap;  // percent of cycles without a new job
  int unsigned body_gap;  // percent of cycles without a body beat
  int unsigned jobs_presented;
  int unsigned body_job;
  int unsigned body_beat;
  int unsigned body_sent;
  int unsigned body_popped;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (running) begin
      if (job_valid && job_ready) job_valid <= 1'b0;
      if ((!job_valid || job_ready) && jobs_presented < job_total &&
          next_random() % 100 >= job_gap) begin
        job.to_ab <= job_to_ab[jobs_presented];
        job.dest <= job_destination[jobs_presented];
        job.sb_fmt <= job_sb_fmt[jobs_presented];
        job.solid <= record_solid[job_record[jobs_presented]];
        job.err <= job_kind[jobs_presented] == KindJobError;
        job.len <= record_length[job_record[jobs_presented]];
        job.raw <= record_raw[job_record[jobs_presented]];
        job.run_start <= record_run_start[job_record[jobs_presented]];
        job.tile_mask <= job_mask[jobs_presented];
        job.colour <= record_colour[job_record[jobs_presented]];
        job.body_beats <= BEATS_W'(record_body_beats[job_record[jobs_presented]]);
        job.fetch_beats <= BEATS_W'(record_fetch_beats[job_record[jobs_presented]]);
        job_valid <= 1'b1;
        jobs_presented++;
      end
    end
  end

  always @(posedge clk) begin
    body_valid <= 1'b0;
    if (body_pop) body_popped++;
    if (running && !body_hold) begin
      while (body_job < jobs_presented && !has_body(body_job)) body_job++;
      if (body_job < jobs_presented && body_sent - body_popped < FifoBeats &&
          next_random() % 100 >= body_gap) begin
        body_valid <= 1'b1;
        body.data <= body_memory[record_body[job_record[body_job]]+body_beat];
        body.err <= (job_kind[body_job] == KindBodyError) &&
            (body_beat == job_error_beat[body_job]);
        body.last <= body_beat + 1 == record_fetch_beats[job_record[body_job]];
        // the DUT takes the beat at the next edge
        if (body_beat == 0) job_body_first[body_job] = cycle + 1;
        job_body_last[body_job] = cycle + 1;
        if (body_job == 0) body_cycle[body_beat] = cycle + 1;
        body_sent++;
        body_beat++;
        if (body_beat == record_fetch_beats[job_record[body_job]]) begin
          body_beat = 0;
          body_job++;
        end
      end
    end
  end

  // MONITOR
  int unsigned failures;
  int unsigned monitor_job;
  int unsigned monitor_beat;
  logic monitor_started;  // monitor_beat points at a masked beat of the current job
  int unsigned monitor_fault_tile;  // first tile that reads the failed beat of the job
  int unsigned beats_seen;
  int first_write_cycle;
  int last_write_cycle;

  // First tile whose reservation holds a byte that fetched beat `fetched` of the record supplies.
  // Runs are the groups of tiles from one run start to the next. Run k covers bytes [O_k, E_k),
  // fetches beats floor(O_k/32) to ceil(E_k/32)-1 and supplies only its own bytes of each.
  function automatic int unsigned first_reader(int unsigned record, int unsigned fetched);
    int unsigned offset [NUM_TILES+1];
    int unsigned index;
    int unsigned reader;
    offset[0] = 0;
    for (int unsigned tile = 0; tile < NUM_TILES; tile++) begin
      offset[tile+1] = offset[tile] + 32'(record_length[record][LEN_W*tile+:LEN_W]);
    end
    index  = 0;
    reader = NUM_TILES;
    for (int unsigned first = 0; first < NUM_TILES; first++) begin
      int unsigned last;
      last = first;
      while (last + 1 < NUM_TILES && !record_run_start[record][last+1]) last++;
      for (
          int unsigned beat = offset[first] / 32;
          record_run_start[record][first] && beat < (offset[last+1] + 31) / 32;
          beat++
      ) begin
        if (index == fetched) begin
          int unsigned low;
          low = (offset[first] > 32 * beat) ? offset[first] : 32 * beat;
          if (body_index[record_body[record]+fetched] != beat)
            fail($sformatf(
                 "record %0d fetched beat %0d holds packed beat %0d, the runs give %0d",
                 record,
                 fetched,
                 body_index[record_body[record]+fetched],
                 beat
                 ));
          for (int unsigned tile = first; tile <= last; tile++) begin
            if (reader == NUM_TILES && offset[tile+1] > low) reader = tile;
          end
        end
        index++;
      end
    end
    if (reader == NUM_TILES) fail($sformatf("record %0d has no fetched beat %0d", record, fetched));
    return reader;
  endfunction

  // last tile that output beat `beat` of the record holds
  function automatic int unsigned beat_tile(int unsigned record, int unsigned beat);
    int unsigned tile_bytes;
    tile_bytes = 32'(code_tile_bytes(skf_code_e'(record_format[record])));
    return (tile_bytes < 32) ? 2 * beat + 1 : beat * 32 / tile_bytes;
  endfunction

  // last body beat that the first output beat of the record reads
  function automatic int unsigned tile_beat(int unsigned record);
    int unsigned bytes;
    bytes = 32'(record_length[record][LEN_W-1:0]);
    if (record_format[record] == 3'(CODE_R8)) bytes += 32'(record_length[record][2*LEN_W-1:LEN_W]);
    return (bytes + 31) / 32 - 1;
  endfunction

  function automatic void fail(input string message);
    failures++;
    if (failures <= 10) $display("ERROR tb_dec %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (rst_n && write_valid) begin
      int unsigned record;
      int unsigned beats;
      logic [DATA_W-1:0] expected;
      logic expected_error;
      if (monitor_job >= job_total) begin
        fail("write beyond the job list");
      end else begin
        record = job_record[monitor_job];
        beats  = 32'(code_sb_beats(skf_code_e'(record_format[record])));
        if (!monitor_started) begin
          monitor_beat = masked_beat(monitor_job, 0);
          monitor_started = 1'b1;
        end
        expected = client_memory[record_client[record]+monitor_beat];
        expected_error = 1'b0;
        if (job_kind[monitor_job] == KindJobError) begin
          expected_error = 1'b1;
        end else if (job_kind[monitor_job] == KindBodyError) begin
          // zero from the first tile that reads the failed beat, or its R8 tile pair
          if (record_masked[record])
            monitor_fault_tile = body_reader[record_body[record]+job_error_beat[monitor_job]];
          else if (monitor_beat == 0)
            monitor_fault_tile = first_reader(record, job_error_beat[monitor_job]);
          expected_error = beat_tile(record, monitor_beat) >= monitor_fault_tile;
        end
        if (expected_error) expected = '0;
        if (write.beat != BEAT_W'(monitor_beat))
          fail($sformatf(
               "job %0d beat %0d written as beat %0d", monitor_job, monitor_beat, write.beat));
        if (write.last != (masked_beat(monitor_job, monitor_beat + 1) == beats))
          fail($sformatf("job %0d beat %0d last %0b", monitor_job, monitor_beat, write.last));
        if (write.dest != job_destination[monitor_job] || write.to_ab != job_to_ab[monitor_job])
          fail($sformatf("job %0d beat %0d destination", monitor_job, monitor_beat));
        if (write.err != expected_error)
          fail($sformatf(
               "job %0d (%s, kind %0d) beat %0d err %0b",
               monitor_job,
               format_name(
                   record_format[record]
               ),
               job_kind[monitor_job],
               monitor_beat,
               write.err
               ));
        if (write.data !== expected)
          fail($sformatf(
               "job %0d (%s record %0d) beat %0d data\n  got  %h\n  want %h",
               monitor_job,
               format_name(
                   record_format[record]
               ),
               record - format_first[record_format[record]],
               monitor_beat,
               write.data,
               expected
               ));
        if (job_first_write[monitor_job] < 0) job_first_write[monitor_job] = cycle;
        if (beats_seen == 0) first_write_cycle = cycle;
        last_write_cycle = cycle;
        beats_seen++;
        monitor_beat = masked_beat(monitor_job, monitor_beat + 1);
        if (monitor_beat == beats) begin
          monitor_beat = 0;
          monitor_started = 1'b0;
          monitor_job++;
        end
      end
    end
  end

  // STIMULUS COVERAGE
  // The Y10 and UV10 vectors must hold every residual width, raw tiles and solid SBs. Width codes
  // are read from the model's records.
  function automatic logic [7:0] body_byte(int unsigned record, int unsigned offset);
    return body_memory[record_body[record]+offset/32][8*(offset%32)+:8];
  endfunction

  task automatic check_yuv_coverage();
    for (int unsigned code = 32'(CODE_Y10); code <= 32'(CODE_UV10); code++) begin
      logic [15:0] widths;
      int unsigned raw_tiles;
      int unsigned solid_sbs;
      int unsigned tile_bytes;
      int unsigned channels;
      widths = '0;
      raw_tiles = 0;
      solid_sbs = 0;
      tile_bytes = 32'(code_tile_bytes(skf_code_e'(code)));
      channels = (code == 32'(CODE_Y10)) ? 1 : 2;
      for (
          int unsigned record = format_first[code];
          record < format_first[code] + format_count[code];
          record++
      ) begin
        int unsigned offset;
        offset = 0;
        if (record_solid[record]) solid_sbs++;
        for (int unsigned tile = 0; tile < NUM_TILES && !record_solid[record]; tile++) begin
          int unsigned length;
          logic [7:0] first;
          length = 32'(record_length[record][LEN_W*tile+:LEN_W]);
          first  = body_byte(record, offset);
          if (length == tile_bytes) begin
            raw_tiles++;
          end else begin
            for (int unsigned channel = 0; channel < channels; channel++) begin
              widths[first[4*channel+:4]] = 1'b1;
            end
          end
          offset += length;
        end
      end
      if (widths[10:0] != '1)
        fail($sformatf("%s vectors miss residual widths: %b", format_name(3'(code)), widths));
      if (widths[15:11] != '0)
        fail($sformatf("%s vectors hold width codes above 10", format_name(3'(code))));
      if (raw_tiles == 0) fail($sformatf("%s vectors hold no raw tile", format_name(3'(code))));
      if (solid_sbs == 0) fail($sformatf("%s vectors hold no solid SB", format_name(3'(code))));
    end
  endtask

  // PHASES
  task automatic start_phase();
    job_total = 0;
    jobs_presented = 0;
    body_job = 0;
    body_beat = 0;
    monitor_job = 0;
    monitor_beat = 0;
    monitor_started = 1'b0;
    beats_seen = 0;
  endtask

  task automatic run_phase(input string name);
    int unsigned last_progress;
    int unsigned last_count;
    running = 1'b1;
    last_progress = 0;
    last_count = 0;
    while (!(monitor_job == job_total && idle && jobs_presented == job_total)) begin
      @(posedge clk);
      if (beats_seen != last_count) begin
        last_count = beats_seen;
        last_progress = 0;
      end else begin
        last_progress++;
      end
      if (last_progress > Watchdog) begin
        $display("ERROR tb_dec %s hangs: job %0d of %0d, beat %0d, %0d beats sent, %0d popped",
                 name, monitor_job, job_total, monitor_beat, body_sent, body_popped);
        $fatal(1, "FAIL tb_dec %s hangs", name);
      end
    end
    running = 1'b0;
    if (body_sent != body_popped)
      fail($sformatf("%s: %0d beats left in the body FIFO", name, body_sent - body_popped));
  endtask

  int unsigned throughput_beats[Formats];
  int unsigned throughput_cycles[Formats];
  int latency_first[Formats];
  int latency_tile[Formats];
  int latency_last[Formats];

  initial begin
    string path;
    random_state = 32'h1234_5678;
    running = 1'b0;
    body_hold = 1'b0;
    body_sent = 0;
    body_popped = 0;
    failures = 0;
    cycle = 0;
    job = '0;
    body = '0;
    record_count = 0;
    client_used = 0;
    body_used = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL tb_dec no +vectors=DIR given");
    for (int unsigned code = 0; code < Formats; code++) begin
      load_vectors($sformatf("%s/dec_%0d.txt", path, code), code);
    end
    for (int unsigned code = 0; code < Formats; code++) begin
      load_layouts($sformatf("%s/dec_%0d_regions.txt", path, code), code);
    end
    for (int unsigned code = 0; code < Formats; code++) begin
      load_masked($sformatf("%s/dec_%0d_masked.txt", path, code), code);
    end
    check_yuv_coverage();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // back to back, one format at a time: throughput
    for (int unsigned code = 0; code < Formats; code++) begin
      start_phase();
      job_gap  = 0;
      body_gap = 0;
      for (int unsigned index = 0; index < format_count[code]; index++) begin
        add_job(format_first[code] + index, 0);
      end
      run_phase($sformatf("back-to-back %s", format_name(3'(code))));
      throughput_beats[code]  = beats_seen;
      throughput_cycles[code] = 32'(last_write_cycle - first_write_cycle + 1);
    end

    // gaps, job errors and body errors
    for (int unsigned code = 0; code < Formats; code++) begin
      start_phase();
      job_gap  = 30;
      body_gap = 40;
      for (int unsigned index = 0; index < 2 * format_count[code]; index++) begin
        add_job(format_first[code] + next_random() % format_count[code], 10);
      end
      run_phase($sformatf("gaps %s", format_name(3'(code))));
    end

    // three-region layouts, back to back and then with gaps, job errors and body errors
    for (int unsigned code = 0; code < Formats; code++) begin
      int unsigned fetched;
      start_phase();
      job_gap  = 0;
      body_gap = 0;
      fetched  = 0;
      for (int unsigned index = 0; index < layout_count[code]; index++) begin
        add_job(layout_first[code] + index, 0);
        fetched += record_fetch_beats[layout_first[code]+index];
      end
      run_phase($sformatf("regions %s", format_name(3'(code))));
      $display("regions    %-8s %0d beats from %0d fetched beats in %0d cycles", format_name(
               3'(code)), beats_seen, fetched, last_write_cycle - first_write_cycle + 1);
    end
    for (int unsigned code = 0; code < Formats; code++) begin
      start_phase();
      job_gap  = 30;
      body_gap = 40;
      for (int unsigned index = 0; index < 2 * layout_count[code]; index++) begin
        add_job(layout_first[code] + next_random() % layout_count[code], 10);
      end
      run_phase($sformatf("regions gaps %s", format_name(3'(code))));
    end

    // three-region layouts, SLVERR on every later copy of a shared packed beat in turn, back to
    // back and then with gaps
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned code = 0; code < Formats; code++) begin
        start_phase();
        job_gap  = (round == 0) ? 0 : 30;
        body_gap = (round == 0) ? 0 : 40;
        for (int unsigned index = 0; index < layout_count[code]; index++) begin
          int unsigned record;
          record = layout_first[code] + index;
          for (int unsigned beat = 1; beat < record_fetch_beats[record]; beat++) begin
            if (body_index[record_body[record]+beat] == body_index[record_body[record]+beat-1]) begin
              if (job_total == MaxJobs) $fatal(1, "FAIL tb_dec shared beats exceed the job list");
              add_error_job(record, beat);
            end
          end
        end
        if (job_total == 0)
          fail($sformatf("%s vectors hold no shared beat", format_name(3'(code))));
        run_phase($sformatf("shared beat errors %0d %s", round, format_name(3'(code))));
        if (round == 0)
          $display("shared beat errors %-8s %0d jobs", format_name(3'(code)), job_total);
      end
    end

    // masked jobs in both layouts, back to back and then with gaps, job errors and body errors
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned code = 0; code < Formats; code++) begin
        int unsigned fetched;
        start_phase();
        job_gap  = (round == 0) ? 0 : 30;
        body_gap = (round == 0) ? 0 : 40;
        fetched  = 0;
        for (int unsigned index = 0; index < masked_count[code]; index++) begin
          add_job(masked_first[code] + index, (round == 0) ? 0 : 10);
          fetched += record_fetch_beats[masked_first[code]+index];
        end
        run_phase($sformatf("masked %0d %s", round, format_name(3'(code))));
        if (round == 0)
          $display(
              "masked     %-8s %0d beats from %0d fetched beats in %0d cycles",
              format_name(
                  3'(code)
              ),
              beats_seen,
              fetched,
              last_write_cycle - first_write_cycle + 1
          );
      end
    end

    // one tile group a job, back to back: the next job's first group follows the last one of the
    // job before at the tile rate, so the output writes a beat every cycle
    for (int unsigned code = 0; code < Formats; code++) begin
      int unsigned record;
      int unsigned groups;
      record = masked_first[code];
      while (!record_solid[record]) record++;
      groups = (code == 32'(CODE_R8)) ? NUM_TILES / 2 : NUM_TILES;
      start_phase();
      job_gap  = 0;
      body_gap = 0;
      for (int unsigned index = 0; index < 64; index++) begin
        int unsigned group;
        group = next_random() % groups;
        add_job(record, 0);
        job_mask[job_total-1] = (code == 32'(CODE_R8)) ? NUM_TILES'(3) << (2 * group) :
            NUM_TILES'(1) << group;
      end
      run_phase($sformatf("one group %s", format_name(3'(code))));
      $display("one group  %-8s %0d beats in %0d cycles", format_name(3'(code)), beats_seen,
               last_write_cycle - first_write_cycle + 1);
      if (last_write_cycle - first_write_cycle + 1 != 32'(beats_seen))
        fail($sformatf("%s one-group jobs leave gaps in the output", format_name(3'(code))));
    end

    // formats and layouts mixed, back to back and with gaps
    for (int unsigned round = 0; round < 2; round++) begin
      start_phase();
      job_gap  = (round == 0) ? 0 : 20;
      body_gap = (round == 0) ? 0 : 20;
      for (int unsigned index = 0; index < 200; index++) begin
        add_job(next_random() % record_count, (round == 0) ? 0 : 8);
      end
      run_phase($sformatf("mixed %0d", round));
    end

    // lone job, body sent back to back once the job waits: latency
    for (int unsigned code = 0; code < Formats; code++) begin
      int unsigned record;
      record = format_first[code];
      while (record_solid[record] || record_body_beats[record] == 0) record++;
      start_phase();
      job_gap  = 0;
      body_gap = 0;
      add_job(record, 0);
      body_hold = 1'b1;
      running   = 1'b1;
      repeat (20) @(posedge clk);
      body_hold = 1'b0;
      run_phase($sformatf("latency %s", format_name(3'(code))));
      latency_first[code] = job_first_write[0] - job_body_first[0];
      latency_tile[code]  = job_first_write[0] - body_cycle[tile_beat(record)];
      latency_last[code]  = job_first_write[0] - job_body_last[0];
      $display("latency %-8s %2d body beats: first write %0d cycles after the first body beat,",
               format_name(3'(code)), record_body_beats[record], latency_first[code],
               " %0d after the last beat of tile 0, %0d after the last body beat",
               latency_tile[code], latency_last[code]);
      if (latency_tile[code] > 10)
        fail($sformatf("%s latency above 10 cycles", format_name(3'(code))));
    end

    for (int unsigned code = 0; code < Formats; code++) begin
      $display("throughput %-8s %0d beats in %0d cycles: %.2f bytes per cycle", format_name(
               3'(code)), throughput_beats[code], throughput_cycles[code],
               32.0 * throughput_beats[code] / throughput_cycles[code]);
      if (32 * throughput_beats[code] < 31 * throughput_cycles[code])
        fail($sformatf("%s throughput below 31 bytes per cycle", format_name(3'(code))));
    end

    if (failures != 0) $fatal(1, "FAIL tb_dec %0d errors", failures);
    $display("PASS tb_dec");
    $finish;
  end

endmodule
