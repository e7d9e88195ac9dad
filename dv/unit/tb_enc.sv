// Unit testbench of the encoder pipeline and the tile signatures.
`timescale 1ns / 1ps

module tb_enc;

  import skf_pkg::*;

  localparam int unsigned FormatCount = 10;
  localparam int unsigned MaxSb = 512;
  localparam int unsigned MaxBeats = MaxSb * SB_BEATS_MAX;
  localparam int unsigned AbCount = 4;
  localparam int unsigned PhaseCount = 4;
  localparam int unsigned TimeoutCycles = 2000;

  // SB formats of the vector files: the six single-plane formats, then Y8, UV8, Y10 and UV10
  function automatic int sb_format_code(int index);
    case (index)
      6: return 'h6;
      7: return 'he;
      8: return 'h7;
      9: return 'hf;
      default: return index;
    endcase
  endfunction

  // wide formats ahead of narrow ones, by vector file
  function automatic int mix_order(int step);
    case (step)
      0: return 5;
      1: return 6;
      2: return 9;
      3: return 0;
      4: return 4;
      5: return 1;
      6: return 3;
      7: return 7;
      8: return 8;
      default: return 2;
    endcase
  endfunction

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // DEVICES UNDER TEST
  skf_enc_beat_t   beat;
  logic            beat_valid;
  logic            beat_ready;
  skf_enc_tile_t   tile;
  logic            tile_valid;
  skf_ab_write_t   ab_write;
  logic            ab_write_valid;
  skf_enc_result_t result;
  logic            result_valid;
  skf_sig_result_t sig_result;
  logic            sig_result_valid;
  logic            xform_idle;
  logic            pack_idle;

  skf_enc_xform u_xform (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .beat_i      (beat),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .tile_o      (tile),
      .tile_valid_o(tile_valid),
      .idle_o      (xform_idle)
  );

  skf_enc_pack u_pack (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_i          (tile),
      .tile_valid_i    (tile_valid),
      .ab_write_o      (ab_write),
      .ab_write_valid_o(ab_write_valid),
      .result_o        (result),
      .result_valid_o  (result_valid),
      .idle_o          (pack_idle)
  );

  skf_sig u_sig (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .beat_i        (beat),
      .beat_valid_i  (beat_valid && beat_ready),
      .result_o      (sig_result),
      .result_valid_o(sig_result_valid)
  );

  // VECTORS
  logic [  DATA_W-1:0] client_mem    [   MaxBeats];
  logic [  DATA_W-1:0] body_mem      [   MaxBeats];
  int                  sb_format     [      MaxSb];
  int                  sb_client_base[      MaxSb];
  int                  sb_body_base  [      MaxSb];
  int                  sb_mode       [      MaxSb];
  int                  sb_body_beats [      MaxSb];
  logic [       127:0] sb_lens       [      MaxSb];
  logic [COLOUR_W-1:0] sb_colour     [      MaxSb];
  logic [       511:0] sb_crc        [      MaxSb];
  int                  sb_file       [      MaxSb];
  int                  sb_total;
  int                  format_first  [FormatCount];
  int                  format_count  [FormatCount];
  int                  errors;

  task automatic load_format(input string folder, input int index);
    int vec_fd;
    int crc_fd;
    int scanned;
    int file_code;
    int count;
    int beats;
    int client_next;
    int body_next;
    logic [8*8-1:0] token;
    logic [7:0] len_field;
    logic [31:0] crc_word;
    logic [DATA_W-1:0] line_beat;
    logic [COLOUR_W-1:0] colour;
    int mode;
    int body_beats;
    int code;
    code   = sb_format_code(index);
    vec_fd = $fopen($sformatf("%s/enc_%0h.vec", folder, code), "r");
    crc_fd = $fopen($sformatf("%s/enc_%0h.crc", folder, code), "r");
    if (vec_fd == 0 || crc_fd == 0) begin
      $display("FAIL tb_enc cannot open vectors of SB format %0h in %s", code, folder);
      $fatal(1);
    end
    scanned = $fscanf(vec_fd, "%s %h %h", token, file_code, count);
    if (scanned != 3 || file_code != code) begin
      $display("FAIL tb_enc bad vector file header for SB format %0h", code);
      $fatal(1);
    end
    beats = int'(sb_beats(skf_sb_fmt_t'(SB_FMT_W'(code))));
    client_next = (sb_total == 0) ? 0 : sb_client_base[sb_total-1] + SB_BEATS_MAX;
    body_next = client_next;
    format_first[index] = sb_total;
    format_count[index] = count;
    for (int record = 0; record < count; record++) begin
      int sb;
      sb = sb_total;
      sb_format[sb] = code;
      sb_file[sb] = index;
      sb_client_base[sb] = client_next;
      sb_body_base[sb] = body_next;
      for (int index = 0; index < beats; index++) begin
        scanned = $fscanf(vec_fd, "%h", line_beat);
        client_mem[client_next+index] = line_beat;
      end
      scanned = $fscanf(vec_fd, "%s %h", token, mode);
      sb_mode[sb] = mode;
      for (int index = 0; index < NUM_TILES; index++) begin
        scanned = $fscanf(vec_fd, "%h", len_field);
        sb_lens[sb][8*index+:8] = len_field;
      end
      scanned = $fscanf(vec_fd, "%h %h", colour, body_beats);
      sb_colour[sb] = colour;
      sb_body_beats[sb] = body_beats;
      for (int index = 0; index < sb_body_beats[sb]; index++) begin
        scanned = $fscanf(vec_fd, "%h", line_beat);
        body_mem[body_next+index] = line_beat;
      end
      scanned = $fscanf(crc_fd, "%s", token);
      for (int index = 0; index < NUM_TILES; index++) begin
        scanned = $fscanf(crc_fd, "%h", crc_word);
        sb_crc[sb][32*index+:32] = crc_word;
      end
      if (scanned != 1) begin
        $display("FAIL tb_enc short vector or CRC file for SB format %0h", code);
        $fatal(1);
      end
      client_next += SB_BEATS_MAX;
      body_next += SB_BEATS_MAX;
      sb_total++;
    end
    $fclose(vec_fd);
    $fclose(crc_fd);
  endtask

  // ASSEMBLY BUFFERS
  logic [DATA_W-1:0] ab_mem         [AbCount*SB_BEATS_MAX];
  logic              ab_busy        [             AbCount];
  logic              ab_enc_done    [             AbCount];
  logic              ab_sig_done    [             AbCount];
  int                ab_sb          [             AbCount];
  int                results_seen;
  int                sigs_seen;
  int                solid_seen;
  int                raw_tiles_seen;
  int                file_solid     [         FormatCount];
  int                file_raw_tiles [         FormatCount];

  logic [STRB_W-1:0] write_strb;
  logic [DATA_W-1:0] write_data;

  always @(posedge clk) begin
    if (rst_n && ab_write_valid) begin
      if (!ab_busy[ab_write.ab] || ab_enc_done[ab_write.ab]) begin
        $display("ERROR write to buffer %0d outside its encode pass", ab_write.ab);
        errors++;
      end else if (int'(ab_write.beat) >= int'(sb_beats(
              skf_sb_fmt_t'(SB_FMT_W'(sb_format[ab_sb[ab_write.ab]]))
          ))) begin
        $display("ERROR write to beat %0d past the SB in buffer %0d", ab_write.beat, ab_write.ab);
        errors++;
      end
      write_strb = ab_write.strb;
      write_data = ab_write.data;
      for (int index = 0; index < STRB_W; index++) begin
        if (write_strb[index]) begin
          ab_mem[ab_write.ab*SB_BEATS_MAX+ab_write.beat][8*index+:8] = write_data[8*index+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid) check_result();
    if (rst_n && sig_result_valid) check_signatures();
  end

  task automatic check_result();
    int sb;
    int buffer;
    int mismatches;
    logic [127:0] lens;
    buffer = int'(result.ab);
    sb = ab_sb[buffer];
    if (!ab_busy[buffer] || ab_enc_done[buffer]) begin
      $display("ERROR unexpected encoder result for buffer %0d", buffer);
      errors++;
      return;
    end
    mismatches = 0;
    if (result.solid != (sb_mode[sb] == 0)) mismatches++;
    if (result.len != sb_lens[sb]) mismatches++;
    if (result.colour != sb_colour[sb]) mismatches++;
    if (int'(result.body_beats) != sb_body_beats[sb]) mismatches++;
    for (int index = 0; index < sb_body_beats[sb]; index++) begin
      if (ab_mem[buffer*SB_BEATS_MAX+index] !== body_mem[sb_body_base[sb]+index]) begin
        mismatches++;
        if (errors < 8) begin
          $display("  body beat %0d\n    got %h\n    exp %h", index,
                   ab_mem[buffer*SB_BEATS_MAX+index], body_mem[sb_body_base[sb]+index]);
        end
      end
    end
    if (mismatches != 0) begin
      $display("ERROR SB %0d SB format %0h: %0d mismatches (solid %0d/%0d beats %0d/%0d)", sb,
               sb_format[sb], mismatches, result.solid, sb_mode[sb] == 0, result.body_beats,
               sb_body_beats[sb]);
      $display("  len got %h exp %h colour got %h exp %h", result.len, sb_lens[sb], result.colour,
               sb_colour[sb]);
      errors++;
    end
    if (result.solid) begin
      solid_seen++;
      file_solid[sb_file[sb]]++;
    end
    lens = result.len;
    for (int index = 0; index < NUM_TILES; index++) begin
      if (!result.solid && lens[8*index+:8] == sb_tile_bytes(
              skf_sb_fmt_t'(SB_FMT_W'(sb_format[sb]))
          )) begin
        raw_tiles_seen++;
        file_raw_tiles[sb_file[sb]]++;
      end
    end
    results_seen++;
    ab_enc_done[buffer] = 1'b1;
    if (ab_sig_done[buffer]) ab_busy[buffer] = 1'b0;
  endtask

  task automatic check_signatures();
    int sb;
    int buffer;
    buffer = int'(sig_result.ab);
    sb = ab_sb[buffer];
    if (!ab_busy[buffer] || ab_sig_done[buffer]) begin
      $display("ERROR unexpected signature result for buffer %0d", buffer);
      errors++;
      return;
    end
    if (sig_result.crc != sb_crc[sb]) begin
      $display("ERROR SB %0d SB format %0h: tile CRCs\n  got %h\n  exp %h", sb, sb_format[sb],
               sig_result.crc, sb_crc[sb]);
      errors++;
    end
    sigs_seen++;
    ab_sig_done[buffer] = 1'b1;
    if (ab_enc_done[buffer]) ab_busy[buffer] = 1'b0;
  endtask

  // DRIVER
  int order[MaxSb];
  int next_ab;
  int stall_cycles;
  int wait_cycles;
  int driven;

  task automatic drive_sb(input int sb, input bit bubbles);
    int buffer;
    int beats;
    int waited;
    buffer  = next_ab;
    next_ab = (next_ab + 1) % AbCount;
    waited  = 0;
    while (ab_busy[buffer]) begin
      beat_valid <= 1'b0;
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        $display("FAIL tb_enc buffer %0d never completed", buffer);
        $fatal(1);
      end
    end
    wait_cycles += waited;
    beats = int'(sb_beats(skf_sb_fmt_t'(SB_FMT_W'(sb_format[sb]))));
    for (int index = 0; index < beats; index++) begin
      ab_mem[buffer*SB_BEATS_MAX+index] = client_mem[sb_client_base[sb]+index];
    end
    ab_sb[buffer] = sb;
    ab_busy[buffer] = 1'b1;
    ab_enc_done[buffer] = 1'b0;
    ab_sig_done[buffer] = 1'b0;
    for (int index = 0; index < beats; index++) begin
      if (bubbles) begin
        while ($urandom_range(
            3
        ) == 0) begin
          beat_valid <= 1'b0;
          @(posedge clk);
        end
      end
      beat.ab <= AB_IDX_W'(buffer);
      beat.sb_fmt <= skf_sb_fmt_t'(SB_FMT_W'(sb_format[sb]));
      beat.beat <= BEAT_W'(index);
      beat.first <= (index == 0);
      beat.last <= (index == beats - 1);
      // The beat is read from the buffer model, so a body write that lands too early is seen.
      beat.data <= ab_mem[buffer*SB_BEATS_MAX+index];
      beat_valid <= 1'b1;
      @(posedge clk);
      while (!beat_ready) begin
        stall_cycles++;
        @(posedge clk);
      end
    end
    driven++;
  endtask

  task automatic drain();
    int cycles;
    beat_valid <= 1'b0;
    cycles = 0;
    while (ab_busy[0] || ab_busy[1] || ab_busy[2] || ab_busy[3] || !xform_idle || !pack_idle) begin
      @(posedge clk);
      cycles++;
      if (cycles > TimeoutCycles) begin
        $display("FAIL tb_enc pipeline did not drain");
        $fatal(1);
      end
    end
  endtask

  // TEST SEQUENCE
  string folder;
  int    seed;
  int    phase_beats;
  int    phase_start;
  real   phase_rate;

  initial begin
    errors = 0;
    sb_total = 0;
    results_seen = 0;
    sigs_seen = 0;
    solid_seen = 0;
    raw_tiles_seen = 0;
    stall_cycles = 0;
    wait_cycles = 0;
    driven = 0;
    next_ab = 0;
    for (int index = 0; index < FormatCount; index++) begin
      file_solid[index] = 0;
      file_raw_tiles[index] = 0;
    end
    for (int index = 0; index < AbCount; index++) begin
      ab_busy[index] = 1'b0;
      ab_enc_done[index] = 1'b0;
      ab_sig_done[index] = 1'b0;
      ab_sb[index] = 0;
    end
    if (!$value$plusargs("vecdir=%s", folder)) folder = "vec";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int index = 0; index < FormatCount; index++) load_format(folder, index);
    $display("tb_enc: %0d SBs loaded from %s", sb_total, folder);

    beat = '0;
    beat_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int phase = 0; phase < PhaseCount; phase++) begin
      // 0: file order, 1: formats interleaved wide after narrow, 2: file order with bubbles,
      // 3: shuffled
      for (int index = 0; index < sb_total; index++) order[index] = index;
      if (phase == 1) begin
        int position;
        position = 0;
        for (int record = 0; record < MaxSb && position < sb_total; record++) begin
          for (int step = 0; step < FormatCount; step++) begin
            int file;
            file = mix_order(step);
            if (record < format_count[file]) begin
              order[position] = format_first[file] + record;
              position++;
            end
          end
        end
      end else if (phase == 3) begin
        for (int index = sb_total - 1; index > 0; index--) begin
          int pick;
          int swap;
          pick = $urandom_range(index);
          swap = order[index];
          order[index] = order[pick];
          order[pick] = swap;
        end
      end
      phase_beats  = 0;
      stall_cycles = 0;
      wait_cycles  = 0;
      phase_start  = -1;
      for (int index = 0; index < sb_total; index++) begin
        if (phase_start < 0) phase_start = int'($time / 3.0);
        drive_sb(order[index], phase == 2);
        phase_beats += int'(sb_beats(skf_sb_fmt_t'(SB_FMT_W'(sb_format[order[index]]))));
      end
      phase_rate = real'(phase_beats) / real'(int'($time / 3.0) - phase_start);
      $display("tb_enc: phase %0d %0d beats, %0.3f beats a cycle, %0d stalls, %0d buffer waits",
               phase, phase_beats, phase_rate, stall_cycles, wait_cycles);
      if (phase != 2 && (stall_cycles != 0 || wait_cycles != 0)) begin
        $display("ERROR phase %0d did not take a beat every cycle", phase);
        errors++;
      end
      drain();
    end

    if (results_seen != driven || sigs_seen != driven) begin
      $display("ERROR %0d SBs driven, %0d results, %0d signature results", driven, results_seen,
               sigs_seen);
      errors++;
    end
    $display("tb_enc: %0d SBs checked, %0d solid, %0d raw tiles", results_seen, solid_seen,
             raw_tiles_seen);
    for (int index = 0; index < FormatCount; index++) begin
      $display("tb_enc: SB format %0h, %0d SBs a phase, %0d solid and %0d raw tiles in all",
               sb_format_code(index), format_count[index], file_solid[index],
               file_raw_tiles[index]);
    end
    if (errors != 0) begin
      $display("FAIL tb_enc %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_enc");
    $finish;
  end

  initial begin
    #(3 * 1000000);
    $display("FAIL tb_enc timeout");
    $fatal(1);
  end

endmodule
