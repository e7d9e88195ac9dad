// Unit testbench of skf_rd_buf with stand-in read front, header cache, decoder and write path.
`timescale 1ns / 1ps
module tb_rd_buf;
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam int PtDepth = cfg_field(Cfg, CfgPtRetBeats);
  localparam int PartBeats = cfg_field(Cfg, CfgPtPartBeats);
  localparam int PtRing = 4096;
  localparam int NumSurfUsed = 4;
  localparam int NumSb = 64;
  localparam int NumKeys = NumSurfUsed * NumSb;
  localparam int MaxBursts = 8192;
  localparam int MaxPieces = 32768;
  localparam int MaxBeats = 262144;
  localparam int MaxJobs = 16384;
  localparam int Watchdog = 4000;
  localparam int AppendDelays = 48;
  localparam int RefetchKeys = 8;  // SBs read once with a decoder error and once more

  `define SKF_READ_BUFFER skf_rd_buf
  `include "dv/unit/tb_read_buffer.svh"
  `undef SKF_READ_BUFFER

  // RANDOM NUMBERS
  integer seed = 32'h5eed_0001;
  `include "dv/unit/tb_random.svh"

  // REFERENCE PATTERNS
  // The SBs of surface 1 are the size of RG8.
  function automatic int sb_bytes(input int surf);
    case (surf)
      0: return 256;
      1: return 512;
      2: return 1024;
      default: return 2048;
    endcase
  endfunction

  function automatic bit key_faulty(input int key);
    return (key % 9) == 4;
  endfunction

  function automatic logic [DATA_W-1:0] slot_pattern(input int key, input int version,
                                                     input int row);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < 8; word++) begin
      data[32*word+:32] = (key * 32'h9E37_79B1) ^ (version * 32'h85EB_CA6B) ^
          (row * 32'hC2B2_AE35) ^ (word * 32'h27D4_EB2F) ^ 32'h5BD1_E995;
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
  // 0 mixed, 1 slot pressure, 2 short reads, 3 scan, 4 to 6 pass-through, 7 append, 8 read after
  // an error
  int mode;
  int bursts_goal;
  int r_ready_pct;
  int piece_gap_pct;
  int lookup_ready_pct;
  int dec_gap_pct;
  int job_delay_max;
  bit writes_on;
  int scan_sb;
  int append_first;  // first burst of the append sweep
  int refetch_first;  // first burst of the reads after an error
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
  int piece_version[MaxPieces];
  skf_piece_t piece_field[MaxPieces];
  int piece_delay[MaxPieces];  // cycles to hold a piece after the previous one is taken
  bit piece_fault[MaxPieces];  // served by a decoder job that ends in error
  int beat_piece[MaxBeats];
  int beat_row[MaxBeats];
  int beat_pt[MaxBeats];
  int id_ring[16][1024];
  int id_head[16];
  int id_tail[16];
  int key_version[NumKeys];
  bit key_in_war[NumKeys];
  bit key_writing[NumKeys];
  bit key_fault_next[NumKeys];  // the next decoder job of the key ends in error

  function automatic int key_index(input int surf, input int sb);
    return surf * NumSb + sb;
  endfunction

  function automatic int pick_id();
    if (mode == 3 || mode == 5) return 0;
    if (mode == 4) return nbursts % 4;
    if (mode == 6) return chance(60) ? 0 : 1 + rnd(3);
    if (chance(30)) return rnd(3);
    return rnd(16);
  endfunction

  function automatic skf_key_t make_key(input int key);
    skf_key_t value;
    value.surf = SURF_W'(key / NumSb);
    value.sb   = SB_IDX_W'(key % NumSb);
    return value;
  endfunction

  task automatic add_piece(input int burst, input int kind, input int surf, input int sb,
                           input int offset, input int size, input int wrap_mask);
    skf_piece_t fields;
    fields                 = '0;
    fields.id              = SLV_ID_W'(burst_id[burst]);
    fields.key.surf        = SURF_W'(surf);
    fields.key.sb          = SB_IDX_W'(sb);
    fields.sb_fmt          = surf_sb_fmt(surf);
    fields.pt              = (kind == KindPt);
    fields.err             = (kind == KindErr);
    fields.offset          = SB_OFS_W'(offset);
    fields.size            = 3'(size);
    fields.wrap_mask       = SB_OFS_W'(wrap_mask);
    fields.beats           = '0;
    fields.burst_first     = (npieces == burst_first_piece[burst]);
    piece_field[npieces]   = fields;
    piece_burst[npieces]   = burst;
    piece_kind[npieces]    = kind;
    piece_key[npieces]     = key_index(surf, sb);
    piece_version[npieces] = -1;
    piece_delay[npieces]   = 0;
    piece_fault[npieces]   = 1'b0;
    npieces++;
  endtask

  task automatic add_beat(input int row, input int pt_number);
    skf_piece_t fields;
    beat_piece[nbeats] = npieces - 1;
    beat_row[nbeats] = row;
    beat_pt[nbeats] = pt_number;
    fields = piece_field[npieces-1];
    fields.beats = fields.beats + 1'b1;
    piece_field[npieces-1] = fields;
    nbeats++;
  endtask

  // Beat addresses follow the AXI rules from the burst address alone; pieces are cut wherever
  // the SB changes, except that a WRAP inside one SB stays one piece with its wrap mask.
  task automatic gen_surface_burst(input int burst);
    int surf;
    int sb_size;
    int span;
    int size;
    int step;
    int beats;
    int addr;
    int aligned;
    int container;
    int base;
    int beat_addr;
    int last_sb;
    bit wrap;
    bit one_piece;
    if (mode == 1) surf = chance(70) ? 0 : 1;
    else if (mode == 2) surf = 3;
    else if (mode == 3) surf = 2;
    else surf = rnd(NumSurfUsed);
    sb_size = sb_bytes(surf);
    span = (mode == 3) ? NumSb * sb_size : 16 * sb_size;
    wrap = (mode == 0 || mode == 2) && chance(25);
    size = chance(60) ? 5 : rnd(6);
    if (mode == 3) size = 5;
    step = 1 << size;
    one_piece = 1'b0;
    if (wrap) begin
      beats = 2 << rnd(4);
      container = beats * step;
      addr = rnd(span) & ~(step - 1);
      base = addr & ~(container - 1);
      one_piece = (container <= sb_size);
    end else begin
      if (mode == 3) begin
        addr = (16 + scan_sb) * sb_size;
        scan_sb = (scan_sb + 1) % (NumSb - 16);
        beats = sb_size / 32;
      end else if (mode == 2) begin
        addr  = rnd(span);
        beats = 1 + rnd(2);
      end else begin
        addr  = rnd(span);
        beats = 1 + rnd((mode == 1) ? 128 : 48);
      end
      aligned = addr & ~(step - 1);
      if (aligned + beats * step > span) beats = (span - aligned) / step;
      if (beats < 1) beats = 1;
    end
    burst_beats[burst] = beats;
    last_sb = -1;
    for (int index = 0; index < beats; index++) begin
      if (wrap) beat_addr = base + ((addr - base + index * step) % container);
      else beat_addr = (index == 0) ? addr : aligned + index * step;
      if (index == 0 || (!one_piece && (beat_addr / sb_size != last_sb))) begin
        add_piece(burst, KindSurf, surf, beat_addr / sb_size, beat_addr % sb_size, size,
                  one_piece ? container - 1 : (1 << SB_OFS_W) - 1);
      end
      last_sb = beat_addr / sb_size;
      add_beat((beat_addr % sb_size) / 32, 0);
    end
  endtask

  // Append bursts cross one or two SB boundaries, and every piece after the first is held for a
  // delay that steps by one cycle from burst to burst. Some piece then arrives in exactly the cycle
  // in which the previous piece issues its last beat. The variants keep their SBs in the slots,
  // put a faulty SB second, cross two boundaries, or use fresh SBs that need a lookup.
  task automatic gen_append_burst(input int burst);
    int step;
    int delay;
    int surf;
    int first_sb;
    int first_beats;
    int last_beats;
    int pieces;
    int rows;
    int start_row;
    int end_row;
    step  = burst - append_first;
    delay = step % AppendDelays;
    case ((step / AppendDelays) % 4)
      0: begin
        surf = 2;
        first_sb = 5;
        first_beats = 1;
        last_beats = 2;
        pieces = 2;
      end
      1: begin
        surf = 2;
        first_sb = 1;
        first_beats = 3;
        last_beats = 1;
        pieces = 2;
      end
      2: begin
        surf = 0;
        first_sb = 20;
        first_beats = 2;
        last_beats = 4;
        pieces = 3;
      end
      default: begin
        surf = 1;
        first_sb = 16 + (2 * step) % 48;
        first_beats = 2;
        last_beats = 2;
        pieces = 2;
      end
    endcase
    rows = sb_bytes(surf) / 32;
    for (int index = 0; index < pieces; index++) begin
      start_row = (index == 0) ? rows - first_beats : 0;
      end_row   = (index == pieces - 1) ? last_beats : rows;
      add_piece(burst, KindSurf, surf, first_sb + index, 32 * start_row, 5, (1 << SB_OFS_W) - 1);
      if (index > 0) piece_delay[npieces-1] = delay;
      for (int row = start_row; row < end_row; row++) add_beat(row, 0);
    end
    burst_beats[burst] = nbeats - burst_first_beat[burst];
  endtask

  // Each SB is read twice, the second time only after the first read has returned. The decoder
  // job of the first read ends in error, so that read gets SLVERR, and its slot must take no hit:
  // the second read looks the SB up again and gets the image. The SBs are not faulty ones, and
  // every other SB is read whole, the rest in one to three rows from the start.
  task automatic gen_refetch_burst(input int burst);
    int pair;
    int surf;
    int sb;
    int rows;
    pair = (burst - refetch_first) / 2;
    surf = pair % NumSurfUsed;
    sb   = 40 + pair;
    if (key_faulty(key_index(surf, sb))) sb++;
    rows = (pair % 2 == 0) ? sb_bytes(surf) / 32 : 1 + pair % 3;
    add_piece(burst, KindSurf, surf, sb, 0, 5, (1 << SB_OFS_W) - 1);
    if ((burst - refetch_first) % 2 == 0) begin
      piece_fault[npieces-1] = 1'b1;
      key_fault_next[key_index(surf, sb)] = 1'b1;
    end
    for (int row = 0; row < rows; row++) add_beat(row, 0);
    burst_beats[burst] = rows;
  endtask

  task automatic gen_burst();
    skf_piece_t fields;
    int burst;
    int kind;
    int beats;
    int id;
    burst = nbursts;
    nbursts++;
    id = pick_id();
    burst_id[burst] = id;
    burst_first_beat[burst] = nbeats;
    burst_first_piece[burst] = npieces;
    burst_taken[burst] = 0;
    burst_done[burst] = 1'b0;
    id_ring[id][id_tail[id]%1024] = burst;
    id_tail[id]++;
    kind = rnd(100);
    if (mode >= 7) kind = 99;
    else if (mode == 6) kind = (id == 0) ? 20 : 5;
    else if (mode >= 4) kind = 20;
    else if (mode != 0) kind = 99;
    if (kind < 10) begin
      beats = 1 + rnd(16);
      burst_beats[burst] = beats;
      add_piece(burst, KindErr, 0, 0, 0, 5, (1 << SB_OFS_W) - 1);
      for (int index = 0; index < beats; index++) add_beat(0, 0);
    end else if (kind < 25) begin
      if (mode == 6) beats = 1 + rnd(4);
      else beats = (mode >= 4) ? PartBeats : 1 + rnd(48);
      burst_beats[burst] = beats;
      add_piece(burst, KindPt, 0, 0, 0, 5, (1 << SB_OFS_W) - 1);
      for (int index = 0; index < beats; index++) begin
        add_beat(0, pt_generated);
        pt_generated++;
      end
    end else if (mode == 7) begin
      gen_append_burst(burst);
    end else if (mode == 8) begin
      gen_refetch_burst(burst);
    end else begin
      gen_surface_burst(burst);
    end
    burst_pieces[burst] = npieces - burst_first_piece[burst];
    fields = piece_field[npieces-1];
    fields.burst_last = 1'b1;
    piece_field[npieces-1] = fields;
  endtask

  // PIECE DRIVER
  int present;  // next piece to present
  bit presenting;
  int taken_cycle;  // cycle of the last piece handshake

  // STAND-IN HEADER CACHE AND DECODER
  int job_slot[MaxJobs];
  int job_key[MaxJobs];
  int job_version[MaxJobs];
  int job_ready_cycle[MaxJobs];
  bit job_err[MaxJobs];
  int job_head;
  int job_tail;
  int job_beat;
  int lookups_seen;

  // PASS-THROUGH MEMORY
  int pt_fed;
  int pt_popped;
  int pt_presented;  // pass-through beats of pieces presented so far
  int pt_requested;  // beats asked of memory within the queue credit
  int pt_latency;  // memory latency, 0 for data as soon as the credit allows
  int pt_due[PtRing];  // cycle at which each requested beat returns

  // WRITE PATH MODEL
  `include "dv/unit/tb_write_path.svh"

  // Pieces already taken do not hold back a commit here.
  function automatic bit key_held(input int key);
    return 1'b0;
  endfunction

  // RETURN CHECKER
  bit in_burst;
  int check_burst;
  int check_beat;
  int oldest;
  int returned;
  int r_beats;
  int scan_first_cycle;
  int scan_last_cycle;
  int scan_beats;
  bit done_expected;
  int done_expected_id;

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
    if (failures > 10) $fatal(1, "FAIL tb_rd_buf too many errors");
  endtask

  task automatic check_r_beat();
    int burst;
    int beat;
    int piece_index;
    logic [DATA_W-1:0] want_data;
    logic [1:0] want_resp;
    bit want_last;
    if (!in_burst) begin
      if (id_head[r.id] == id_tail[r.id]) begin
        fail($sformatf("R beat on ID %0d with no burst outstanding", r.id));
        return;
      end
      burst = id_ring[r.id][id_head[r.id]%1024];
      if (burst_taken[burst] != burst_pieces[burst] && burst != oldest) begin
        fail($sformatf(
             "burst %0d started with %0d of %0d pieces taken and not oldest (%0d)",
             burst,
             burst_taken[burst],
             burst_pieces[burst],
             oldest
             ));
      end
      in_burst = 1'b1;
      check_burst = burst;
      check_beat = 0;
    end else if (r.id != SLV_ID_W'(burst_id[check_burst])) begin
      fail($sformatf(
           "ID %0d interleaved into burst %0d of ID %0d", r.id, check_burst, burst_id[check_burst]
           ));
      return;
    end
    burst = check_burst;
    beat = burst_first_beat[burst] + check_beat;
    piece_index = beat_piece[beat];
    want_last = (check_beat == burst_beats[burst] - 1);
    if (piece_kind[piece_index] == KindErr) begin
      want_data = '0;
      want_resp = RESP_SLVERR;
    end else if (piece_kind[piece_index] == KindPt) begin
      want_data = pt_pattern(beat_pt[beat]);
      want_resp = pt_resp(beat_pt[beat]);
    end else if (key_faulty(piece_key[piece_index]) || piece_fault[piece_index]) begin
      want_data = '0;
      want_resp = RESP_SLVERR;
    end else begin
      want_data = slot_pattern(piece_key[piece_index], piece_version[piece_index], beat_row[beat]);
      want_resp = RESP_OKAY;
    end
    if (r.data !== want_data || r.resp !== want_resp) begin
      fail($sformatf(
           "burst %0d beat %0d piece %0d key %0d row %0d version %0d: data or resp",
           burst,
           check_beat,
           piece_index,
           piece_key[piece_index],
           beat_row[beat],
           piece_version[piece_index]
           ));
      for (int version = 0; version < 200; version++) begin
        if (r.data == slot_pattern(piece_key[piece_index], version, beat_row[beat])) begin
          $display("  got version %0d, current %0d, resp %0d", version,
                   key_version[piece_key[piece_index]], r.resp);
        end
      end
    end
    if (r.last !== want_last) fail($sformatf("burst %0d beat %0d: RLAST wrong", burst, check_beat));
    check_beat++;
    if (want_last) begin
      burst_done[burst] = 1'b1;
      id_head[burst_id[burst]]++;
      in_burst = 1'b0;
      returned++;
      while (oldest < nbursts && burst_done[oldest]) oldest++;
    end
  endtask

  task automatic pt_feed();
    pt_r_valid <= 1'b1;
    pt_r.id <= mst_id(ID_PT, PT_READ_INDEX);
    pt_r.data <= pt_pattern(pt_fed);
    pt_r.resp <= pt_resp(pt_fed);
    pt_r.last <= 1'b0;
    pt_fed++;
  endtask

  // CYCLE PROCESS
  // Handshakes are observed with the values before the edge, and new inputs are driven with
  // non-blocking assignments.
  always @(posedge clk) begin
    int key;
    int slot;
    int part;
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
        taken_cycle = cycle;
        present++;
        presenting = 1'b0;
      end
      if (lookup_valid && lookup_ready) begin
        key = key_index(int'(lookup.key.surf), int'(lookup.key.sb));
        job_slot[job_tail%MaxJobs] = int'(lookup.slot);
        job_key[job_tail%MaxJobs] = key;
        job_version[job_tail%MaxJobs] = key_version[key];
        job_ready_cycle[job_tail%MaxJobs] = cycle + rnd(job_delay_max + 1);
        job_err[job_tail%MaxJobs] = key_faulty(key) || key_fault_next[key];
        key_fault_next[key] = 1'b0;
        job_tail++;
        lookups_seen++;
        if (lookup.sb_fmt != surf_sb_fmt(int'(lookup.key.surf))) fail("lookup SB format");
      end
      if (pt_pop) pt_popped++;
      if (done_expected) begin
        if (!burst_done_valid || burst_done_id != SLV_ID_W'(done_expected_id)) begin
          fail("burst_done missing after RLAST");
        end
      end else if (burst_done_valid) begin
        fail("burst_done without RLAST");
      end
      done_expected = 1'b0;
      if (r_valid && r_ready) begin
        r_beats++;
        if (mode >= 3) begin
          if (scan_beats == 0) scan_first_cycle = cycle;
          scan_beats++;
          scan_last_cycle = cycle;
        end
        if (r.last) begin
          done_expected = 1'b1;
          done_expected_id = int'(r.id);
        end
        check_r_beat();
        idle_cycles = 0;
      end else if (returned < nbursts) begin
        idle_cycles++;
        if (idle_cycles > Watchdog) $fatal(1, "FAIL tb_rd_buf watchdog at cycle %0d", cycle);
      end

      write_path_step(16);

      // piece driver
      while (nbursts < bursts_goal && npieces - present < 40) gen_burst();
      // The append sweep starts each burst only once every earlier one has returned, so the slot
      // and return state is the same from one delay to the next. Reads after an error wait in the
      // same way for the read that met it.
      if (!presenting && present < npieces && cycle >= taken_cycle + piece_delay[present] &&
          !(mode >= 7 && present == burst_first_piece[piece_burst[present]] &&
            returned < piece_burst[present])) begin
        if (!(piece_kind[present] == KindSurf && key_in_war[piece_key[present]]) && !chance(
                piece_gap_pct
            )) begin
          presenting = 1'b1;
          if (piece_kind[present] == KindSurf) begin
            piece_version[present] = key_version[piece_key[present]];
          end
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

      // decoder: slot jobs in order, merge beats in the gaps
      dec_write_valid <= 1'b0;
      if (job_head < job_tail && job_ready_cycle[job_head%MaxJobs] <= cycle && !chance(
              dec_gap_pct
          )) begin
        slot = job_slot[job_head%MaxJobs];
        key  = job_key[job_head%MaxJobs];
        dec_write_valid <= 1'b1;
        dec_write.to_ab <= 1'b0;
        dec_write.dest <= DEST_IDX_W'(slot);
        dec_write.beat <= BEAT_W'(job_beat);
        dec_write.last <= (job_beat == sb_bytes(key / NumSb) / 32 - 1);
        dec_write.err <= job_err[job_head%MaxJobs];
        dec_write.data <= job_err[job_head%MaxJobs] ? '0 : slot_pattern(
            key, job_version[job_head%MaxJobs], job_beat
        );
        job_beat++;
        if (job_beat == sb_bytes(key / NumSb) / 32) begin
          job_beat = 0;
          job_head++;
        end
      end else if (chance(10)) begin
        dec_write_valid <= 1'b1;
        dec_write.to_ab <= 1'b1;
        dec_write.dest  <= DEST_IDX_W'(rnd(NumAb));
        dec_write.beat  <= BEAT_W'(rnd(64));
        dec_write.last  <= 1'b0;
        dec_write.err   <= 1'b0;
        dec_write.data  <= '1;
      end

      // pass-through data, within the queue credit
      pt_r_valid <= 1'b0;
      if (pt_latency == 0) begin
        pt_requested = pt_fed;
        if (pt_fed < pt_presented && pt_fed - pt_popped < PtDepth && chance(60)) pt_feed();
      end else begin
        // Parts are requested as the read front would issue them, and their beats come back
        // one a cycle after the memory latency.
        part = pt_presented - pt_requested;
        if (part > PartBeats) part = PartBeats;
        if (part > 0 && PtDepth - (pt_requested - pt_popped) >= part) begin
          for (int index = 0; index < part; index++) begin
            pt_due[(pt_requested+index)%PtRing] = cycle + pt_latency + index;
          end
          pt_requested += part;
        end
        if (pt_fed < pt_requested && pt_due[pt_fed%PtRing] <= cycle) pt_feed();
      end

      r_ready <= chance(r_ready_pct);
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int bursts);
    int start_cycle;
    bursts_goal = nbursts + bursts;
    start_cycle = cycle;
    while (returned < bursts_goal || war_owner >= 0) begin
      @(posedge clk);
      if (cycle - start_cycle > 400000) $fatal(1, "FAIL tb_rd_buf phase %s timeout", name);
    end
    $display("phase %s: %0d bursts returned, %0d lookups, cycle %0d", name, returned, lookups_seen,
             cycle);
  endtask

  task automatic wait_idle();
    writes_on = 1'b0;
    while (war_owner >= 0 || write_phase[0] != 0 || write_phase[1] != 0 || write_phase[2] != 0 ||
           write_phase[3] != 0 || job_head != job_tail) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle after traffic");
  endtask

  initial begin
    int  lookups_before;
    real rate_four;
    real rate_one;
    failures = 0;
    cycle = 0;
    nbursts = 0;
    npieces = 0;
    nbeats = 0;
    pt_generated = 0;
    present = 0;
    presenting = 1'b0;
    taken_cycle = 0;
    append_first = 0;
    refetch_first = 0;
    job_head = 0;
    job_tail = 0;
    job_beat = 0;
    pt_fed = 0;
    pt_popped = 0;
    pt_presented = 0;
    pt_requested = 0;
    pt_latency = 0;
    war_owner = -1;
    in_burst = 1'b0;
    oldest = 0;
    returned = 0;
    r_beats = 0;
    scan_beats = 0;
    scan_sb = 0;
    lookups_seen = 0;
    done_expected = 1'b0;
    idle_cycles = 0;
    bursts_goal = 0;
    for (int id = 0; id < 16; id++) begin
      id_head[id] = 0;
      id_tail[id] = 0;
    end
    for (int key = 0; key < NumKeys; key++) begin
      key_version[key] = 0;
      key_in_war[key] = 1'b0;
      key_writing[key] = 1'b0;
      key_fault_next[key] = 1'b0;
    end
    for (int buffer = 0; buffer < NumAb; buffer++) write_phase[buffer] = 0;
    flush = 1'b0;
    flush_mask = '0;
    ab_busy = '0;
    ab_key = '0;
    ab_alloc = '0;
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

    mode = 0;
    r_ready_pct = 70;
    piece_gap_pct = 20;
    lookup_ready_pct = 80;
    dec_gap_pct = 20;
    job_delay_max = 30;
    writes_on = 1'b1;
    run_phase("mixed", 1500);

    mode = 1;
    r_ready_pct = 60;
    piece_gap_pct = 5;
    lookup_ready_pct = 50;
    dec_gap_pct = 50;
    job_delay_max = 60;
    run_phase("slot pressure", 600);

    mode = 2;
    r_ready_pct = 90;
    piece_gap_pct = 0;
    lookup_ready_pct = 90;
    dec_gap_pct = 60;
    job_delay_max = 10;
    run_phase("short reads", 800);

    wait_idle();
    mode = 3;
    r_ready_pct = 100;
    piece_gap_pct = 0;
    lookup_ready_pct = 100;
    dec_gap_pct = 0;
    job_delay_max = 0;
    run_phase("scan", 200);
    $display("scan: %0d beats in %0d cycles", scan_beats, scan_last_cycle - scan_first_cycle + 1);
    if (scan_beats * 100 < 95 * (scan_last_cycle - scan_first_cycle + 1)) begin
      fail("scan below 95% of one beat a cycle");
    end

    // flush drops cached slots: the scan's last SB must be looked up again
    wait_idle();
    lookups_before = lookups_seen;
    flush_mask <= NUM_SURF'(1) << 2;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    mode = 3;
    scan_sb = (scan_sb + NumSb - 17) % (NumSb - 16);
    run_phase("flush", 1);
    if (lookups_seen != lookups_before + 1) fail("no lookup after flush");

    // pass-through reads against a 60-cycle memory, IDs alternating at every burst and one ID
    wait_idle();
    pt_latency = 60;
    mode = 4;
    scan_beats = 0;
    run_phase("pass-through, four IDs", 400);
    rate_four = real'(scan_beats) / real'(scan_last_cycle - scan_first_cycle + 1);
    wait_idle();
    mode = 5;
    scan_beats = 0;
    run_phase("pass-through, one ID", 400);
    rate_one = real'(scan_beats) / real'(scan_last_cycle - scan_first_cycle + 1);
    $display("MEASURE pt_rate_four_ids %0.4f", rate_four);
    $display("MEASURE pt_rate_one_id %0.4f", rate_one);
    if (rate_one < 0.95) fail("pass-through of one ID below 95% of one beat a cycle");
    if (rate_four < 0.97 * rate_one) fail("pass-through of four IDs more than 3% below one ID");

    // short pass-through bursts of one ID back to back, with error bursts of other IDs arriving
    // while one of them ends
    wait_idle();
    pt_latency = 0;
    mode = 6;
    r_ready_pct = 100;
    piece_gap_pct = 30;
    run_phase("pass-through back to back beside other IDs", 2000);

    // the next piece of a burst arriving before, at and after the last beat of the previous one
    wait_idle();
    mode = 7;
    r_ready_pct = 100;
    piece_gap_pct = 0;
    lookup_ready_pct = 100;
    dec_gap_pct = 0;
    job_delay_max = 0;
    append_first = nbursts;
    run_phase("piece append", 4 * AppendDelays);

    // a slot in error takes no hits, so the next read of its SB is looked up and decoded again
    wait_idle();
    flush_mask <= '1;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    mode = 8;
    refetch_first = nbursts;
    lookups_before = lookups_seen;
    run_phase("read after an error", 2 * RefetchKeys);
    if (lookups_seen != lookups_before + 2 * RefetchKeys) begin
      fail($sformatf(
           "%0d lookups for %0d reads of SBs, half of them after a decoder error",
           lookups_seen - lookups_before,
           2 * RefetchKeys
           ));
    end

    wait_idle();
    if (failures != 0) $fatal(1, "FAIL tb_rd_buf %0d errors", failures);
    $display("PASS tb_rd_buf");
    $finish;
  end

endmodule
