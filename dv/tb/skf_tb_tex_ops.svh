  // TEXTURE PORT OPERATIONS
  // Texture reads of a case are loaded from their files and issued by a process of their own on the texture
  // client, so they overlap the operations that follow, until tex_sync. A second process retires them in issue
  // order and compares every beat with the file.
  localparam int TexRecords = 8192;
  localparam int TexBeats = 65536;
  localparam int TexInFlight = 200;  // below the client's 256 read tags and buffer areas
  localparam int TexWrites = 64;

  logic [SLV_ID_W-1:0] tx_id[0:TexRecords-1];
  logic [ADDR_W-1:0] tx_addr[0:TexRecords-1];
  logic [7:0] tx_len[0:TexRecords-1];
  logic [2:0] tx_size[0:TexRecords-1];
  logic [1:0] tx_burst[0:TexRecords-1];
  int tx_first[0:TexRecords-1];  // first beat in the expected rows
  int tx_tag[0:TexRecords-1];
  int tx_epoch[0:TexRecords-1];  // resets seen when the read was issued
  logic [3:0] tx_code[0:TexBeats-1];
  logic [DATA_W-1:0] tx_old[0:TexBeats-1];
  logic [DATA_W-1:0] tx_new[0:TexBeats-1];
  int tx_loaded = 0;
  int tx_issued = 0;
  int tx_retired = 0;
  int tx_beat_next = 0;
  int tx_mismatches = 0;
  int tx_lost = 0;
  int tx_checked_beats = 0;
  int tx_resets = 0;
  int tx_drop_to = 0;  // reads loaded before a reset and not yet issued are dropped
  bit tx_serial = 1'b0;  // one read open at a time
  bit tx_skip[0:TexRecords-1];  // issued across a reset, so its expected rows no longer hold

  int tw_tag[0:TexWrites-1];
  int tw_count = 0;

  // master AR and R counts by ID
  longint unsigned tx_ar_count[0:63];
  longint unsigned tx_r_count[0:63];
  longint unsigned tx_last_body = 0;  // cycle of the last texture body beat
  longint unsigned tx_ar_waits = 0;  // cycles a texture AR waited for ARREADY
  int tx_run = 0;
  int tx_run_max = 0;
  int tx_hdr_waits = 0;  // tex_hdr_wait operations measured
  longint unsigned tx_hdr_wait_max = 0;

  // measurement of one batch of reads
  string tx_measure_name = "";
  int tx_measure_from = -1;
  int tx_measure_to = -1;
  longint unsigned tx_measure_start = 0;
  longint unsigned tx_measure_beats = 0;
  longint unsigned tx_measure_headers = 0;
  longint unsigned tx_measure_body = 0;
  longint unsigned tx_measure_waits = 0;
  longint unsigned tx_clock_from = 0;
  longint unsigned tx_clock_tex_reads = 0;

  function automatic bit tex_op(input string op);
    return op == "tex_reads" || op == "tex_write" || op == "tex_sync" || op == "tex_backpressure" ||
        op == "tex_count_reset" || op == "tex_count_ar" || op == "tex_count_r" || op == "tex_measure" ||
        op == "tex_latency" || op == "tex_clock_start" || op == "tex_clock_stop" || op == "tex_hdr_wait" ||
        op == "tex_first_access" || op == "tex_grant_runs" || op == "tex_error_range" || op == "tex_header_check" ||
        op == "mst_count";
  endfunction

  function automatic bit tex_ar_texture(input logic [MST_ID_W-1:0] id);
    return (id >= 6'h08 && id <= 6'h0F) || id == 6'h11 || id == 6'h31;
  endfunction

  function automatic bit tex_ar_display(input logic [MST_ID_W-1:0] id);
    return id <= 6'h07 || id == 6'h10;
  endfunction

  // MASTER MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_run = 0;
    end else begin
      if (mst_req.ar_valid && mst_rsp.ar_ready) begin
        tx_ar_count[int'(mst_req.ar.id)]++;
        if (tex_ar_texture(mst_req.ar.id)) begin
          tx_run = 0;
        end else if (tex_ar_display(mst_req.ar.id) && tx_issued != tx_retired) begin
          tx_run++;
          if (tx_run > tx_run_max) tx_run_max = tx_run;
        end
      end
      if (tex_req.ar_valid && !tex_rsp.ar_ready) tx_ar_waits++;
      if (mst_rsp.r_valid && mst_req.r_ready) begin
        tx_r_count[int'(mst_rsp.r.id)]++;
        if (mst_rsp.r.id == 6'h11) tx_last_body = cycle;
      end
    end
  end

  always @(negedge rst_n) begin
    tx_resets++;
    tx_drop_to = tx_loaded;
  end

  function automatic void tex_count_clear();
    for (int i = 0; i < 64; i++) begin
      tx_ar_count[i] = 0;
      tx_r_count[i]  = 0;
    end
    tx_run_max = 0;
  endfunction

  function automatic longint unsigned tex_master_beats();
    longint unsigned beats;
    beats = tx_r_count[6'h11] + tx_r_count[6'h31];
    for (int i = 8; i < 16; i++) beats += tx_r_count[i];
    return beats;
  endfunction

  function automatic longint unsigned tex_header_beats();
    longint unsigned beats;
    beats = 0;
    for (int i = 8; i < 16; i++) beats += tx_r_count[i];
    return beats;
  endfunction

  initial tex_count_clear();

  // LOADING
  task automatic tex_load(input string file);
    int fd;
    int count;
    int beats;
    int code;
    int index;
    string line;
    logic [63:0] v[0:4];
    logic [DATA_W-1:0] old_row;
    logic [DATA_W-1:0] new_row;
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) fail({"can't open ", file});
    while ($fgets(line, fd) != 0) begin
      if (tokens(line) == 0) continue;
      if (tokens(line) != 5 || $sscanf(line, "%h %h %h %h %h", v[0], v[1], v[2], v[3], v[4]) != 5 ||
          v[0] >> SLV_ID_W != 0 || v[2] > 255 || v[3] > BEAT_SHIFT || v[4] > 2) begin
        fail({"bad texture read in ", file, ": ", line});
      end
      while (tx_loaded - tx_retired >= TexRecords || tx_beat_next - tx_first[tx_retired%TexRecords] +
             int'(v[2]) + 1 >= TexBeats && tx_loaded != tx_retired) begin
        @(posedge clk);
      end
      index = tx_loaded % TexRecords;
      tx_id[index] = SLV_ID_W'(v[0]);
      tx_addr[index] = v[1][ADDR_W-1:0];
      tx_len[index] = v[2][7:0];
      tx_size[index] = v[3][2:0];
      tx_burst[index] = v[4][1:0];
      tx_first[index] = tx_beat_next;
      for (int b = 0; b <= int'(v[2]); b++) begin
        if ($fgets(line, fd) == 0) fail({"texture read cut short in ", file});
        count = tokens(line);
        if (count == 2) count = $sscanf(line, "%h %h", code, old_row) + 1;
        else count = $sscanf(line, "%h %h %h", code, old_row, new_row);
        if (count != 3) fail({"bad texture beat in ", file, ": ", line});
        if (tokens(line) == 2) new_row = old_row;
        tx_code[tx_beat_next%TexBeats] = 4'(code);
        tx_old[tx_beat_next%TexBeats] = old_row;
        tx_new[tx_beat_next%TexBeats] = new_row;
        tx_beat_next++;
      end
      tx_loaded++;
    end
    $fclose(fd);
  endtask

  // ISSUE AND RETIREMENT
  initial forever begin
    int index;
    int tag;
    wait (tx_issued < tx_loaded && tx_issued - tx_retired < TexInFlight && !(tx_serial && tx_issued != tx_retired));
    index = tx_issued % TexRecords;
    tx_epoch[index] = tx_resets;
    if (tx_issued < tx_drop_to) begin
      tx_tag[index] = -1;
      tx_epoch[index] = -1;
      tx_issued++;
      continue;
    end
    wait (rst_n);
    tx_skip[index] = 1'b0;
    u_tex_client.read_burst(tx_id[index], tx_addr[index], tx_len[index], tx_size[index], tx_burst[index],
                            (tx_issued % 256) * 256, tag);
    // A read that waited for room in the client across a reset goes out to the block after it.
    if (tx_epoch[index] != tx_resets) tx_skip[index] = 1'b1;
    tx_tag[index] = tag;
    if (tx_measure_from == tx_issued) tx_measure_start = cycle;
    tx_issued++;
  end

  initial forever begin
    wait (tx_retired < tx_issued);
    tex_retire();
  end

  task automatic tex_retire();
    logic [1:0] resp;
    bit abandoned;
    int index;
    index = tx_retired % TexRecords;
    u_tex_client.wait_read(tx_tag[index], resp, abandoned);
    if (abandoned || tx_skip[index]) begin
      if (!tx_skip[index] && tx_epoch[index] == tx_resets) fail("texture read abandoned without a reset");
      tx_lost++;
    end else begin
      tex_check(index, (tx_retired % 256) * 256);
    end
    tx_retired++;
  endtask

  // Each beat holds OLD or NEW on its lanes. Within one window of 256 bytes a beat that shows only NEW must not
  // lie above a beat that shows only OLD, since a piece sees a prefix of the W beats of its SB.
  function automatic void tex_check(input int index, input int buffer);
    logic [ADDR_W-1:0] beat;
    logic [STRB_W-1:0] lanes;
    logic [DATA_W-1:0] seen;
    logic [1:0] resp;
    logic [3:0] code;
    bit is_old;
    bit is_new;
    bit zero;
    bit bad;
    int row;
    logic [ADDR_W-1:0] rows[0:255];
    bit old_only[0:255];
    bit new_only[0:255];
    for (int i = 0; i <= int'(tx_len[index]); i++) begin
      row   = (tx_first[index] + i) % TexBeats;
      beat  = beat_addr(tx_addr[index], tx_len[index], tx_size[index], tx_burst[index], i);
      lanes = lane_mask(beat, tx_size[index]);
      seen  = u_tex_client.rdata[buffer+i];
      resp  = u_tex_client.rresp[buffer+i];
      code  = tx_code[row];
      is_old = 1'b1;
      is_new = 1'b1;
      zero = 1'b1;
      for (int l = 0; l < STRB_W; l++) begin
        if (!lanes[l]) continue;
        if (seen[8*l+:8] != tx_old[row][8*l+:8]) is_old = 1'b0;
        if (seen[8*l+:8] != tx_new[row][8*l+:8]) is_new = 1'b0;
        if (seen[8*l+:8] != 8'h00) zero = 1'b0;
      end
      case (code)
        4'h0: bad = resp != RESP_OKAY || !(is_old || is_new);
        4'h2: bad = resp != RESP_SLVERR || !zero;
        4'ha: bad = resp != RESP_SLVERR;
        4'hb: bad = resp != RESP_DECERR;
        4'he: bad = resp == RESP_OKAY ? !(is_old || is_new) : resp != RESP_SLVERR || !zero;
        default: bad = 1'b1;
      endcase
      rows[i] = beat >> BEAT_SHIFT;
      old_only[i] = resp == RESP_OKAY && is_old && !is_new;
      new_only[i] = resp == RESP_OKAY && is_new && !is_old;
      for (int j = 0; j < i; j++) begin
        if (rows[j] >> 3 != rows[i] >> 3) continue;
        if ((new_only[i] && old_only[j] && rows[i] > rows[j]) ||
            (old_only[i] && new_only[j] && rows[j] > rows[i])) begin
          $display("texture read shows new data above old data in one window, beats %0d and %0d", j, i);
          bad = 1'b1;
        end
      end
      tx_checked_beats++;
      if (bad) begin
        if (tx_mismatches < 32) begin
          $display("texture read mismatch: ID %h burst %h len %0d size %0d type %0d, beat %0d at %h, RRESP %0d, %s %h",
                   tx_id[index], tx_addr[index], tx_len[index] + 1, tx_size[index], tx_burst[index], i, beat, resp,
                   "code", code);
          $display("  lanes %h", lanes);
          $display("  seen  %h", seen);
          $display("  old   %h", tx_old[row]);
          if (tx_old[row] != tx_new[row]) $display("  new   %h", tx_new[row]);
        end
        tx_mismatches++;
      end
    end
  endfunction

  task automatic tex_wait_all();
    while (tx_retired < tx_loaded) @(posedge clk);
    for (int i = 0; i < tw_count; i++) begin
      logic [1:0] resp;
      bit abandoned;
      u_tex_client.wait_write(tw_tag[i], resp, abandoned);
      if (!abandoned && resp != RESP_SLVERR) fail($sformatf("texture write answered with BRESP %0d", resp));
    end
    tw_count = 0;
  endtask

  // MEASUREMENTS
  task automatic tex_report_batch();
    real cycles;
    real reads;
    real beats;
    cycles = real'(u_tex_client.last_r_cycle - longint'(tx_measure_start) + 1);
    reads = real'(tx_measure_to - tx_measure_from);
    beats = real'(tex_master_beats() - tx_measure_beats);
    $display("MEASURE tex_%s_reads %0d", tx_measure_name, tx_measure_to - tx_measure_from);
    $display("MEASURE tex_%s_reads_per_cycle %0.3f", tx_measure_name, reads / cycles);
    $display("MEASURE tex_%s_master_beats_per_read %0.2f", tx_measure_name, beats / reads);
    $display("MEASURE tex_%s_header_beats_per_read %0.2f", tx_measure_name,
             real'(tex_header_beats() - tx_measure_headers) / reads);
    $display("MEASURE tex_%s_body_beats_per_read %0.2f", tx_measure_name,
             real'(tx_r_count[6'h11] - tx_measure_body) / reads);
    $display("MEASURE tex_%s_ar_wait_pct %0.2f", tx_measure_name,
             100.0 * real'(tx_ar_waits - tx_measure_waits) / cycles);
    $display("MEASURE tex_%s_bytes_per_cycle_pct %0.2f", tx_measure_name,
             100.0 * real'(u_tex_client.r_beats) / cycles);
    tx_measure_name = "";
    tx_measure_from = -1;
  endtask

  task automatic tex_latency(input string name, input string file);
    int from;
    int with_body;
    longint unsigned issued;
    longint unsigned first_r;
    longint signed gap;
    longint signed total;
    longint signed worst;
    tex_wait_all();
    from = tx_loaded;
    tx_serial = 1'b1;
    tex_load(file);
    with_body = 0;
    total = 0;
    worst = 0;
    for (int r = from; r < tx_loaded; r++) begin
      wait (tx_issued > r);
      issued = cycle;
      wait (tx_retired > r);
      first_r = u_tex_client.rtime[(r%256)*256];
      if (tx_last_body < issued || tx_last_body > first_r) continue;
      gap = longint'(first_r) - longint'(tx_last_body);
      with_body++;
      total += gap;
      if (gap > worst) worst = gap;
    end
    tx_serial = 1'b0;
    if (with_body == 0) fail("no texture read of the latency file fetched a body");
    $display("MEASURE tex_%s_body_to_r_mean %0.2f", name, real'(total) / real'(with_body));
    $display("MEASURE tex_%s_body_to_r_max %0d", name, worst);
    $display("MEASURE tex_%s_latency_reads %0d", name, with_body);
  endtask

  // FIRST ACCESS
  // The texture read and write are queued while rst_ni is low, so the client offers them in the first cycle
  // after reset. The display port's accesses come from release_with_accesses.
  task automatic tex_first(input logic [ADDR_W-1:0] addr);
    logic [1:0] resp;
    bit abandoned;
    int read_tag;
    int write_tag;
    logic [DATA_W-1:0] pattern;
    logic [31:0] status;
    tex_wait_all();
    pattern = noise();
    u_dram.poke(addr, pattern);
    first_access = 1'b1;
    fork
      begin
        @(negedge rst_n);
        repeat (2) @(posedge clk);
        u_tex_client.read_burst(4'h7, addr, 8'd0, 3'd5, BURST_INCR, 0, read_tag);
        u_tex_client.write_burst(4'h9, addr, 8'd0, 3'd5, BURST_INCR, write_tag);
        u_tex_client.write_beat(noise(), '1, 1'b1);
      end
    join_none
    block_reset(1'b0);
    u_tex_client.wait_read(read_tag, resp, abandoned);
    if (abandoned || resp != RESP_OKAY || u_tex_client.rdata[0] != pattern) begin
      fail("texture read in the first cycle after reset failed");
    end
    u_tex_client.wait_write(write_tag, resp, abandoned);
    if (abandoned || resp != RESP_SLVERR) fail($sformatf("texture write after reset answered with %0d", resp));
    if (u_dram.peek(addr) != pattern) fail("the texture write after reset changed memory");
    $display("first cycle after reset: texture read and texture write answered");
  endtask

  // OPERATIONS
  task automatic ops_texture(input string line, input string op);
    string file;
    string name;
    logic [63:0] v[0:6];
    int tag;
    logic [DATA_W-1:0] old_header;
    longint unsigned since;
    real percent;
    if (op == "tex_reads") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %s", op, file) != 2) fail({"bad operation: ", line});
      if (tx_measure_name != "" && tx_measure_from < 0) begin
        tx_measure_from = tx_loaded;
        tx_measure_beats = tex_master_beats();
        tx_measure_headers = tex_header_beats();
        tx_measure_body = tx_r_count[6'h11];
        tx_measure_waits = tx_ar_waits;
        u_tex_client.measure_reset();
      end
      if (!dry_run) tex_load(file);
      if (tx_measure_name != "" && tx_measure_to < tx_measure_from) tx_measure_to = tx_loaded;
    end else if (op == "tex_write") begin
      if (tokens(line) != 7 || $sscanf(line, "%s %h %h %h %h %h %h", op, v[0], v[1], v[2], v[3], v[4], v[5]) != 7 ||
          v[0] >> SLV_ID_W != 0 || v[2] > 255 || v[3] > BEAT_SHIFT || v[4] > 2) begin
        fail({"bad operation: ", line});
      end
      if (tw_count == TexWrites) fail("too many texture writes before tex_sync");
      if (!dry_run) begin
        if (v[5] != 0) for (int b = 0; b <= int'(v[2]); b++) u_tex_client.write_beat(noise(), '1, b == int'(v[2]));
        u_tex_client.write_burst(SLV_ID_W'(v[0]), v[1][ADDR_W-1:0], v[2][7:0], v[3][2:0], v[4][1:0], tag);
        if (v[5] == 0) for (int b = 0; b <= int'(v[2]); b++) u_tex_client.write_beat(noise(), '1, b == int'(v[2]));
        tw_tag[tw_count] = tag;
        tw_count++;
      end
    end else if (op == "tex_sync") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      if (!dry_run) begin
        tex_wait_all();
        if (tx_measure_name != "" && tx_measure_from >= 0) tex_report_batch();
        $display("texture reads: %0d retired, %0d lost to resets, %0d beats checked, %0d differ", tx_retired,
                 tx_lost, tx_checked_beats, tx_mismatches);
        if (tx_mismatches != 0) fail($sformatf("%0d texture read beats differ from their files", tx_mismatches));
      end
    end else if (op == "tex_backpressure") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3) fail({"bad operation: ", line});
      u_tex_client.set_backpressure(int'(v[0]), int'(v[1]));
    end else if (op == "tex_count_reset") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      tex_count_clear();
    end else if (op == "tex_count_ar" || op == "tex_count_r") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4 || v[1] > 63 ||
          v[0] > v[1]) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) begin
        tex_wait_all();
        v[3] = 0;
        for (int i = int'(v[0]); i <= int'(v[1]); i++) v[3] += op == "tex_count_ar" ? tx_ar_count[i] : tx_r_count[i];
        name = op == "tex_count_ar" ? "ARs" : "R beats";
        $display("master %s with IDs %0h to %0h: %0d, expected %0d", name, v[0], v[1], v[3], v[2]);
        if (v[2] != 64'hFFFF && v[3] != v[2]) begin
          fail($sformatf("%0d master %s with IDs %0h to %0h, expected %0d", v[3], name, v[0], v[1], v[2]));
        end
      end
    end else if (op == "mst_count") begin
      // Counted now, with reads still open, unlike tex_count_ar and tex_count_r.
      if (tokens(line) != 7 || $sscanf(line, "%s %h %h %h %h %h %h", op, v[0], v[1], v[2], v[3], v[4], v[5]) != 7 ||
          v[1] > 63 || v[0] > v[1] || v[2] > v[3] || v[4] > v[5]) begin
        fail({"bad operation: ", line});
      end
      if (!dry_run) begin
        since = 0;
        v[6] = 0;
        for (int i = int'(v[0]); i <= int'(v[1]); i++) begin
          since += tx_ar_count[i];
          v[6] += tx_r_count[i];
        end
        $display("master IDs %0h to %0h: %0d ARs (%0d to %0d expected), %0d R beats (%0d to %0d expected)", v[0], v[1],
                 since, v[2], v[3], v[6], v[4], v[5]);
        if (since < v[2] || since > v[3] || v[6] < v[4] || v[6] > v[5]) begin
          fail($sformatf("%0d master ARs and %0d R beats with IDs %0h to %0h, outside the expected ranges", since,
                         v[6], v[0], v[1]));
        end
      end
    end else if (op == "tex_measure") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %s", op, name) != 2) fail({"bad operation: ", line});
      tx_measure_name = name;
      tx_measure_from = -1;
      tx_measure_to = -1;
    end else if (op == "tex_latency") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %s %s", op, name, file) != 3) fail({"bad operation: ", line});
      if (!dry_run) tex_latency(name, file);
    end else if (op == "tex_clock_start") begin
      if (tokens(line) != 1) fail({"bad operation: ", line});
      u_client.measure_reset();
      tx_clock_from = cycle;
      tx_clock_tex_reads = longint'(tx_retired);
    end else if (op == "tex_clock_stop") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %s %h", op, name, v[0]) != 3) fail({"bad operation: ", line});
      if (!dry_run) begin
        percent = 100.0 * real'(u_client.r_beats) / real'(u_client.last_r_cycle - u_client.first_r_cycle + 1);
        $display("MEASURE %s_bytes_per_cycle_pct %0.2f", name, percent);
        $display("MEASURE %s_tex_reads_per_cycle %0.3f", name, real'(longint'(tx_retired) - tx_clock_tex_reads) /
                 real'(cycle - tx_clock_from));
        if (v[0] != 0) target({name, "_bytes_per_cycle_pct"}, percent, real'(v[0]), 1'b1);
      end
    end else if (op == "tex_hdr_wait") begin
      if (tokens(line) != 3 || $sscanf(line, "%s %h %h", op, v[0], v[1]) != 3) fail({"bad operation: ", line});
      if (!dry_run) begin
        old_header = u_dram.peek(v[0][ADDR_W-1:0]);
        since = cycle;
        while (u_dram.peek(v[0][ADDR_W-1:0]) == old_header && cycle < since + v[1]) @(posedge clk);
        $display("MEASURE tex_hdr_wait_cycles %0d", cycle - since);
        if (u_dram.peek(v[0][ADDR_W-1:0]) == old_header) begin
          fail($sformatf("header at %h unchanged %0d cycles after its write", v[0], v[1]));
        end
        tx_hdr_waits++;
        if (cycle - since > tx_hdr_wait_max) tx_hdr_wait_max = cycle - since;
      end
    end else if (op == "tex_first_access") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) tex_first(v[0][ADDR_W-1:0]);
    end else if (op == "tex_error_range") begin
      if (tokens(line) != 4 || $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]) != 4 || v[2] > 3) begin
        fail({"bad operation: ", line});
      end
      if (v[2] == 0) u_dram.clear_error();
      else u_dram.set_error(v[0][ADDR_W-1:0], v[1][ADDR_W-1:0], v[2][1:0]);
    end else if (op == "tex_header_check") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2 || v[0] > 1) fail({"bad operation: ", line});
      u_dram.hl_fatal = v[0][0];
    end else if (op == "tex_grant_runs") begin
      if (tokens(line) != 2 || $sscanf(line, "%s %h", op, v[0]) != 2) fail({"bad operation: ", line});
      if (!dry_run) begin
        $display("MEASURE tex_display_run_max %0d", tx_run_max);
        if (tx_run_max > int'(v[0])) begin
          fail($sformatf("%0d display AR grants in a row with texture reads open, limit %0d", tx_run_max, v[0]));
        end
      end
    end else begin
      fail({"unknown operation: ", line});
    end
  endtask

  initial forever begin
    wait (op_group == OpTexture);
    ops_texture(op_line, op_name);
    op_group = OpNone;
  end
