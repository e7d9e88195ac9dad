// Unit testbench of skf_tex_buf with stand-in read front, header cache, decoder and write path.
`timescale 1ns / 1ps
module tb_tex_buf;
  import skf_pkg::*;

  // The texture read units take the texture sizes in place of the generic ones.
  localparam skf_cfg_t Cfg = tex_cfg(SKF_CFG_DEFAULT);
  localparam int NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam int NumSlot = cfg_field(Cfg, CfgTexNumSlot);
  localparam int PtDepth = cfg_field(Cfg, CfgTexPtRetBeats);
  localparam int NumSurfUsed = 4;
  localparam int NumSb = 64;
  localparam int NumKeys = NumSurfUsed * NumSb;
  localparam int MaxBursts = 8192;
  localparam int MaxPieces = 16384;
  localparam int MaxBeats = 65536;
  localparam int MaxJobs = 16384;
  localparam int Watchdog = 4000;
  localparam int JobMark = 32'h7E00_0000;  // word 0 of a decoded beat: JobMark + job
  localparam int OutputBeats = 3;  // output register and two skid entries of the return

  `define SKF_READ_BUFFER skf_tex_buf
  `include "dv/unit/tb_read_buffer.svh"
  `undef SKF_READ_BUFFER

  // RANDOM NUMBERS
  integer seed = 32'h5eed_0007;
  `include "dv/unit/tb_random.svh"

  // SURFACES
  // Surface 0 is R8 (one window an SB), 1 the UV plane of an 8-bit video surface (two), 2 RGBA8 (four) and
  // 3 RGBA16F (eight).
  function automatic int sb_beats(input int surf);
    return 8 << surf;
  endfunction

  // Tiles of beat k of window w.
  function automatic logic [NUM_TILES-1:0] beat_tiles(input int surf, input int window, input int k);
    logic [NUM_TILES-1:0] tiles;
    tiles = '0;
    case (surf)
      0: tiles = NUM_TILES'(3) << (2 * k);
      1: tiles[8*window+k] = 1'b1;
      2: tiles[4*window+k/2] = 1'b1;
      default: tiles[2*window+k/4] = 1'b1;
    endcase
    return tiles;
  endfunction

  // SBs 7 and 39 of every surface have faulty headers: their jobs write zeros with the error flag.
  function automatic bit key_faulty(input int key);
    return (key % NumSb) == 7 || (key % NumSb) == 39;
  endfunction

  function automatic logic [DATA_W-1:0] job_pattern(input int job, input int k);
    logic [DATA_W-1:0] data;
    data[31:0] = JobMark + job;
    for (int word = 1; word < 8; word++) begin
      data[32*word+:32] = (job * 32'h9E37_79B1) ^ (k * 32'hC2B2_AE35) ^ (word * 32'h27D4_EB2F) ^ 32'h5BD1_E995;
    end
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] pt_pattern(input int number);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < 8; word++) begin
      data[32*word+:32] = (number * 32'h0101_3A5B) ^ (word * 32'h1F35_C1D7) ^ 32'hC0DE_0000;
    end
    return data;
  endfunction

  function automatic logic [1:0] pt_resp(input int number);
    return ((number % 13) == 5) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  // TEST CONTROL
  int r_ready_pct;
  int piece_gap_pct;
  int lookup_ready_pct;
  int dec_gap_pct;
  int job_delay_max;
  bit dec_hold;  // decoder stopped
  bit writes_on;
  int sb_range;  // SBs used by random bursts
  bit verbose;  // +verbose lists the lookups
  int failures;
  int cycle;
  int idle_cycles;

  // GENERATED TRAFFIC
  int nbursts;
  int npieces;
  int nbeats;
  int pt_generated;
  int burst_id[MaxBursts];
  int burst_first_beat[MaxBursts];
  int burst_beats[MaxBursts];
  int burst_first_piece[MaxBursts];
  int burst_pieces[MaxBursts];
  int burst_taken[MaxBursts];
  bit burst_done[MaxBursts];
  int piece_burst[MaxPieces];
  int piece_kind[MaxPieces];
  int piece_key[MaxPieces];
  int piece_window[MaxPieces];
  logic [NUM_TILES-1:0] piece_mask[MaxPieces];
  int piece_version[MaxPieces];
  int piece_accept[MaxPieces];
  int piece_job[MaxPieces];  // job that served the piece's first beat
  skf_piece_t piece_field[MaxPieces];
  int beat_piece[MaxBeats];
  int beat_row[MaxBeats];  // beat of the window
  int beat_pt[MaxBeats];
  int id_ring[16][1024];
  int id_head[16];
  int id_tail[16];
  int key_version[NumKeys];
  bit key_in_war[NumKeys];
  bit key_writing[NumKeys];
  int key_open[NumKeys];  // pieces of the key taken and not yet returned

  function automatic int key_index(input int surf, input int sb);
    return surf * NumSb + sb;
  endfunction

  function automatic skf_key_t make_key(input int key);
    skf_key_t value;
    value.surf = SURF_W'(key / NumSb);
    value.sb   = SB_IDX_W'(key % NumSb);
    return value;
  endfunction

  task automatic open_burst(input int id);
    int burst;
    burst = nbursts;
    nbursts++;
    burst_id[burst] = id;
    burst_first_beat[burst] = nbeats;
    burst_first_piece[burst] = npieces;
    burst_taken[burst] = 0;
    burst_done[burst] = 1'b0;
    id_ring[id][id_tail[id]%1024] = burst;
    id_tail[id]++;
  endtask

  task automatic close_burst();
    int burst;
    skf_piece_t fields;
    burst = nbursts - 1;
    burst_beats[burst] = nbeats - burst_first_beat[burst];
    burst_pieces[burst] = npieces - burst_first_piece[burst];
    fields = piece_field[npieces-1];
    fields.burst_last = 1'b1;
    piece_field[npieces-1] = fields;
  endtask

  task automatic add_piece(input int kind, input int surf, input int sb, input int window, input int offset,
                           input int size, input int wrap_mask);
    skf_piece_t fields;
    int burst;
    burst = nbursts - 1;
    fields = '0;
    fields.id = SLV_ID_W'(burst_id[burst]);
    fields.key.surf = SURF_W'(surf);
    fields.key.sb = SB_IDX_W'(sb);
    fields.sb_fmt = surf_sb_fmt(surf);
    fields.pt = (kind == KindPt);
    fields.err = (kind == KindErr);
    fields.offset = SB_OFS_W'(offset);
    fields.size = 3'(size);
    fields.wrap_mask = SB_OFS_W'(wrap_mask);
    fields.beats = '0;
    fields.burst_first = (npieces == burst_first_piece[burst]);
    fields.tile_mask = (kind == KindSurf) ? '0 : '1;
    piece_field[npieces] = fields;
    piece_burst[npieces] = burst;
    piece_kind[npieces] = kind;
    piece_key[npieces] = key_index(surf, sb);
    piece_window[npieces] = window;
    piece_mask[npieces] = '0;
    piece_version[npieces] = -1;
    piece_accept[npieces] = -1;
    piece_job[npieces] = -1;
    npieces++;
  endtask

  task automatic add_beat(input int row, input int pt_number);
    skf_piece_t fields;
    int p;
    p = npieces - 1;
    beat_piece[nbeats] = p;
    beat_row[nbeats] = row;
    beat_pt[nbeats] = pt_number;
    fields = piece_field[p];
    fields.beats = fields.beats + 1'b1;
    if (piece_kind[p] == KindSurf) begin
      piece_mask[p] = piece_mask[p] | beat_tiles(piece_key[p] / NumSb, piece_window[p], row);
      fields.tile_mask = piece_mask[p];
    end
    piece_field[p] = fields;
    nbeats++;
  endtask

  // Surface burst of `count` beats from beat `start` of SB `sb`, cut into pieces at every window and SB. A WRAP
  // burst (container beats, inside one window) is one piece with its wrap. Size below 5 only for single beats.
  task automatic surface_burst(input int id, input int surf, input int sb, input int start, input int count,
                               input int container, input int size);
    int total;
    int first;
    int g;
    int base;
    int in_sb;
    int last_sb;
    int last_window;
    int sub;
    open_burst(id);
    total = NumSb * sb_beats(surf);
    first = sb * sb_beats(surf) + start;
    base = container > 0 ? first - first % container : 0;
    last_sb = -1;
    last_window = -1;
    sub = (count == 1 && size < 5) ? rnd(32 >> size) << size : 0;
    for (int i = 0; i < count; i++) begin
      g = container > 0 ? base + (first - base + i) % container : first + i;
      if (g >= total) break;
      in_sb = g % sb_beats(surf);
      if (g / sb_beats(surf) != last_sb || in_sb / 8 != last_window) begin
        add_piece(KindSurf, surf, g / sb_beats(surf), in_sb / 8, 32 * in_sb + sub, size,
                  container > 0 ? 32 * container - 1 : (1 << SB_OFS_W) - 1);
      end
      last_sb = g / sb_beats(surf);
      last_window = in_sb / 8;
      add_beat(in_sb % 8, 0);
    end
    close_burst();
  endtask

  task automatic other_burst(input int id, input int kind, input int count);
    open_burst(id);
    add_piece(kind, 0, 0, 0, 0, 5, (1 << SB_OFS_W) - 1);
    for (int i = 0; i < count; i++) begin
      add_beat(0, kind == KindPt ? pt_generated : 0);
      if (kind == KindPt) pt_generated++;
    end
    close_burst();
  endtask

  // Random texture traffic: 64-byte lines, single beats, short INCR bursts across windows and SBs, WRAPs inside a
  // window, pass-through and error bursts.
  task automatic gen_burst();
    int id;
    int kind;
    int surf;
    int sb;
    int container;
    id = rnd(16);
    kind = rnd(100);
    surf = rnd(NumSurfUsed);
    sb = rnd(sb_range);
    if (kind < 6) begin
      other_burst(id, KindErr, 1 + rnd(8));
    end else if (kind < 16) begin
      other_burst(id, KindPt, 1 + rnd(8));
    end else if (kind < 60) begin
      surface_burst(id, surf, sb, 2 * rnd(sb_beats(surf) / 2), 2, 0, 5);
    end else if (kind < 72) begin
      surface_burst(id, surf, sb, rnd(sb_beats(surf)), 1, 0, rnd(6));
    end else if (kind < 90) begin
      surface_burst(id, surf, sb, rnd(sb_beats(surf)), 2 + rnd(11), 0, 5);
    end else begin
      container = 2 << rnd(3);
      surface_burst(id, surf, sb, rnd(sb_beats(surf)), container, container, 5);
    end
  endtask

  // PIECE DRIVER
  int present;  // next piece to present
  bit presenting;

  // STAND-IN HEADER CACHE AND DECODER
  // A job writes the beats of its mask in increasing order, with `last` on the final one. The beat field is the
  // beat of the SB, as the decoder gives it.
  int njobs;
  int job_slot[MaxJobs];
  int job_key[MaxJobs];
  int job_window[MaxJobs];
  logic [NUM_TILES-1:0] job_mask[MaxJobs];
  int job_version[MaxJobs];
  int job_ready_cycle[MaxJobs];
  int job_cycle[MaxJobs];
  bit job_done[MaxJobs];
  int job_head;
  int job_beat;  // next beat of the window to consider
  int slot_job[NumSlot];
  int lookups_seen;
  int last_lookup_slot;

  // PASS-THROUGH MEMORY
  int pt_fed;
  int pt_popped;
  int pt_presented;

  // WRITE PATH MODEL
  `include "dv/unit/tb_write_path.svh"

  int war_steady;  // cycles war_key has been held
  skf_key_t war_key_seen;
  bit manual_writes;  // directed tests drive the write path themselves

  // A commit also waits for pieces of its SB that are taken and not yet returned, because the
  // stand-in front has no hazard check of its own.
  function automatic bit key_held(input int key);
    return key_open[key] != 0;
  endfunction

  // RETURN CHECKER
  bit in_burst;
  int check_burst;
  int check_beat;
  int oldest;
  int returned;
  int return_order[MaxBursts];  // bursts in the order their last beat returned
  bit done_expected;
  int done_expected_id;

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
    if (failures > 10) $fatal(1, "FAIL tb_tex_buf too many errors");
  endtask

  function automatic int window_of_mask(input int surf, input logic [NUM_TILES-1:0] mask);
    for (int w = 0; w < sb_beats(surf) / 8; w++) begin
      for (int k = 0; k < 8; k++) if ((beat_tiles(surf, w, k) & mask) != '0) return w;
    end
    return -1;
  endfunction

  // A surface beat comes from the job named in its word 0. The job must hold the piece's window and SB, cover its
  // mask and carry the version the piece was issued under.
  task automatic check_surface_beat(input int p, input int k);
    int job;
    job = int'(r.data[31:0]) - JobMark;
    if (key_faulty(piece_key[p])) begin
      if (r.data !== '0 || r.resp !== RESP_SLVERR) begin
        fail($sformatf("piece %0d of faulty key %0d: RRESP %0d, data %h, want SLVERR with zero data", p,
                       piece_key[p], r.resp, r.data));
      end
      return;
    end
    if (job < 0 || job >= njobs || r.data !== job_pattern(job, k) || r.resp !== RESP_OKAY) begin
      fail($sformatf("piece %0d (key %0d window %0d beat %0d): RRESP %0d, data %h is no decoded beat", p,
                     piece_key[p], piece_window[p], k, r.resp, r.data));
      return;
    end
    if (job_key[job] != piece_key[p] || job_window[job] != piece_window[p]) begin
      fail($sformatf("piece %0d (key %0d window %0d) served by job %0d of key %0d window %0d", p, piece_key[p],
                     piece_window[p], job, job_key[job], job_window[job]));
    end
    if ((piece_mask[p] & ~job_mask[job]) != '0) begin
      fail($sformatf("piece %0d (mask %h) served by job %0d (mask %h)", p, piece_mask[p], job, job_mask[job]));
    end
    if (job_version[job] != piece_version[p]) begin
      fail($sformatf("piece %0d of key %0d issued at version %0d served by job %0d of version %0d", p,
                     piece_key[p], piece_version[p], job, job_version[job]));
    end
    if (piece_job[p] >= 0 && piece_job[p] != job) begin
      fail($sformatf("piece %0d served by jobs %0d and %0d", p, piece_job[p], job));
    end
    piece_job[p] = job;
  endtask

  task automatic check_r_beat();
    int burst;
    int beat;
    int p;
    bit want_last;
    if (!in_burst) begin
      if (id_head[r.id] == id_tail[r.id]) begin
        fail($sformatf("R beat on ID %0d with no burst outstanding", r.id));
        return;
      end
      burst = id_ring[r.id][id_head[r.id]%1024];
      if (burst_taken[burst] != burst_pieces[burst] && burst != oldest) begin
        fail($sformatf("burst %0d started with %0d of %0d pieces taken and not oldest (%0d)", burst,
                       burst_taken[burst], burst_pieces[burst], oldest));
      end
      in_burst = 1'b1;
      check_burst = burst;
      check_beat = 0;
    end else if (r.id != SLV_ID_W'(burst_id[check_burst])) begin
      fail($sformatf("ID %0d interleaved into burst %0d of ID %0d", r.id, check_burst, burst_id[check_burst]));
      return;
    end
    burst = check_burst;
    beat = burst_first_beat[burst] + check_beat;
    p = beat_piece[beat];
    want_last = (check_beat == burst_beats[burst] - 1);
    if (piece_kind[p] == KindErr) begin
      if (r.data !== '0 || r.resp !== RESP_SLVERR) fail($sformatf("error burst %0d beat %0d: data or resp", burst,
                                                                  check_beat));
    end else if (piece_kind[p] == KindPt) begin
      if (r.data !== pt_pattern(beat_pt[beat]) || r.resp !== pt_resp(beat_pt[beat])) begin
        fail($sformatf("pass-through burst %0d beat %0d: want beat %0d of memory", burst, check_beat, beat_pt[beat]));
      end
    end else begin
      check_surface_beat(p, beat_row[beat]);
    end
    if (r.last !== want_last) fail($sformatf("burst %0d beat %0d: RLAST wrong", burst, check_beat));
    if (beat == burst_first_beat[burst] + burst_beats[burst] - 1 ||
        beat_piece[beat+1] != p) begin
      if (piece_kind[p] == KindSurf) key_open[piece_key[p]]--;
    end
    check_beat++;
    if (want_last) begin
      burst_done[burst] = 1'b1;
      id_head[burst_id[burst]]++;
      in_burst = 1'b0;
      return_order[returned] = burst;
      returned++;
      while (oldest < nbursts && burst_done[oldest]) oldest++;
    end
  endtask

  // CYCLE PROCESS
  // Handshakes are observed with the values before the edge, and new inputs are driven with non-blocking
  // assignments.
  always @(posedge clk) begin
    int key;
    int slot;
    int k;
    logic [NUM_TILES-1:0] window_tiles;
    skf_piece_t presented_piece;
    if (!rst_n) begin
      piece_valid <= 1'b0;
      lookup_ready <= 1'b0;
      dec_write_valid <= 1'b0;
      pt_r_valid <= 1'b0;
      r_ready <= 1'b0;
      ab_alloc_valid <= 1'b0;
    end else begin
      cycle++;

      // observe
      if (piece_valid && piece_ready) begin
        burst_taken[piece_burst[present]]++;
        piece_accept[present] = cycle;
        if (piece_kind[present] == KindSurf) key_open[piece_key[present]]++;
        present++;
        presenting = 1'b0;
      end
      if (lookup_valid && lookup_ready) begin
        key = key_index(int'(lookup.key.surf), int'(lookup.key.sb));
        slot = int'(lookup.slot);
        if (slot_job[slot] >= 0 && !job_done[slot_job[slot]]) begin
          fail($sformatf("lookup for slot %0d while its job %0d is still being decoded", slot, slot_job[slot]));
        end
        if (lookup.sb_fmt != surf_sb_fmt(int'(lookup.key.surf))) fail("lookup SB format");
        job_slot[njobs] = slot;
        job_key[njobs] = key;
        job_mask[njobs] = lookup.tile_mask;
        job_window[njobs] = window_of_mask(int'(lookup.key.surf), lookup.tile_mask);
        job_version[njobs] = key_version[key];
        job_ready_cycle[njobs] = cycle + rnd(job_delay_max + 1);
        job_cycle[njobs] = cycle;
        job_done[njobs] = 1'b0;
        slot_job[slot] = njobs;
        window_tiles = '0;
        for (int b = 0; b < 8; b++) window_tiles |= beat_tiles(key / NumSb, job_window[njobs], b);
        if (lookup.tile_mask == '0 || (lookup.tile_mask & ~window_tiles) != '0) begin
          fail($sformatf("lookup of key %0d with tile mask %h, not inside one window", key, lookup.tile_mask));
        end
        njobs++;
        lookups_seen++;
        if (verbose) $display("cycle %0d: lookup %0d for slot %0d, key %0d mask %h", cycle, njobs - 1, slot, key,
                              lookup.tile_mask);
        last_lookup_slot = slot;
      end
      if (pt_pop) pt_popped++;
      if (done_expected) begin
        if (!burst_done_valid || burst_done_id != SLV_ID_W'(done_expected_id)) fail("burst_done missing after RLAST");
      end else if (burst_done_valid) begin
        fail("burst_done without RLAST");
      end
      done_expected = 1'b0;
      if (r_valid && r_ready) begin
        if (r.last) begin
          done_expected = 1'b1;
          done_expected_id = int'(r.id);
        end
        check_r_beat();
        idle_cycles = 0;
      end else if (returned < nbursts && r_ready_pct > 0) begin
        idle_cycles++;
        if (idle_cycles > Watchdog) $fatal(1, "FAIL tb_tex_buf watchdog at cycle %0d", cycle);
      end

      // A reader with its job still being decoded keeps war_busy up for its key, once the key has been presented
      // for two cycles.
      war_steady = (war_key_valid && war_key == war_key_seen) ? war_steady + 1 : 0;
      war_key_seen = war_key;
      if (war_key_valid && !war_busy && war_steady >= 2) begin
        key = key_index(int'(war_key.surf), int'(war_key.sb));
        for (int j = job_head; j < njobs; j++) begin
          if (job_key[j] == key && job_cycle[j] + 2 < cycle) begin
            fail($sformatf("war_busy low for key %0d while job %0d of it is being decoded", key, j));
            break;
          end
        end
      end

      if (!manual_writes) write_path_step(sb_range);

      // piece driver: a piece of an SB with a write in flight waits, as the front's hazard check makes it
      if (!presenting && present < npieces) begin
        if (!(piece_kind[present] == KindSurf && key_writing[piece_key[present]]) && !chance(piece_gap_pct)) begin
          presenting = 1'b1;
          if (piece_kind[present] == KindSurf) piece_version[present] = key_version[piece_key[present]];
          if (piece_kind[present] == KindPt) begin
            presented_piece = piece_field[present];
            pt_presented += int'(presented_piece.beats);
          end
        end
      end
      piece_valid <= presenting;
      piece <= piece_field[present];

      // header cache
      lookup_ready <= chance(lookup_ready_pct);

      // decoder: jobs in order, the masked beats of each
      dec_write_valid <= 1'b0;
      if (job_head < njobs && !dec_hold && job_ready_cycle[job_head] <= cycle && !chance(dec_gap_pct)) begin
        key = job_key[job_head];
        while (job_beat < 8 && (beat_tiles(key / NumSb, job_window[job_head], job_beat) & job_mask[job_head]) == '0) begin
          job_beat++;
        end
        k = job_beat;
        job_beat++;
        while (job_beat < 8 && (beat_tiles(key / NumSb, job_window[job_head], job_beat) & job_mask[job_head]) == '0) begin
          job_beat++;
        end
        dec_write_valid <= 1'b1;
        dec_write.to_ab <= 1'b0;
        dec_write.dest <= DEST_IDX_W'(job_slot[job_head]);
        dec_write.beat <= BEAT_W'(8 * job_window[job_head] + k);
        dec_write.last <= (job_beat == 8);
        dec_write.err <= key_faulty(key);
        dec_write.data <= key_faulty(key) ? '0 : job_pattern(job_head, k);
        if (job_beat == 8) begin
          job_done[job_head] = 1'b1;
          job_beat = 0;
          job_head++;
        end
      end

      // pass-through data within the queue credit
      pt_r_valid <= 1'b0;
      if (pt_fed < pt_presented && pt_fed - pt_popped < PtDepth && chance(60)) begin
        pt_r_valid <= 1'b1;
        pt_r.id <= mst_id(ID_PT, TEX_PT_READ_INDEX);
        pt_r.data <= pt_pattern(pt_fed);
        pt_r.resp <= pt_resp(pt_fed);
        pt_r.last <= 1'b0;
        pt_fed++;
      end

      r_ready <= chance(r_ready_pct);
    end
  end

  // PHASES
  task automatic run_random(input string name, input int bursts);
    int start_cycle;
    int goal;
    goal = nbursts + bursts;
    start_cycle = cycle;
    while (returned < goal || war_owner >= 0) begin
      while (nbursts < goal && npieces - present < 40) gen_burst();
      @(posedge clk);
      if (cycle - start_cycle > 400000) $fatal(1, "FAIL tb_tex_buf phase %s timeout", name);
    end
    $display("phase %s: %0d bursts returned, %0d lookups, cycle %0d", name, returned, lookups_seen, cycle);
  endtask

  task automatic settle();
    int start_cycle;
    start_cycle = cycle;
    while (returned < nbursts || present < npieces || job_head != njobs) begin
      @(posedge clk);
      if (cycle - start_cycle > 20000) $fatal(1, "FAIL tb_tex_buf settle timeout at cycle %0d", cycle);
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_idle();
    writes_on = 1'b0;
    while (war_owner >= 0 || write_phase[0] != 0 || write_phase[1] != 0 || write_phase[2] != 0 ||
           write_phase[3] != 0 || job_head != njobs || returned < nbursts) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle after traffic");
  endtask

  // One surface burst with nothing else open, and the lookups it made.
  task automatic read_expect(input string what, input int id, input int surf, input int sb, input int start,
                             input int count, input int lookups);
    int lookups_before;
    lookups_before = lookups_seen;
    surface_burst(id, surf, sb, start, count, 0, 5);
    settle();
    if (lookups_seen - lookups_before != lookups) begin
      fail($sformatf("%s: %0d lookups, want %0d", what, lookups_seen - lookups_before, lookups));
    end
  endtask

  task automatic flush_all(input logic [NUM_SURF-1:0] mask);
    flush_mask <= mask;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic write_alloc(input int buffer, input int key);
    ab_alloc_valid <= 1'b1;
    ab_alloc.ab <= AB_IDX_W'(buffer);
    ab_alloc.key <= make_key(key);
    ab_alloc.sb_fmt <= surf_sb_fmt(key / NumSb);
    ab_busy[buffer] <= 1'b1;
    ab_key[buffer] <= make_key(key);
    @(posedge clk);
    ab_alloc_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write_end(input int buffer);
    ab_busy[buffer] <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // DIRECTED: HITS BY MASK
  // RGBA8 window 0 of SB 3 holds tiles 0 to 3, two beats each.
  task automatic test_hits();
    read_expect("tiles 0 and 1", 1, 2, 3, 0, 4, 1);
    read_expect("tiles 0 and 1 again", 2, 2, 3, 1, 2, 0);
    read_expect("tiles 2 and 3", 3, 2, 3, 4, 4, 1);
    read_expect("tiles 1 and 2 over two slots", 4, 2, 3, 2, 4, 1);
    read_expect("tile 1 in three slots", 5, 2, 3, 3, 1, 0);
    read_expect("window 1", 6, 2, 3, 8, 2, 1);
    read_expect("window 1 again", 6, 2, 3, 8, 2, 0);
    read_expect("other SB", 7, 2, 4, 0, 2, 1);
    read_expect("other surface", 8, 3, 3, 0, 2, 1);
    read_expect("R8 window, half", 9, 0, 3, 0, 4, 1);
    read_expect("R8 window, inside", 9, 0, 3, 1, 2, 0);
    read_expect("R8 window, whole", 9, 0, 3, 0, 8, 1);
    read_expect("faulty SB", 10, 2, 7, 0, 2, 1);
    read_expect("faulty SB again", 10, 2, 7, 0, 2, 1);
    $display("directed hits by mask done, cycle %0d", cycle);
  endtask

  // DIRECTED: STALE SLOTS
  task automatic test_stale();
    int x;
    int lookups_before;
    x = key_index(2, 5);
    read_expect("X window 0", 1, 2, 5, 0, 2, 1);
    read_expect("X window 1", 2, 2, 5, 8, 2, 1);
    read_expect("Y window 0", 3, 2, 6, 0, 2, 1);
    write_alloc(0, x);
    write_end(0);
    read_expect("X window 0 after a write allocation", 1, 2, 5, 0, 2, 1);
    read_expect("X window 1 after a write allocation", 2, 2, 5, 8, 2, 1);
    read_expect("Y window 0 after a write of X", 3, 2, 6, 0, 2, 0);
    read_expect("X window 0 once more", 1, 2, 5, 0, 2, 0);

    // slots allocated while the write is in flight start stale
    write_alloc(1, x);
    read_expect("X window 2 with a write in flight", 4, 2, 5, 16, 2, 1);
    read_expect("X window 2 again with the write in flight", 4, 2, 5, 16, 2, 1);
    ab_busy[1] <= 1'b0;
    ce_valid[0] <= 1'b1;
    ce_key[0] <= make_key(x);
    repeat (2) @(posedge clk);
    read_expect("X window 3 while the commit runs", 5, 2, 5, 24, 2, 1);
    read_expect("X window 3 again while the commit runs", 5, 2, 5, 24, 2, 1);
    ce_valid[0] <= 1'b0;
    repeat (2) @(posedge clk);
    read_expect("X window 2 after the write", 4, 2, 5, 16, 2, 1);
    read_expect("X window 2 hit after the write", 4, 2, 5, 16, 2, 0);

    // a piece attached before the write allocation is still served by its slot
    r_ready_pct = 0;
    lookups_before = lookups_seen;
    surface_burst(6, 2, 6, 0, 2, 0, 5);
    repeat (20) @(posedge clk);
    write_alloc(0, key_index(2, 6));
    write_end(0);
    r_ready_pct = 70;
    settle();
    if (lookups_seen != lookups_before) fail("attached piece of a slot made stale looked its window up again");
    read_expect("Y window 0 after its write", 3, 2, 6, 0, 2, 1);
    $display("directed stale slots done, cycle %0d", cycle);
  endtask

  // DIRECTED: LEAST RECENTLY USED
  // 32 windows of RGBA16F fill every slot in order, window 0 is used again, and a new window must take the slot of
  // window 1. A miss on window 1 must then take the slot of window 2.
  int fill_slot[NumSlot];

  task automatic test_lru();
    flush_all('1);
    for (int w = 0; w < NumSlot; w++) begin
      read_expect($sformatf("fill %0d", w), w % 16, 3, 10 + w / 8, 8 * (w % 8), 1, 1);
      fill_slot[w] = last_lookup_slot;
      for (int v = 0; v < w; v++) begin
        if (fill_slot[v] == fill_slot[w]) fail($sformatf("fill %0d takes slot %0d of fill %0d", w, fill_slot[w], v));
      end
    end
    read_expect("window 0 used again", 1, 3, 10, 0, 1, 0);
    read_expect("new window", 2, 3, 14, 0, 1, 1);
    if (last_lookup_slot != fill_slot[1]) begin
      fail($sformatf("new window took slot %0d, want slot %0d of the least recently used window", last_lookup_slot,
                     fill_slot[1]));
    end
    read_expect("window 0 still held", 3, 3, 10, 0, 1, 0);
    read_expect("window 1 evicted", 4, 3, 10, 8, 1, 1);
    if (last_lookup_slot != fill_slot[2]) begin
      fail($sformatf("window 1 took slot %0d, want slot %0d of the least recently used window", last_lookup_slot,
                     fill_slot[2]));
    end
    read_expect("window 3 still held", 5, 3, 10, 24, 1, 0);
    $display("directed LRU done, cycle %0d", cycle);
  endtask

  // DIRECTED: FLUSH
  task automatic test_flush();
    read_expect("surface 1 window", 1, 1, 2, 0, 2, 1);
    read_expect("surface 2 window", 2, 2, 2, 0, 2, 1);
    flush_all(NUM_SURF'(1) << 1);
    read_expect("surface 1 window after its flush", 1, 1, 2, 0, 2, 1);
    read_expect("surface 2 window after the flush of surface 1", 2, 2, 2, 0, 2, 0);
    $display("directed flush done, cycle %0d", cycle);
  endtask

  // DIRECTED: FULL BUFFER
  // With RREADY low, 32 window pieces take every slot in piece order: four 2 KB bursts of eight windows each, or
  // 32 one-window bursts on 16 IDs. A piece leaves its slot once its last beat is read into the output stage, so
  // that stage can free the slots of pieces of up to three beats. Two more windows may then be looked up, each only
  // into a slot whose beats had all left the RAM, and every burst returns in order per ID once RREADY rises.
  task automatic test_full(input bit one_window);
    int first_job;
    int first_piece;
    int first_burst;
    int first_return;
    int held_jobs;
    int fill;
    int fill_burst;
    int beats;
    bit drained;
    string name;
    name = one_window ? "32 bursts" : "four bursts";
    flush_all('1);
    r_ready_pct = 0;
    first_job = njobs;
    first_piece = npieces;
    first_burst = nbursts;
    for (int w = 0; w < NumSlot; w++) begin
      if (one_window) surface_burst(w % 16, 3, 20 + w / 8, 8 * (w % 8), 2, 0, 5);
      else if (w % 8 == 0) surface_burst(w / 8, 3, 20 + w / 8, 0, 64, 0, 5);
    end
    repeat (400) @(posedge clk);
    if (njobs - first_job < NumSlot) begin
      fail($sformatf("%s: %0d lookups and %0d pieces taken for 32 new windows with RREADY low", name,
                     njobs - first_job, present - first_piece));
    end
    for (int j = first_job; j < first_job + NumSlot && j < njobs; j++) begin
      if (job_key[j] != key_index(3, 20 + (j - first_job) / 8) || job_window[j] != (j - first_job) % 8) begin
        fail($sformatf("lookup %0d of the fill is key %0d window %0d, not in piece order", j - first_job, job_key[j],
                       job_window[j]));
      end
      for (int i = first_job; i < j; i++) if (job_slot[i] == job_slot[j]) fail("two fills in one slot");
    end
    surface_burst(3, 3, 24, 0, 2, 0, 5);
    surface_burst(4, 3, 24, 8, 2, 0, 5);
    repeat (200) @(posedge clk);
    held_jobs = njobs - first_job;
    first_return = returned;
    r_ready_pct = 60;
    settle();
    if (njobs - first_job != NumSlot + 2) fail("lookups missing once slots freed");

    // The beats in the output stage are the first to return once RREADY rises.
    for (int j = first_job + NumSlot; j < first_job + held_jobs; j++) begin
      fill = -1;
      for (int i = first_job; i < first_job + NumSlot; i++) if (job_slot[i] == job_slot[j]) fill = i - first_job;
      if (fill < 0) begin
        fail($sformatf("%s: window %0d looked up into slot %0d, which no fill held", name, j - first_job,
                       job_slot[j]));
        continue;
      end
      fill_burst = first_burst + (one_window ? fill : fill / 8);
      drained = 1'b0;
      beats = 0;
      for (int k = first_return; k < returned && beats < OutputBeats; k++) begin
        beats += burst_beats[return_order[k]];
        if (beats <= OutputBeats && return_order[k] == fill_burst) drained = 1'b1;
      end
      if (!drained) begin
        fail($sformatf("%s: window %0d took slot %0d with RREADY low while beats of fill %0d were in the RAM", name,
                       j - first_job, job_slot[j], fill));
      end
    end
    $display("directed full buffer (%s) done, %0d windows looked up with RREADY low, cycle %0d", name, held_jobs,
             cycle);
  endtask

  // DIRECTED: WRITE AFTER READ
  task automatic test_war();
    int x;
    int y;
    x = key_index(2, 9);
    y = key_index(2, 10);
    dec_hold = 1'b1;
    r_ready_pct = 0;
    surface_burst(1, 2, 9, 8, 2, 0, 5);
    repeat (40) @(posedge clk);
    war_key <= make_key(x);
    war_key_valid <= 1'b1;
    repeat (4) @(posedge clk);
    if (!war_busy) fail("war_busy low with the fetch of a reader of X open");
    war_key <= make_key(y);
    repeat (4) @(posedge clk);
    if (war_busy) fail("war_busy high for an SB with no reader");
    war_key <= make_key(x);
    dec_hold = 1'b0;
    repeat (40) @(posedge clk);
    if (job_head != njobs) fail("decoder stand-in did not finish");
    if (war_busy) fail("war_busy high after the reader's fetch ended, its R beats held");
    war_key_valid <= 1'b0;
    r_ready_pct = 70;
    settle();
    $display("directed write after read done, cycle %0d", cycle);
  endtask

  initial begin
    verbose = $test$plusargs("verbose");
    failures = 0;
    cycle = 0;
    nbursts = 0;
    npieces = 0;
    nbeats = 0;
    pt_generated = 0;
    present = 0;
    presenting = 1'b0;
    njobs = 0;
    job_head = 0;
    job_beat = 0;
    dec_hold = 1'b0;
    pt_fed = 0;
    pt_popped = 0;
    pt_presented = 0;
    war_owner = -1;
    war_steady = 0;
    war_key_seen = '0;
    in_burst = 1'b0;
    oldest = 0;
    returned = 0;
    lookups_seen = 0;
    last_lookup_slot = -1;
    done_expected = 1'b0;
    idle_cycles = 0;
    manual_writes = 1'b1;
    writes_on = 1'b0;
    sb_range = 8;
    for (int s = 0; s < NumSlot; s++) slot_job[s] = -1;
    for (int id = 0; id < 16; id++) begin
      id_head[id] = 0;
      id_tail[id] = 0;
    end
    for (int key = 0; key < NumKeys; key++) begin
      key_version[key] = 0;
      key_in_war[key] = 1'b0;
      key_writing[key] = 1'b0;
      key_open[key] = 0;
    end
    for (int buffer = 0; buffer < NumAb; buffer++) write_phase[buffer] = 0;
    flush = 1'b0;
    flush_mask = '0;
    ab_busy = '0;
    ab_key = '0;
    ab_alloc = '0;
    ab_alloc_valid = 1'b0;
    ce_valid = '0;
    ce_key = '0;
    war_key = '0;
    war_key_valid = 1'b0;
    piece = '0;
    dec_write = '0;
    pt_r = '0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");

    r_ready_pct = 70;
    piece_gap_pct = 0;
    lookup_ready_pct = 100;
    dec_gap_pct = 0;
    job_delay_max = 4;
    test_hits();
    test_stale();
    test_lru();
    test_flush();
    test_full(1'b0);
    test_full(1'b1);
    test_war();

    manual_writes = 1'b0;
    writes_on = 1'b1;
    r_ready_pct = 70;
    piece_gap_pct = 20;
    lookup_ready_pct = 80;
    dec_gap_pct = 20;
    job_delay_max = 30;
    run_random("mixed", 3000);

    r_ready_pct = 40;
    piece_gap_pct = 0;
    lookup_ready_pct = 60;
    dec_gap_pct = 40;
    sb_range = 40;
    run_random("misses under backpressure", 1500);

    wait_idle();
    if (failures != 0) $fatal(1, "FAIL tb_tex_buf %0d errors", failures);
    $display("PASS tb_tex_buf");
    $finish;
  end

endmodule
