// Unit testbench of skf_hdr_cache: masked body runs and decoder jobs in every body layout.
`timescale 1ns / 1ps
module tb_hdr_cache #(
    parameter bit Texture = 1'b1
);
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = Texture ? tex_cfg(SKF_CFG_DEFAULT) : SKF_CFG_DEFAULT;
  localparam int NumSlot = cfg_field(Cfg, CfgNumSlot);
  localparam int NumMshr = cfg_field(Cfg, CfgNumMshr);
  localparam int NumSurfUsed = 6;
  localparam int SbsPerSurf = 12;
  localparam int NumLookups = 4000;
  localparam int PoolPage = 'h8000;
  localparam int Watchdog = 5000;

  logic clk;
  logic rst_n;

  // DUT PORTS
  skf_desc_t [NUM_SURF-1:0] desc;
  skf_pool_cfg_t pool_cfg;
  skf_hdr_error_t hdr_err;
  logic hdr_err_valid;
  logic rd_err;
  logic idle;
  skf_lookup_t lookup;
  logic lookup_valid;
  logic lookup_ready;
  skf_axi_mst_ax_t hdr_ar;
  logic hdr_ar_valid;
  logic hdr_ar_ready;
  skf_axi_mst_r_t hdr_r;
  logic hdr_r_valid;
  skf_axi_mst_ax_t body_ar;
  logic body_ar_valid;
  logic body_ar_ready;
  skf_dec_job_t job;
  logic job_valid;
  logic job_ready;
  logic body_pop;
  logic dec_beat;
  logic [7:0] fetch_lead;

  skf_hdr_cache #(
      .Cfg    (Cfg),
      .Texture(Texture)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .desc_i            (desc),
      .pool_cfg_i        (pool_cfg),
      .fetch_lead_i      (fetch_lead),
      .flush_i           (1'b0),
      .flush_mask_i      ('0),
      .hdr_err_o         (hdr_err),
      .hdr_err_valid_o   (hdr_err_valid),
      .rd_err_o          (rd_err),
      .idle_o            (idle),
      .lookup_i          (lookup),
      .lookup_valid_i    (lookup_valid),
      .lookup_ready_o    (lookup_ready),
      .merge_req_i       ('0),
      .merge_req_valid_i (1'b0),
      .merge_req_ready_o (),
      .hdr_ar_o          (hdr_ar),
      .hdr_ar_valid_o    (hdr_ar_valid),
      .hdr_ar_ready_i    (hdr_ar_ready),
      .hdr_r_i           (hdr_r),
      .hdr_r_valid_i     (hdr_r_valid),
      .body_ar_o         (body_ar),
      .body_ar_valid_o   (body_ar_valid),
      .body_ar_ready_i   (body_ar_ready),
      .job_o             (job),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready),
      .body_pop_i        (body_pop),
      .dec_beat_i        (dec_beat),
      .hdr_update_i      ('0),
      .hdr_update_valid_i(1'b0)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  integer seed = 32'h5eed_0007;
  `include "dv/unit/tb_random.svh"

  // SURFACES
  // Surface 0: RGBA8 in two regions, 1: RGBA8 in three, 2: R8 in three, 3: RGBA16F in three,
  // 4: RG8 in two, 5: RGBA8 compacted into the pool.
  function automatic skf_fmt_e surf_format(input int surf);
    case (surf)
      2: return FMT_R8;
      3: return FMT_RGBA16F;
      4: return FMT_RG8;
      default: return FMT_RGBA8;
    endcase
  endfunction

  function automatic int tile_bytes(input int surf);
    case (surf)
      2: return 16;
      3: return 128;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic bit three_regions(input int surf);
    return surf == 1 || surf == 2 || surf == 3;
  endfunction

  function automatic int hdr_page(input int surf);
    return 'h100 * (surf + 1);
  endfunction

  function automatic int body_page(input int surf);
    return 'h1000 * (surf + 1);
  endfunction

  // HEADERS IN MEMORY
  skf_hdr_t hdr_mem[NumSurfUsed][SbsPerSurf];
  int len_mem[NumSurfUsed][SbsPerSurf][NUM_TILES];
  int region_mem[NumSurfUsed][SbsPerSurf];
  logic [NUM_TILES-1:0] delta_mem[NumSurfUsed][SbsPerSurf];
  int kind_mem[NumSurfUsed][SbsPerSurf];  // 0 compressed, 1 solid, 2 corrupt
  int block_mem[NumSurfUsed][SbsPerSurf];  // pool block offset in beats

  localparam int KindComp = 0;
  localparam int KindSolid = 1;
  localparam int KindCorrupt = 2;

  localparam int ClassBeats[10] = '{2, 4, 6, 8, 12, 16, 24, 32, 48, 64};

  function automatic int class_of(input int beats);
    for (int index = 0; index < 10; index++) if (beats <= ClassBeats[index]) return index;
    return 9;
  endfunction

  task automatic make_header(input int surf, input int sb);
    skf_hdr_t hdr;
    logic [NUM_TILES-1:0] delta;
    logic [NUM_TILES-1:0] raw;
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    int t;
    int region;
    int total;
    int kind;
    t = tile_bytes(surf);
    kind = chance(85) ? KindComp : (chance(60) ? KindSolid : KindCorrupt);
    hdr = '0;
    hdr.format = 3'(surf_format(surf));
    hdr.mode = (kind == KindSolid) ? MODE_SOLID : MODE_COMP;
    hdr.layout = three_regions(surf);
    hdr.compact = (surf == 5);
    hdr.colour = {32'h0, $random(seed)};
    delta = '0;
    raw = '0;
    total = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      len_mem[surf][sb][tile] = chance(20) ? t : 1 + rnd(t);
      lengths[tile] = LEN_W'(len_mem[surf][sb][tile]);
      total += len_mem[surf][sb][tile];
      if (three_regions(surf)) begin
        delta[tile] = chance(50);
        raw[tile]   = (len_mem[surf][sb][tile] == t) && chance(50);
      end
    end
    // long runs of one region as well as scattered ones
    if (three_regions(surf) && chance(40)) delta = chance(50) ? 16'h0000 : 16'hff00;
    hdr.len = lengths;
    region = three_regions(surf) ? rnd(3) : ((surf == 5) ? 0 : rnd(2));
    hdr.half = region[0];
    hdr.region_hi = region[1];
    if (kind != KindSolid && three_regions(surf)) begin
      hdr.colour[CRC_W+:NUM_TILES] = delta;
      hdr.colour[CRC_W+NUM_TILES+:NUM_TILES] = raw;
    end
    hdr.body_page = PAGE_W'(body_page(surf));
    // Blocks start at any beat of their page, so a masked run's address needs a real add.
    block_mem[surf][sb] = 0;
    if (surf == 5) begin
      int block_class;
      block_class = class_of((total + 31) / 32);
      block_mem[surf][sb] = sb * 128 + rnd(128 - ClassBeats[block_class] + 1);
      hdr.body_page = PAGE_W'(PoolPage);
      hdr.colour[CRC_W+:32] = {CLASS_W'(block_class), BLOCK_OFS_W'(block_mem[surf][sb])};
    end
    hdr.check = hdr_check_code(hdr);
    if (kind == KindCorrupt) hdr.check = hdr.check ^ 16'h0001;
    hdr_mem[surf][sb] = hdr;
    region_mem[surf][sb] = region;
    delta_mem[surf][sb] = delta;
    kind_mem[surf][sb] = kind;
  endtask

  // EXPECTED PLAN
  // Tile t holds [O_t, O_t + len_t) of its region. Two-region and compacted bodies are read as one
  // run from the first masked tile to the last. A three-region body is read as one run per group
  // of consecutive masked tiles in one region.
  typedef struct {
    bit err;
    bit solid;
    logic [NUM_TILES-1:0] run_start;
    int body_beats;
    int fetch_beats;
    int runs;
    logic [ADDR_W-1:0] run_addr[NUM_TILES];
    int run_beats[NUM_TILES];
  } plan_t;

  function automatic plan_t expected_plan(input int surf, input int sb,
                                          input logic [NUM_TILES-1:0] tiles);
    plan_t plan;
    int offset[NUM_TILES+1];
    int region[NUM_TILES];
    int sb_bytes;
    int first;
    int last;
    int start;
    longint base;
    plan.err = (kind_mem[surf][sb] == KindCorrupt);
    plan.solid = (kind_mem[surf][sb] == KindSolid);
    plan.run_start = '0;
    plan.body_beats = 0;
    plan.fetch_beats = 0;
    plan.runs = 0;
    if (plan.err || plan.solid) return plan;

    sb_bytes  = 16 * tile_bytes(surf);
    offset[0] = 0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      offset[tile+1] = offset[tile] + len_mem[surf][sb][tile];
      region[tile]   = region_mem[surf][sb];
      if (three_regions(surf) && delta_mem[surf][sb][tile]) region[tile] = (region[tile] + 1) % 3;
    end
    first = -1;
    last  = -1;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (tiles[tile] && first < 0) first = tile;
      if (tiles[tile]) last = tile;
    end
    plan.body_beats = (offset[last+1] + 31) / 32 - offset[first] / 32;

    for (int tile = first; tile <= last; tile++) begin
      bit opens;
      bit closes;
      if (!tiles[tile]) continue;
      opens = (tile == first) ||
          (three_regions(surf) && (!tiles[tile-1] || region[tile] != region[tile-1]));
      closes = (tile == last) ||
          (three_regions(surf) && (!tiles[tile+1] || region[tile] != region[tile+1]));
      if (opens) begin
        plan.run_start[tile] = 1'b1;
        start = tile;
      end
      if (closes) begin
        if (surf == 5) base = longint'(PoolPage) * 4096 + longint'(block_mem[surf][sb]) * 32;
        else if (three_regions(surf))
          base = longint'(body_page(surf)) * 4096 + longint'(3 * sb + region[tile]) * sb_bytes;
        else base = longint'(body_page(surf)) * 4096 + longint'(2 * sb + region[tile]) * sb_bytes;
        plan.run_addr[plan.runs]  = ADDR_W'(base + (offset[start] / 32) * 32);
        plan.run_beats[plan.runs] = (offset[tile+1] + 31) / 32 - offset[start] / 32;
        plan.fetch_beats += plan.run_beats[plan.runs];
        plan.runs++;
      end
    end
    return plan;
  endfunction

  // beats the decoder writes: beats holding a masked tile
  function automatic int written_beats(input int surf, input logic [NUM_TILES-1:0] tiles);
    int count;
    count = 0;
    for (int beat = 0; beat < 16 * tile_bytes(surf) / 32; beat++) begin
      bit used;
      used = 1'b0;
      for (int tile = 0; tile < NUM_TILES; tile++) begin
        if (tiles[tile] && tile * tile_bytes(
                surf
            ) < (beat + 1) * 32 && (tile + 1) * tile_bytes(
                surf
            ) > beat * 32)
          used = 1'b1;
      end
      count += int'(used);
    end
    return count;
  endfunction

  // Masks as the texture front makes them: mostly one range of tiles, widened to tile pairs in
  // R8, some full ones, and a few with gaps.
  function automatic logic [NUM_TILES-1:0] random_mask(input int surf);
    logic [NUM_TILES-1:0] tiles;
    int first;
    int last;
    if (!Texture || chance(15)) return '1;
    if (chance(75)) begin
      first = rnd(NUM_TILES);
      last  = first + rnd(NUM_TILES - first);
      tiles = '0;
      for (int tile = first; tile <= last; tile++) tiles[tile] = 1'b1;
    end else begin
      tiles = 16'($random(seed));
      if (tiles == '0) tiles = 16'h0001;
    end
    if (surf == 2) begin
      for (int pair = 0; pair < NUM_TILES / 2; pair++) begin
        if (tiles[2*pair] || tiles[2*pair+1]) begin
          tiles[2*pair]   = 1'b1;
          tiles[2*pair+1] = 1'b1;
        end
      end
    end
    return tiles;
  endfunction

  // CYCLE PROCESS
  bit slot_busy[NumSlot];
  int slot_surf[NumSlot];
  int slot_sb[NumSlot];
  logic [NUM_TILES-1:0] slot_tiles[NumSlot];
  int lookups_sent;
  int jobs_seen;
  int failures;
  int cycle;
  int quiet;
  int pending_hdr_id[$];
  int pending_hdr_surf[$];
  int pending_hdr_sb[$];
  logic [ADDR_W-1:0] exp_ar_addr[$];
  int exp_ar_beats[$];
  logic [ADDR_W-1:0] seen_ar_addr[$];
  int seen_ar_beats[$];
  int pop_left;
  int write_left;
  int runs_checked;
  int masked_jobs;
  int gap_jobs;

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
    if (failures > 10) $fatal(1, "FAIL tb_hdr_cache too many errors");
  endtask

  // BUSY TIME MODEL
  // The display header cache takes a body to arrive FETCH_LEAD plus its fetched beats after its AR
  // and issues a job's first AR only while the decoder is due to be free by then. The lead run keeps
  // the busy time from the ports with the AR channel and the decoder's job input always ready, so a
  // job and its first AR seen in cycle c were issued in cycle c - 1, against that cycle's busy time.
  // Jobs wait in a queue behind the job output, so with backpressure their push is not seen.
  // The busy time runs down in a push cycle as well, before the job sets it.
  localparam int BodyFifoBeats = 128;
  localparam int IdleStart = 14;  // job push to the first decoded beat of an idle decoder
  localparam int HeadMargin = 12;  // header return or previous issue to the head of the job queue
  localparam int CreditMargin = 4;
  localparam int HistoryDepth = 4096;

  int model_busy;
  int model_work;
  int outstanding;
  int last_issue;
  int lookup_cycle[NumSlot];
  int hdr_return_cycle[NumSurfUsed][SbsPerSurf];
  int hist_busy[HistoryDepth];
  bit hist_free[HistoryDepth];
  int hist_outstanding[HistoryDepth];
  logic job_valid_d;
  logic job_ready_d;
  logic body_ar_valid_d;
  logic body_ar_ready_d;
  logic dec_beat_d;
  int lead_checked;
  int lead_held;
  int first_reads;
  bit lead_run;

  // The lead run drains the unit before each new FETCH_LEAD.
  localparam int LeadValues = 4;
  localparam logic [7:0] LeadValue[LeadValues] = '{8'd64, 8'd24, 8'd0, 8'd160};
  int lead_segment;
  bit lead_gate;

  task automatic lead_model();
    bit new_job;
    bit new_ar;
    int slot;
    int work;
    int limit;
    int first;
    int decided;
    int issued_busy;
    bit held;
    plan_t plan;
    new_job = job_valid && (!job_valid_d || job_ready_d);
    new_ar  = body_ar_valid && (!body_ar_valid_d || body_ar_ready_d);
    if (new_ar && new_job) first_reads++;
    if (new_ar) outstanding += int'(body_ar.len) + 1;
    model_work -= int'(dec_beat_d);
    issued_busy = model_busy;
    if (model_busy > 0) model_busy--;

    if (new_job) begin
      slot = int'(job.dest);
      plan = expected_plan(slot_surf[slot], slot_sb[slot], '1);
      work = written_beats(slot_surf[slot], '1);
      model_work += work;
      if (plan.err || plan.solid) begin
        model_busy = (model_busy > IdleStart ? model_busy : IdleStart) + work;
      end else begin
        if (!new_ar || body_ar.addr !== plan.run_addr[0])
          fail($sformatf("slot %0d: job pushed without its first body read", slot));
        limit = int'(fetch_lead) + plan.fetch_beats;
        decided = cycle - 1;
        lead_checked++;

        // never before the decoder is due to be free
        if (issued_busy > limit) begin
          fail($sformatf(
               "slot %0d: first body read issued in cycle %0d with busy time %0d above %0d",
               slot,
               decided,
               issued_busy,
               limit
               ));
        end

        // and in the first cycle that the lead, the credit and both output registers allow
        first = last_issue;
        if (lookup_cycle[slot] > first) first = lookup_cycle[slot];
        if (hdr_return_cycle[slot_surf[slot]][slot_sb[slot]] > first)
          first = hdr_return_cycle[slot_surf[slot]][slot_sb[slot]];
        first += HeadMargin;
        if (first < decided - HistoryDepth + 2) first = decided - HistoryDepth + 2;
        held = 1'b0;
        for (int past = first; past < decided; past++) begin
          int index;
          index = past % HistoryDepth;
          if (!hist_free[index] ||
              hist_outstanding[index] + plan.run_beats[0] + CreditMargin > BodyFifoBeats)
            continue;
          if (hist_busy[index] > limit) begin
            held = 1'b1;
          end else begin
            fail($sformatf(
                 "slot %0d: first body read due in cycle %0d (busy time %0d, limit %0d), issued in %0d",
                 slot,
                 past,
                 hist_busy[index],
                 limit,
                 decided
                 ));
            break;
          end
        end
        lead_held += int'(held);
        model_busy = (model_busy > limit ? model_busy : limit) + work;
      end
    end
    if (model_busy < model_work) model_busy = model_work;
    if (new_job || new_ar) last_issue = cycle;

    hist_busy[cycle%HistoryDepth] = model_busy;
    hist_free[cycle%HistoryDepth] = (!body_ar_valid || body_ar_ready) && (!job_valid || job_ready);
    hist_outstanding[cycle%HistoryDepth] = outstanding;
    if (body_pop) outstanding--;
    job_valid_d = job_valid;
    job_ready_d = job_ready;
    body_ar_valid_d = body_ar_valid;
    body_ar_ready_d = body_ar_ready;
    dec_beat_d = dec_beat;
  endtask

  task automatic check_job(input skf_dec_job_t value);
    plan_t plan;
    int slot;
    slot = int'(value.dest);
    if (!slot_busy[slot]) begin
      fail($sformatf("job for idle slot %0d", slot));
      return;
    end
    plan = expected_plan(slot_surf[slot], slot_sb[slot], slot_tiles[slot]);
    if (value.tile_mask !== slot_tiles[slot]) begin
      fail($sformatf("slot %0d mask %h, want %h", slot, value.tile_mask, slot_tiles[slot]));
    end
    if (value.err !== plan.err || value.solid !== plan.solid || value.to_ab !== 1'b0) begin
      fail($sformatf("slot %0d err %b solid %b", slot, value.err, value.solid));
    end
    if (!plan.err && !plan.solid) begin
      if (value.run_start !== plan.run_start || int'(value.body_beats) != plan.body_beats ||
          int'(value.fetch_beats) != plan.fetch_beats) begin
        fail($sformatf(
             "slot %0d surf %0d sb %0d mask %h: run starts %h body %0d fetch %0d, want %h %0d %0d",
             slot,
             slot_surf[slot],
             slot_sb[slot],
             slot_tiles[slot],
             value.run_start,
             value.body_beats,
             value.fetch_beats,
             plan.run_start,
             plan.body_beats,
             plan.fetch_beats
             ));
      end
      for (int run = 0; run < plan.runs; run++) begin
        exp_ar_addr.push_back(plan.run_addr[run]);
        exp_ar_beats.push_back(plan.run_beats[run]);
      end
      if (slot_tiles[slot] != '1) masked_jobs++;
      if (plan.runs > 1) gap_jobs++;
    end else if (value.fetch_beats != '0) begin
      fail($sformatf("slot %0d: body fetched for a job without a body", slot));
    end
    write_left += written_beats(slot_surf[slot], slot_tiles[slot]);
    slot_busy[slot] = 1'b0;
    jobs_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      quiet++;
      if (lead_run) lead_model();

      // idle only with no work offered or owed
      if (idle && (job_valid || body_ar_valid || pop_left > 0 || write_left > 0)) begin
        fail($sformatf(
             "idle with job %b, body read %b, %0d body beats and %0d decoder beats owed",
             job_valid,
             body_ar_valid,
             pop_left,
             write_left
             ));
      end

      if (lookup_valid && lookup_ready) begin
        lookup_valid <= 1'b0;
        lookup_cycle[int'(lookup.slot)] = cycle;
      end

      if (hdr_ar_valid && hdr_ar_ready) begin
        int surf;
        int sb;
        surf = int'(hdr_ar.addr >> 20) - 1;
        sb   = int'(hdr_ar.addr[11:0]) / 32;
        if (hdr_ar.id[MST_ID_W-1-:ID_CLASS_W] != ID_HDR ||
            int'(hdr_ar.id[ID_INDEX_W-1:0]) < (Texture ? 8 : 0) ||
            int'(hdr_ar.id[ID_INDEX_W-1:0]) >= (Texture ? 8 : 0) + NumMshr) begin
          fail($sformatf("header read ID %h", hdr_ar.id));
        end
        if (surf < 0 || surf >= NumSurfUsed || sb >= SbsPerSurf || hdr_ar.len != 0) begin
          fail($sformatf("header read at %h", hdr_ar.addr));
        end else begin
          pending_hdr_id.push_back(int'(hdr_ar.id));
          pending_hdr_surf.push_back(surf);
          pending_hdr_sb.push_back(sb);
        end
      end

      // header returns in any order
      hdr_r_valid <= 1'b0;
      if (pending_hdr_id.size() > 0 && chance(30)) begin
        int pick;
        pick = rnd(pending_hdr_id.size());
        hdr_r_valid <= 1'b1;
        hdr_r.id <= MST_ID_W'(pending_hdr_id[pick]);
        hdr_r.data <= DATA_W'(hdr_mem[pending_hdr_surf[pick]][pending_hdr_sb[pick]]);
        hdr_r.resp <= RESP_OKAY;
        hdr_r.last <= 1'b1;
        hdr_return_cycle[pending_hdr_surf[pick]][pending_hdr_sb[pick]] = cycle + 1;
        pending_hdr_id.delete(pick);
        pending_hdr_surf.delete(pick);
        pending_hdr_sb.delete(pick);
      end

      if (body_ar_valid && body_ar_ready) begin
        quiet = 0;
        if (body_ar.id !== mst_id(
                ID_BODY, Texture ? TEX_BODY_READ_INDEX : BODY_READ_INDEX
            ) || body_ar.size != 3'd5 || body_ar.burst != BURST_INCR) begin
          fail($sformatf(
               "body read ID %h size %0d burst %0d", body_ar.id, body_ar.size, body_ar.burst));
        end
        seen_ar_addr.push_back(body_ar.addr);
        seen_ar_beats.push_back(int'(body_ar.len) + 1);
        pop_left += int'(body_ar.len) + 1;
      end

      if (job_valid && job_ready) begin
        quiet = 0;
        check_job(job);
      end

      while (exp_ar_addr.size() > 0 && seen_ar_addr.size() > 0) begin
        if (seen_ar_addr[0] !== exp_ar_addr[0] || seen_ar_beats[0] != exp_ar_beats[0]) begin
          fail($sformatf(
               "body read %h of %0d beats, want %h of %0d",
               seen_ar_addr[0],
               seen_ar_beats[0],
               exp_ar_addr[0],
               exp_ar_beats[0]
               ));
        end
        void'(seen_ar_addr.pop_front());
        void'(seen_ar_beats.pop_front());
        void'(exp_ar_addr.pop_front());
        void'(exp_ar_beats.pop_front());
        runs_checked++;
      end

      // body FIFO and decoder: beats leave some cycles later
      body_pop <= (pop_left - int'(body_pop) > 0) && (lead_run || chance(70));
      if (body_pop) pop_left--;
      // the lead run's decoder alternates between full rate and a slow one
      dec_beat <= (write_left - int'(dec_beat) > 0) &&
          chance((lead_run && (cycle / 1000) % 2 == 0) ? 100 : 80);
      if (dec_beat) write_left--;

      lead_gate = lead_run && lookups_sent == lead_segment * (NumLookups / LeadValues);
      if (lead_gate && lead_segment < LeadValues && !lookup_valid && jobs_seen == lookups_sent &&
          pop_left == 0 && write_left == 0 && idle) begin
        fetch_lead <= LeadValue[lead_segment];
        lead_segment++;
      end

      if (!lookup_valid || lookup_ready) begin
        if (lookups_sent < NumLookups && !lead_gate && chance(40)) begin
          int slot;
          int surf;
          int sb;
          slot = rnd(NumSlot);
          if (!slot_busy[slot]) begin
            surf = rnd(NumSurfUsed);
            sb = rnd(SbsPerSurf);
            slot_busy[slot] = 1'b1;
            slot_surf[slot] = surf;
            slot_sb[slot] = sb;
            slot_tiles[slot] = random_mask(surf);
            lookup.slot <= SLOT_IDX_W'(slot);
            lookup.key.surf <= SURF_W'(surf);
            lookup.key.sb <= SB_IDX_W'(sb);
            lookup.sb_fmt.plane <= 1'b0;
            lookup.sb_fmt.format <= surf_format(surf);
            lookup.tile_mask <= slot_tiles[slot];
            lookup_valid <= 1'b1;
            lookups_sent++;
          end
        end
      end

      hdr_ar_ready  <= chance(70);
      body_ar_ready <= lead_run || chance(60);
      job_ready     <= lead_run || chance(70);
      if (quiet > Watchdog) $fatal(1, "FAIL tb_hdr_cache watchdog at cycle %0d", cycle);
    end
  end

  initial begin
    failures = 0;
    cycle = 0;
    quiet = 0;
    lookups_sent = 0;
    jobs_seen = 0;
    pop_left = 0;
    write_left = 0;
    runs_checked = 0;
    masked_jobs = 0;
    gap_jobs = 0;
    model_busy = 0;
    model_work = 0;
    outstanding = 0;
    last_issue = 0;
    lead_checked = 0;
    lead_held = 0;
    first_reads = 0;
    lead_run = !Texture && $test$plusargs("lead");
    job_valid_d = 1'b0;
    job_ready_d = 1'b0;
    body_ar_valid_d = 1'b0;
    body_ar_ready_d = 1'b0;
    dec_beat_d = 1'b0;
    for (int slot = 0; slot < NumSlot; slot++) lookup_cycle[slot] = 0;
    for (int surf = 0; surf < NumSurfUsed; surf++)
      for (int sb = 0; sb < SbsPerSurf; sb++) hdr_return_cycle[surf][sb] = 0;
    fetch_lead = 8'h40;
    lead_segment = 0;
    for (int slot = 0; slot < NumSlot; slot++) slot_busy[slot] = 1'b0;
    desc = '0;
    for (int surf = 0; surf < NumSurfUsed; surf++) begin
      desc[surf].enable = 1'b1;
      desc[surf].format = surf_format(surf);
      desc[surf].tile_elim = three_regions(surf);
      desc[surf].compact = (surf == 5);
      desc[surf].hdr_page = PAGE_W'(hdr_page(surf));
      desc[surf].body_page = PAGE_W'(body_page(surf));
      for (int sb = 0; sb < SbsPerSurf; sb++) make_header(surf, sb);
    end
    pool_cfg = '0;
    pool_cfg.base_page = PAGE_W'(PoolPage);
    pool_cfg.pages = POOL_PAGES_W'('h100);
    lookup = '0;
    lookup_valid = 1'b0;
    hdr_ar_ready = 1'b0;
    hdr_r = '0;
    hdr_r_valid = 1'b0;
    body_ar_ready = 1'b0;
    job_ready = 1'b0;
    body_pop = 1'b0;
    dec_beat = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (lookups_sent < NumLookups || jobs_seen < lookups_sent || pop_left > 0 ||
           write_left > 0 || exp_ar_addr.size() > 0 || seen_ar_addr.size() > 0) begin
      @(posedge clk);
      if (cycle > 1000000) $fatal(1, "FAIL tb_hdr_cache timeout");
    end
    repeat (10) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (Texture && (masked_jobs == 0 || gap_jobs == 0)) fail("no masked or multi-run job checked");
    if (lead_run && (lead_held == 0 || lead_checked != first_reads))
      fail($sformatf("%0d of %0d first body reads timed, %0d held by the fetch lead", lead_checked,
                     first_reads, lead_held));
    if (failures != 0) $fatal(1, "FAIL tb_hdr_cache %0d errors", failures);
    $write("PASS tb_hdr_cache (texture %0d, %0d jobs, %0d masked, %0d with several runs, ", Texture,
           jobs_seen, masked_jobs, gap_jobs);
    $display("%0d runs, %0d first reads timed, %0d held by the lead)", runs_checked, lead_checked,
             lead_held);
    $finish;
  end

endmodule
