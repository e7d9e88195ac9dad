const
  WRITES: 2;                 -- client writes of X
  READS: 2;                  -- client reads of X, one in flight at a time
  READ_ERRORS: 2;            -- on old header reads, so the retry can fail too
  WRITE_ERRORS: 1;           -- on signature writes, which end the commit without its header
  RESETS: 1;

  -- 1 runs the texture path instead of the display reads: a second header
  -- cache that holds X at the start, a texture slot with a tile mask, reads
  -- of one tile on the texture port, and no FRAME. make model runs both
  -- settings.
  TEXTURE: 0;

  -- Checks of the checks. 1 sends the drop of a commit that ends without its
  -- header to the display cache only, 1 leaves texture readers out of the
  -- write-after-read wait.
  DROP_DISPLAY_ONLY: 0;
  WAR_DISPLAY_ONLY: 0;

  -- 1 registers a reader at acceptance instead of at the end of its hazard
  -- wait, the earlier form, which deadlocks
  REGISTER_AT_ACCEPT: 0;

  -- Descriptor change. 0 waits for the writes of the surface only,
  -- 1 drains every unit.
  GLOBAL_DRAIN: 1;

  -- 1 is a surface with tile_elim set (three regions, partial commits),
  -- 0 the two-half surface of the first release
  TILE_ELIM: 1;

  -- A commit that may go partial may also go full, which covers the beat
  -- rule and the run limit. 0 always takes the partial commit.
  EITHER_COMMIT: 1;

  -- Checks of the checks. 1 sets WSTRB on whole beats of a tile burst, 1
  -- ends a reader's registration with its first body run.
  WHOLE_BEAT_STROBE: 0;
  UNREGISTER_PER_RUN: 0;

  -- Start layouts, first 1 to 4 of: tiles in base and delta region, tile 0
  -- in the delta region over a padded tile 1, one base region, solid.
  START_LAYOUTS: 4;
  RAW_TILE_0: 0;             -- 1 lets client writes store tile 0 raw

  -- Decoder body FIFO in beats, the longest run: a region is two beats.
  BODY_FIFO: 2;

type
  -- An SB has two tiles. A tile holds 0 (flat), 1 (coded) or 2 (noise,
  -- stored raw). The SB is solid when both tiles are flat. A partial client
  -- write sets tile 1 only and merges tile 0 from memory.
  tile_t: 0..1;
  value_t: 0..2;
  seen_t: 0..3;              -- 3 is bytes that decode to no tile record
  sb_t: array [tile_t] of value_t;
  seen_sb_t: array [tile_t] of seen_t;

  -- A region is four units, T is two units and a beat two units. A unit
  -- holds tile * 3 + value of the record that wrote it, and is undefined
  -- when it holds padding, a tail or bytes no header can reach.
  region_t: 0..2;
  unit_t: 0..3;
  length_t: 1..2;
  tag_t: 0..5;

  -- two descriptor images, so FRAME can move the surface to other buffers
  image_t: 0..1;
  version_t: 0..WRITES;
  entry_t: 1..2;             -- assembly buffer and its commit entry

  -- Length is the reservation R of a three-region header. A solid header
  -- leaves length, delta and raw undefined, and its colour is flat.
  header_t: record
    corrupt: boolean;        -- bad check code, as the poisoned header has
    solid: boolean;
    region: region_t;
    len: array [tile_t] of length_t;
    delta: array [tile_t] of boolean;
    raw: array [tile_t] of boolean;
    digest: sb_t;            -- content the signatures were computed from
    sig_valid: boolean;
    epoch: 0..1;
    reused: boolean;         -- model only: its bytes now belong to other images
  end;

  memory_t: record
    header: header_t;
    body: array [region_t] of array [unit_t] of tag_t;
    sig: sb_t;
  end;

  msg_t: enum { M_IDLE, M_REQ, M_DONE, M_FAIL };

  port_t: 0..1;              -- 0 slave port (display), 1 texture port
  mask_t: array [tile_t] of boolean;

  kind_t: enum { K_FULL, K_PARTIAL, K_SOLID };

  phase_t: enum { P_FREE, P_FILL, P_MERGE, P_WAIT_READER, P_POISON, P_WRITE };

  entry_rec_t: record
    phase: phase_t;
    image: image_t;
    epoch: 0..1;
    first: version_t;        -- first B posted into this buffer
    data: sb_t;
    low_valid: boolean;      -- tile 0 written or merged
    closed: boolean;
    merged: boolean;
    older_write: boolean;    -- the other entry holds an older write of X
    prefetched: boolean;
    prefetch: msg_t;         -- old signatures and header
    hdr_retried: boolean;
    hdr_failed: boolean;     -- both old header reads failed
    old_sig: sb_t;
    old_header: header_t;
    body_fetch: msg_t;
    kind: kind_t;
    changed: array [tile_t] of boolean;
    new_header: header_t;
    poison_write: msg_t;
    body_write: array [tile_t] of msg_t;   -- tile bursts, or the body in 0
    sig_write: msg_t;
  end;

  read_phase_t: enum { R_IDLE, R_HAZARD, R_HEADER, R_FILL, R_BODY };

  -- A display read takes both tiles. A texture read takes the tiles of its
  -- mask, and its body runs cover those tiles only.
  reader_t: record
    phase: read_phase_t;
    port: port_t;
    mask: mask_t;
    image: image_t;
    oldest: version_t;       -- version of the last B at acceptance
    waits: array [entry_t] of boolean;
    registered: boolean;
    header: header_t;        -- header fetched, or the one the body fetch follows
    run: tile_t;             -- run in flight
    requested: 0..2;         -- runs whose AR has gone out
    credit: 0..BODY_FIFO;    -- body FIFO beats taken by those ARs
    tiles: seen_sb_t;
  end;

  slot_t: record
    valid: boolean;
    stale: boolean;
    ready: boolean;
    mask: mask_t;            -- tiles decoded, both in the display slot
    data: sb_t;
  end;

var
  memory: array [image_t] of memory_t;
  history: array [image_t] of array [version_t] of sb_t;
  history_error: array [image_t] of array [version_t] of boolean;   -- reads as SLVERR
  last_b: array [image_t] of version_t;
  writes_done: 0..WRITES;
  reads_done: 0..READS;
  read_errors_done: 0..READ_ERRORS;
  resets_done: 0..RESETS;

  active: image_t;
  epoch: 0..1;
  hold: boolean;
  frames_done: 0..1;

  entry: array [entry_t] of entry_rec_t;
  write_errors_done: 0..WRITE_ERRORS;

  reader: reader_t;
  slot: array [port_t] of slot_t;
  cache_valid: array [port_t] of boolean;
  cache_header: array [port_t] of header_t;

-- LAYOUT

function is_solid(d: sb_t): boolean;
begin
  return d[0] = 0 & d[1] = 0;
end;

function record_length(v: value_t): length_t;
begin
  return (v = 2) ? 2 : 1;
end;

function tag(t: tile_t; v: value_t): tag_t;
begin
  return t * 3 + v;
end;

function offset(h: header_t; t: tile_t): unit_t;
begin
  return (t = 0) ? 0 : h.len[0];
end;

function tile_region(h: header_t; t: tile_t): region_t;
begin
  if TILE_ELIM = 1 & h.delta[t] then
    return (h.region + 1) % 3;
  endif;
  return h.region;
end;

function stored_raw(h: header_t; t: tile_t): boolean;
begin
  if TILE_ELIM = 1 then
    return h.raw[t];
  endif;
  return h.len[t] = 2;
end;

-- A header makes live the reservation of every tile in the region that
-- holds it. A corrupt or solid header makes no byte live.
function live(h: header_t; g: region_t; u: unit_t): boolean;
begin
  if h.corrupt | h.solid then
    return false;
  endif;
  return exists t: tile_t do
    tile_region(h, t) = g & offset(h, t) <= u & u < offset(h, t) + h.len[t]
  endexists;
end;

function single_run(h: header_t): boolean;
begin
  return TILE_ELIM = 0 | h.delta[0] = h.delta[1];
end;

-- The runs of a masked read cover its tiles only. A mask of one tile is one
-- run, and a mask of both tiles has the runs of the header.
function masked_single_run(h: header_t; m: mask_t): boolean;
begin
  return !m[0] | !m[1] | single_run(h);
end;

function run_count(h: header_t; m: mask_t): 1..2;
begin
  return masked_single_run(h, m) ? 1 : 2;
end;

function run_first(h: header_t; m: mask_t; r: tile_t): tile_t;
begin
  if r = 1 | !m[0] then
    return 1;
  endif;
  return 0;
end;

function run_last(h: header_t; m: mask_t; r: tile_t): tile_t;
begin
  if masked_single_run(h, m) then
    return m[1] ? 1 : 0;
  endif;
  return r;
end;

-- beats of run r, from the beat of its first tile to the beat of its last
function run_beats(h: header_t; m: mask_t; r: tile_t): 1..2;
var first: unit_t;
    last: tile_t;
begin
  first := offset(h, run_first(h, m, r));
  last := run_last(h, m, r);
  return (offset(h, last) + h.len[last] + 1) / 2 - first / 2;
end;

function tile_at(i: image_t; h: header_t; t: tile_t): seen_t;
var g: region_t;
    o: unit_t;
    u: tag_t;
begin
  g := tile_region(h, t);
  o := offset(h, t);
  if isundefined(memory[i].body[g][o]) then
    return 3;
  endif;
  u := memory[i].body[g][o];
  if stored_raw(h, t) then
    if u != tag(t, 2) | isundefined(memory[i].body[g][o + 1]) then
      return 3;
    endif;
    if memory[i].body[g][o + 1] != tag(t, 2) then
      return 3;
    endif;
    return 2;
  endif;
  if u / 3 != t | u % 3 = 2 then
    return 3;
  endif;
  return u % 3;
end;

function decode(i: image_t; h: header_t): seen_sb_t;
var d: seen_sb_t;
begin
  for t: tile_t do
    if h.solid then
      d[t] := h.digest[t];
    else
      d[t] := tile_at(i, h, t);
    endif;
  endfor;
  return d;
end;

function same(d: seen_sb_t; v: sb_t): boolean;
begin
  return forall t: tile_t do d[t] = v[t] endforall;
end;

function same_masked(d: seen_sb_t; v: sb_t; m: mask_t): boolean;
begin
  return forall t: tile_t do m[t] -> d[t] = v[t] endforall;
end;

-- HELPERS

function entry_busy(e: entry_t): boolean;
begin
  return entry[e].phase != P_FREE;
end;

function any_write(): boolean;
begin
  return exists e: entry_t do entry_busy(e) endexists;
end;

function in_use(i: image_t): boolean;
begin
  return i = 0 | hold | frames_done = 1;
end;

function poison_in_flight(i: image_t): boolean;
begin
  return exists e: entry_t do
    entry_busy(e) & entry[e].image = i & entry[e].phase != P_FILL & entry[e].phase != P_MERGE
    & entry[e].hdr_failed
  endexists;
end;

function image_matches(i: image_t; k: version_t; failed: boolean; d: seen_sb_t): boolean;
begin
  if history_error[i][k] then
    return failed;
  endif;
  return !failed & same(d, history[i][k]);
end;

function memory_matches(i: image_t; k: version_t): boolean;
begin
  if memory[i].header.corrupt then
    return history_error[i][k];
  endif;
  return image_matches(i, k, false, decode(i, memory[i].header));
end;

-- SLVERR from the poisoned header stands for no image while its commit is
-- in flight.
function holds_posted_image(i: image_t): boolean;
begin
  if memory[i].header.corrupt & poison_in_flight(i) then
    return true;
  endif;
  return exists k: version_t do k <= last_b[i] & memory_matches(i, k) endexists;
end;

function seen_since(i: image_t; oldest: version_t; failed: boolean; d: seen_sb_t; m: mask_t): boolean;
begin
  return exists k: version_t do
    k >= oldest & k <= last_b[i]
    & (history_error[i][k] ? failed : !failed & same_masked(d, history[i][k], m))
  endexists;
end;

-- A unit is kept while a header anywhere in the block or in memory can
-- reach it. Bytes no header reaches are forgotten, so states differ only in
-- bytes that some read can return.
function reachable(i: image_t; g: region_t; u: unit_t): boolean;
begin
  if live(memory[i].header, g, u) then
    return true;
  endif;
  if i = active then
    for p: port_t do
      if cache_valid[p] then
        if live(cache_header[p], g, u) then return true; endif;
      endif;
    endfor;
  endif;
  if (reader.phase = R_BODY | reader.phase = R_FILL) & reader.image = i then
    if live(reader.header, g, u) then return true; endif;
  endif;
  return exists e: entry_t do
    entry_busy(e) & entry[e].image = i
    & ((!isundefined(entry[e].old_header.solid) & live(entry[e].old_header, g, u))
       | (!isundefined(entry[e].new_header.solid) & live(entry[e].new_header, g, u)))
  endexists;
end;

procedure forget_unreachable();
begin
  for i: image_t do
    if !isundefined(memory[i].header.corrupt) then
      for g: region_t do
        for u: unit_t do
          if !isundefined(memory[i].body[g][u]) & !reachable(i, g, u) then
            undefine memory[i].body[g][u];
          endif;
        endfor;
      endfor;
    endif;
  endfor;
end;

procedure clear_entry(e: entry_t);
begin
  entry[e].phase := P_FREE;
  undefine entry[e].image;
  undefine entry[e].epoch;
  undefine entry[e].data;
  undefine entry[e].low_valid;
  undefine entry[e].closed;
  undefine entry[e].merged;
  undefine entry[e].first;
  undefine entry[e].older_write;
  undefine entry[e].prefetched;
  entry[e].prefetch := M_IDLE;
  undefine entry[e].hdr_retried;
  undefine entry[e].hdr_failed;
  undefine entry[e].old_sig;
  undefine entry[e].old_header;
  entry[e].body_fetch := M_IDLE;
  undefine entry[e].kind;
  undefine entry[e].changed;
  undefine entry[e].new_header;
  entry[e].poison_write := M_IDLE;
  for t: tile_t do
    entry[e].body_write[t] := M_IDLE;
  endfor;
  entry[e].sig_write := M_IDLE;
end;

procedure clear_reader();
begin
  reader.phase := R_IDLE;
  undefine reader.port;
  undefine reader.mask;
  undefine reader.image;
  undefine reader.oldest;
  for e: entry_t do
    reader.waits[e] := false;
  endfor;
  reader.registered := false;
  undefine reader.header;
  undefine reader.run;
  undefine reader.requested;
  undefine reader.credit;
  undefine reader.tiles;
end;

procedure drop_slot(p: port_t);
begin
  slot[p].valid := false;
  undefine slot[p].stale;
  undefine slot[p].ready;
  undefine slot[p].mask;
  undefine slot[p].data;
end;

procedure drop_cache(p: port_t);
begin
  cache_valid[p] := false;
  undefine cache_header[p];
end;

procedure drop_slots();
begin
  for p: port_t do
    drop_slot(p);
  endfor;
end;

procedure drop_caches();
begin
  for p: port_t do
    drop_cache(p);
  endfor;
end;

function texture_reader(): boolean;
begin
  return reader.phase != R_IDLE & reader.port = 1;
end;

-- The write-after-read wait sees the readers of both fronts.
function reader_blocks(): boolean;
begin
  return reader.registered & (WAR_DISPLAY_ONLY = 0 | !texture_reader());
end;

-- A reader registers when the last write it waits for has left, in the same
-- step. In the RTL the flag follows within two cycles, long before a younger
-- write of X can finish its prefetch.
procedure end_wait(e: entry_t);
begin
  reader.waits[e] := false;
  if reader.phase = R_HAZARD & forall o: entry_t do !reader.waits[o] endforall then
    reader.registered := true;
  endif;
end;

-- A write of X left the pipeline (eliminated or retired).
procedure drop_hazard(e: entry_t);
begin
  for o: entry_t do
    if o != e & entry_busy(o) then
      entry[o].older_write := false;
    endif;
  endfor;
  end_wait(e);
end;

-- A partial write whose old header is corrupt or could not be read fills
-- tile 0 with zeros, so the golden image takes them from its first B on.
-- Every B in that buffer was partial. A later B sits in the other buffer,
-- which waits in FILL, and was partial when that buffer still lacks tile 0.
procedure zero_tile_0(e: entry_t);
var i: image_t;
begin
  i := entry[e].image;
  for k: version_t do
    if k >= entry[e].first & k <= last_b[i]
       & !exists o: entry_t do
            o != e & entry[o].phase = P_FILL & entry[o].image = i & k >= entry[o].first
            & entry[o].low_valid
          endexists then
      if k = entry[e].first then
        history[i][k][0] := 0;
      else
        history[i][k][0] := history[i][k - 1][0];
      endif;
      history_error[i][k] := false;
    endif;
  endfor;
end;

function poisoned_header(): header_t;
var h: header_t;
begin
  h.corrupt := true;
  h.solid := false;
  h.region := 0;
  for t: tile_t do
    h.len[t] := 1;
    h.delta[t] := false;
    h.raw[t] := false;
    h.digest[t] := 0;
  endfor;
  h.sig_valid := false;
  h.epoch := 0;
  h.reused := false;
  return h;
end;

procedure write_record(i: image_t; g: region_t; o: unit_t; t: tile_t; v: value_t);
begin
  memory[i].body[g][o] := tag(t, v);
  if v = 2 then
    memory[i].body[g][o + 1] := tag(t, v);
  endif;
end;

-- Memory image of an SB written by a full commit into region b, with delta
-- bits d and tiles padded to raw size where p is set.
procedure init_image(i: image_t; v: sb_t; b: region_t; d: array [tile_t] of boolean;
                     p: array [tile_t] of boolean);
var h: header_t;
begin
  h.corrupt := false;
  h.solid := is_solid(v);
  h.region := b;
  h.digest := v;
  h.sig_valid := true;
  h.epoch := 0;
  h.reused := false;
  if !h.solid then
    for t: tile_t do
      h.len[t] := (p[t] | v[t] = 2) ? 2 : 1;
      h.delta[t] := d[t];
      h.raw[t] := TILE_ELIM = 1 & v[t] = 2;
    endfor;
  endif;
  memory[i].header := h;
  memory[i].sig := v;
  undefine memory[i].body;
  if !h.solid then
    for t: tile_t do
      write_record(i, tile_region(h, t), offset(h, t), t, v[t]);
    endfor;
  endif;
  history[i][0] := v;
  history_error[i][0] := false;
  for k: version_t do
    if k != 0 then
      undefine history[i][k];
      undefine history_error[i][k];
    endif;
  endfor;
  last_b[i] := 0;
end;

function idle(): boolean;
begin
  return !any_write() & reader.phase = R_IDLE & !hold;
end;

-- START

-- Region 0 is the base of every start layout, so a poisoned commit's body
-- lands on live tiles of the base, of the delta region, or on none. In a
-- texture run the texture cache holds the header from an earlier texture
-- read, so X is cached on the texture path only.
ruleset layout: 1..START_LAYOUTS do
startstate "memory holds an earlier frame"
var v: sb_t;
    d: array [tile_t] of boolean;
    p: array [tile_t] of boolean;
begin
  d[0] := TILE_ELIM = 1 & layout = 2;
  d[1] := TILE_ELIM = 1 & layout = 1;
  p[0] := false;
  p[1] := TILE_ELIM = 1 & layout = 2;
  switch layout
  case 1:
    v[0] := 1;
    v[1] := 2;
  case 2:
    v[0] := 1;
    v[1] := 1;
  case 3:
    v[0] := 0;
    v[1] := 1;
  else
    v[0] := 0;
    v[1] := 0;
  endswitch;
  init_image(0, v, 0, d, p);
  undefine memory[1];
  undefine history[1];
  undefine history_error[1];
  undefine last_b[1];
  writes_done := 0;
  reads_done := 0;
  read_errors_done := 0;
  write_errors_done := 0;
  resets_done := 0;
  active := 0;
  epoch := 0;
  hold := false;
  frames_done := 0;
  for e: entry_t do
    clear_entry(e);
  endfor;
  clear_reader();
  drop_slots();
  drop_caches();
  if TEXTURE = 1 then
    cache_valid[1] := true;
    cache_header[1] := memory[0].header;
  endif;
end;
endruleset;

-- CLIENT WRITES

-- The B of a write is posted once its data is in a buffer, so the golden
-- image advances here. A partial write sets tile 1 (v1).
ruleset full: boolean; v0: value_t; v1: value_t do
rule "write accepted"
  writes_done < WRITES & !hold & (full | v0 = 0) & (v0 != 2 | RAW_TILE_0 = 1)
  & !exists e: entry_t do entry[e].sig_write = M_FAIL endexists
==>
var joined: boolean;
    prior: sb_t;
    i: image_t;
begin
  i := active;
  joined := false;
  for e: entry_t do
    if entry[e].phase = P_FILL & !entry[e].closed & !joined then
      joined := true;
      if full then
        entry[e].data[0] := v0;
        entry[e].low_valid := true;
      endif;
      entry[e].data[1] := v1;
      entry[e].closed := entry[e].low_valid;
    endif;
  endfor;

  if !joined then
    for e: entry_t do
      if !entry_busy(e) & !joined then
        joined := true;
        entry[e].phase := P_FILL;
        entry[e].image := i;
        entry[e].epoch := epoch;
        entry[e].first := last_b[i] + 1;
        if full then
          entry[e].data[0] := v0;
        endif;
        entry[e].data[1] := v1;
        entry[e].low_valid := full;
        entry[e].closed := full;
        entry[e].merged := false;
        entry[e].older_write := exists o: entry_t do o != e & entry_busy(o) endexists;
        entry[e].prefetched := false;
        for p: port_t do
          if slot[p].valid then
            slot[p].stale := true;
          endif;
        endfor;
      endif;
    endfor;
  endif;
  assert joined "no free assembly buffer for the second write";

  -- A partial write over an image that reads as SLVERR merges zeros.
  prior := history[i][last_b[i]];
  if full then
    prior[0] := v0;
  elsif history_error[i][last_b[i]] then
    prior[0] := 0;
  endif;
  prior[1] := v1;
  last_b[i] := last_b[i] + 1;
  history[i][last_b[i]] := prior;
  history_error[i][last_b[i]] := false;
  writes_done := writes_done + 1;
end;
endruleset;

-- Other SBs need the buffer, so a FILL buffer can close at any time.
ruleset e: entry_t do
rule "buffer pressure closes FILL"
  entry[e].phase = P_FILL & !entry[e].closed
==>
begin
  entry[e].closed := true;
end;
endruleset;

-- WRITE PIPELINE

function trusted(e: entry_t): boolean;
var h: header_t;
begin
  if entry[e].hdr_failed then
    return false;
  endif;
  h := entry[e].old_header;
  return !h.corrupt
       & entry[e].old_sig = h.digest
       & h.sig_valid
       & h.epoch = entry[e].epoch;
end;

function changed_tile(e: entry_t; t: tile_t): boolean;
begin
  return entry[e].data[t] != entry[e].old_sig[t];
end;

-- A changed tile fits when its record is no longer than the reservation,
-- so a raw tile fits only a raw-size reservation.
function partial_allowed(e: entry_t): boolean;
var h: header_t;
begin
  if TILE_ELIM = 0 | !trusted(e) then
    return false;
  endif;
  h := entry[e].old_header;
  return !h.solid & !is_solid(entry[e].data)
       & (exists t: tile_t do changed_tile(e, t) endexists)
       & forall t: tile_t do
           changed_tile(e, t) -> record_length(entry[e].data[t]) <= h.len[t]
         endforall;
end;

-- Region of a full or solid commit: the free region, or region 0 after a
-- failed or corrupt old header.
function full_region(e: entry_t): region_t;
var h: header_t;
begin
  if entry[e].hdr_failed then
    return 0;
  endif;
  h := entry[e].old_header;
  if h.corrupt then
    return 0;
  endif;
  if TILE_ELIM = 1 then
    return (h.region + 2) % 3;
  endif;
  return 1 - h.region;
end;

ruleset e: entry_t do
rule "prefetch old signatures and header"
  entry[e].phase = P_FILL & !entry[e].prefetched & !entry[e].older_write
==>
begin
  entry[e].prefetched := true;
  entry[e].prefetch := M_REQ;
  entry[e].hdr_retried := false;
  entry[e].hdr_failed := false;
end;

-- Tile 0 of a partial write comes from the old image: the colour of a solid
-- header, zeros for a corrupt or unread one, or the old body.
rule "merge"
  entry[e].phase = P_FILL & entry[e].closed & !entry[e].older_write & !entry[e].low_valid
  & entry[e].prefetched & entry[e].prefetch = M_DONE
==>
begin
  if entry[e].hdr_failed | entry[e].old_header.corrupt then
    entry[e].data[0] := 0;
    entry[e].low_valid := true;
    entry[e].merged := true;
    zero_tile_0(e);
  elsif entry[e].old_header.solid then
    entry[e].data[0] := entry[e].old_header.digest[0];
    entry[e].low_valid := true;
    entry[e].merged := true;
  else
    entry[e].phase := P_MERGE;
    entry[e].body_fetch := M_REQ;
  endif;
end;

-- Elimination, then a partial commit, then a full or solid one.
ruleset go_full: boolean do
rule "decide"
  entry[e].phase = P_FILL & entry[e].closed & !entry[e].older_write & entry[e].low_valid
  & entry[e].prefetched & entry[e].prefetch = M_DONE
  & (go_full -> EITHER_COMMIT = 1 & partial_allowed(e))
==>
var h: header_t;
    n: header_t;
    d: sb_t;
begin
  h := entry[e].old_header;
  d := entry[e].data;

  if !entry[e].merged & trusted(e) & d = entry[e].old_sig then
    if !same(decode(entry[e].image, memory[entry[e].image].header), d)
       | memory[entry[e].image].header.corrupt then
      error "elimination dropped a needed write";
    endif;
    drop_hazard(e);
    clear_entry(e);
    forget_unreachable();
    return;
  endif;

  n.corrupt := false;
  n.digest := d;
  n.sig_valid := true;
  n.epoch := entry[e].epoch;
  n.reused := false;
  if partial_allowed(e) & !go_full then
    entry[e].kind := K_PARTIAL;
    n.solid := false;
    n.region := h.region;
    n.len := h.len;
    for t: tile_t do
      entry[e].changed[t] := changed_tile(e, t);
      n.delta[t] := h.delta[t] != changed_tile(e, t);
      if changed_tile(e, t) then
        n.raw[t] := d[t] = 2;
      else
        n.raw[t] := h.raw[t];
      endif;
    endfor;
  elsif is_solid(d) then
    entry[e].kind := K_SOLID;
    n.solid := true;
    n.region := full_region(e);
  else
    entry[e].kind := K_FULL;
    n.solid := false;
    n.region := full_region(e);
    for t: tile_t do
      n.len[t] := record_length(d[t]);
      n.delta[t] := false;
      n.raw[t] := TILE_ELIM = 1 & d[t] = 2;
    endfor;
  endif;
  entry[e].new_header := n;
  entry[e].phase := P_WAIT_READER;
  undefine entry[e].old_sig;
  undefine entry[e].old_header;
  undefine entry[e].low_valid;
  undefine entry[e].closed;
  undefine entry[e].merged;
  undefine entry[e].older_write;
  undefine entry[e].prefetched;
  undefine entry[e].hdr_retried;
  undefine entry[e].first;
  undefine entry[e].epoch;
  entry[e].prefetch := M_IDLE;
  forget_unreachable();
end;
endruleset;

-- The first write (poisoned header, first tile burst or body, or signatures
-- of a solid SB) waits while a reader of X is registered. The rest of the
-- data writes are issued with it, and memory may serve them in any order.
rule "issue first write"
  entry[e].phase = P_WAIT_READER & !reader_blocks()
==>
begin
  if entry[e].hdr_failed then
    entry[e].poison_write := M_REQ;
    entry[e].phase := P_POISON;
    return;
  endif;
  entry[e].phase := P_WRITE;
  switch entry[e].kind
  case K_FULL:
    entry[e].body_write[0] := M_REQ;
  case K_PARTIAL:
    for t: tile_t do
      if entry[e].changed[t] then
        entry[e].body_write[t] := M_REQ;
      endif;
    endfor;
  else
  endswitch;
  entry[e].sig_write := M_REQ;
end;

endruleset;

-- MEMORY

-- The memory serves every request in any order, which covers every AXI
-- reordering across IDs. A write's B reaches its entry as the write lands.
procedure store(i: image_t; g: region_t; u: unit_t; x: tag_t; blank: boolean);
begin
  if live(memory[i].header, g, u) then
    error "write touches a byte that the header in memory makes live";
  endif;
  if blank then
    undefine memory[i].body[g][u];
  else
    memory[i].body[g][u] := x;
  endif;
end;

ruleset e: entry_t do
-- Nothing writes X while a buffer prefetches, so the signature and header
-- reads are served together. Read errors meet neither FRAME nor a second
-- client read in one run, and only the retry of the failed read can fail
-- again.
ruleset fail: boolean do
rule "memory serves prefetch"
  entry[e].prefetch = M_REQ
  & (fail -> read_errors_done < READ_ERRORS & frames_done = 0 & !hold & reads_done < READS
             & (read_errors_done = 1 -> entry[e].hdr_retried))
==>
begin
  if entry[e].phase != P_FILL then
    error "prefetch response in an unexpected state";
  endif;
  entry[e].old_sig := memory[entry[e].image].sig;
  if !fail then
    entry[e].old_header := memory[entry[e].image].header;
    entry[e].prefetch := M_DONE;
  elsif entry[e].hdr_retried then
    read_errors_done := read_errors_done + 1;
    entry[e].hdr_failed := true;
    entry[e].prefetch := M_DONE;
  else
    read_errors_done := read_errors_done + 1;
    entry[e].hdr_retried := true;
  endif;
  forget_unreachable();
end;
endruleset;

-- The poisoned header's OKAY lets the data writes go.
rule "memory serves poisoned header write"
  entry[e].poison_write = M_REQ
==>
begin
  if entry[e].phase != P_POISON then
    error "poisoned header B in an unexpected state";
  endif;
  memory[entry[e].image].header := poisoned_header();
  entry[e].poison_write := M_DONE;
  entry[e].phase := P_WRITE;
  if entry[e].kind = K_FULL then
    entry[e].body_write[0] := M_REQ;
  endif;
  entry[e].sig_write := M_REQ;
  forget_unreachable();
end;

-- The merge fetches every run of the old body at once: nothing else of X
-- moves while a buffer merges.
rule "memory serves merge body read"
  entry[e].body_fetch = M_REQ
==>
var t0: seen_t;
begin
  if entry[e].phase != P_MERGE then
    error "merge body in an unexpected state";
  endif;
  t0 := tile_at(entry[e].image, entry[e].old_header, 0);
  if !entry[e].old_header.reused & (t0 = 3 | t0 != entry[e].old_header.digest[0]) then
    error "merge read a tile of another image";
  endif;
  entry[e].data[0] := t0;
  entry[e].low_valid := true;
  entry[e].merged := true;
  entry[e].phase := P_FILL;
  entry[e].body_fetch := M_IDLE;
end;

-- A full commit writes its packed body and the tail of the last beat. A
-- tile burst writes the record at its reservation and zeros up to its end,
-- with WSTRB on the reservation only.
ruleset t: tile_t do
rule "memory serves body write"
  entry[e].body_write[t] = M_REQ
==>
var i: image_t;
    n: header_t;
    g: region_t;
    o: unit_t;
    last: unit_t;
    first: unit_t;
begin
  if entry[e].phase != P_WRITE then
    error "body B in an unexpected state";
  endif;
  i := entry[e].image;
  n := entry[e].new_header;
  if entry[e].hdr_failed & !memory[i].header.corrupt then
    error "body written into region 0 over a header that is not poisoned";
  endif;

  if entry[e].kind = K_FULL then
    g := n.region;
    last := ((n.len[0] + n.len[1] + 1) / 2) * 2 - 1;
    for u: unit_t do
      if u <= last then
        if u < n.len[0] then
          store(i, g, u, tag(0, entry[e].data[0]), false);
        elsif u < n.len[0] + n.len[1] then
          store(i, g, u, tag(1, entry[e].data[1]), false);
        else
          store(i, g, u, 0, true);
        endif;
      endif;
    endfor;
  else
    g := tile_region(n, t);
    o := offset(n, t);
    first := o;
    last := o + n.len[t] - 1;
    if WHOLE_BEAT_STROBE = 1 then
      first := (o / 2) * 2;
      last := ((o + n.len[t] + 1) / 2) * 2 - 1;
    endif;
    for u: unit_t do
      if u >= first & u <= last then
        if u >= o & u < o + record_length(entry[e].data[t]) then
          store(i, g, u, tag(t, entry[e].data[t]), false);
        else
          store(i, g, u, 0, true);
        endif;
      endif;
    endfor;
  endif;
  entry[e].body_write[t] := M_DONE;
end;
endruleset;

-- WSTRB covers the changed words of a partial commit. A signature write
-- fails only in a commit that wrote the poisoned header, while no other
-- write of X is in flight, and leaves the signatures as they were.
ruleset fail: boolean do
rule "memory serves signature write"
  entry[e].sig_write = M_REQ
  & (fail -> write_errors_done < WRITE_ERRORS & entry[e].hdr_failed
             & !exists o: entry_t do o != e & entry_busy(o) endexists)
==>
begin
  if entry[e].phase != P_WRITE then
    error "signature B in an unexpected state";
  endif;
  if fail then
    write_errors_done := write_errors_done + 1;
    entry[e].sig_write := M_FAIL;
    return;
  endif;
  for t: tile_t do
    if entry[e].kind != K_PARTIAL | entry[e].changed[t] then
      memory[entry[e].image].sig[t] := entry[e].data[t];
    endif;
  endfor;
  entry[e].sig_write := M_DONE;
end;
endruleset;

-- The header is skipped, and the write is lost although its B was given.
-- The golden image takes what memory holds, SLVERR after a poisoned header,
-- and the cached header of X is dropped in both caches.
rule "commit ends without its header"
  entry[e].phase = P_WRITE & entry[e].sig_write = M_FAIL
  & forall t: tile_t do entry[e].body_write[t] != M_REQ endforall
==>
var i: image_t;
begin
  i := entry[e].image;
  history_error[i][last_b[i]] := memory[i].header.corrupt;
  if memory[i].header.corrupt then
    undefine history[i][last_b[i]];
  elsif memory[i].header.solid then
    history[i][last_b[i]] := memory[i].header.digest;
  else
    for t: tile_t do
      history[i][last_b[i]][t] := tile_at(i, memory[i].header, t);
    endfor;
  endif;
  drop_cache(0);
  if DROP_DISPLAY_ONLY = 0 then
    drop_cache(1);
  endif;
  drop_hazard(e);
  clear_entry(e);
  forget_unreachable();
end;

-- The header goes once every data B has returned, and nothing else of X
-- moves until it lands. Retirement updates a cached header in place and
-- drops the hazard.
rule "header write"
  entry[e].phase = P_WRITE & entry[e].sig_write = M_DONE
  & forall t: tile_t do entry[e].body_write[t] != M_REQ endforall
==>
var i: image_t;
begin
  assert !entry[e].hdr_failed | entry[e].poison_write = M_DONE
         "header before the poisoned header's response";
  assert entry[e].sig_write = M_DONE
         & forall t: tile_t do entry[e].body_write[t] != M_REQ endforall
         "header before its body and signature responses";
  i := entry[e].image;
  memory[i].header := entry[e].new_header;
  if !same(decode(i, memory[i].header), entry[e].data) then
    if entry[e].kind = K_PARTIAL then
      error "partial commit dropped a needed write";
    else
      error "header names a body that does not hold its image";
    endif;
  endif;
  for p: port_t do
    if cache_valid[p] then
      cache_header[p] := entry[e].new_header;
    endif;
  endfor;
  drop_hazard(e);
  clear_entry(e);
  forget_unreachable();
end;
endruleset;

-- CLIENT READS

-- The read is checked when its data is complete, against every image
-- posted from its acceptance on, on the tiles of its mask.
procedure finish_read(failed: boolean);
begin
  if !seen_since(reader.image, reader.oldest, failed, reader.tiles, reader.mask) then
    error "read returned data older than the last B";
  endif;
  reads_done := reads_done + 1;
  clear_reader();
end;

procedure fill_slot(d: sb_t);
var p: port_t;
begin
  p := reader.port;
  for t: tile_t do
    if reader.mask[t] then
      reader.tiles[t] := d[t];
      slot[p].data[t] := d[t];
    endif;
  endfor;
  slot[p].ready := true;
  finish_read(false);
end;

-- One body AR per run of the masked tiles in one region, in tile order, each
-- taking body FIFO credit for its own beats. An AR goes as soon as the FIFO
-- has room for its run.
procedure request_runs();
begin
  while reader.requested < run_count(reader.header, reader.mask)
        & reader.credit + run_beats(reader.header, reader.mask, reader.requested) <= BODY_FIFO do
    reader.credit := reader.credit + run_beats(reader.header, reader.mask, reader.requested);
    reader.requested := reader.requested + 1;
  endwhile;
end;

procedure start_body_fetch(h: header_t);
begin
  reader.header := h;
  reader.run := 0;
  reader.requested := 0;
  reader.credit := 0;
  reader.phase := R_BODY;
  request_runs();
end;

-- A display read takes both tiles and a texture read one of them. A run with
-- a read error has one client read.
ruleset port: port_t; m0: boolean; m1: boolean do
rule "read accepted"
  reads_done < READS & reader.phase = R_IDLE & !hold & (read_errors_done > 0 -> reads_done = 0)
  & port = TEXTURE & (port = 1 -> m0 != m1) & (port = 0 -> m0 & m1)
==>
begin
  reader.phase := R_HAZARD;
  reader.port := port;
  reader.mask[0] := m0;
  reader.mask[1] := m1;
  reader.image := active;
  reader.oldest := last_b[active];
  for e: entry_t do
    reader.waits[e] := entry_busy(e);
    if entry[e].phase = P_FILL then
      entry[e].closed := true;
    endif;
  endfor;
  reader.registered := REGISTER_AT_ACCEPT = 1 | !any_write();
end;
endruleset;

-- A texture piece hits a slot whose mask covers its own.
rule "hazard clear, slot lookup"
  reader.phase = R_HAZARD & forall e: entry_t do !reader.waits[e] endforall
==>
var p: port_t;
begin
  assert reader.registered "reader past its hazard wait is not registered";
  p := reader.port;
  if slot[p].valid & !slot[p].stale
     & forall t: tile_t do reader.mask[t] -> slot[p].mask[t] endforall then
    assert slot[p].ready "hit on a slot still fetching";
    for t: tile_t do
      if reader.mask[t] then
        reader.tiles[t] := slot[p].data[t];
      endif;
    endfor;
    finish_read(false);
    return;
  endif;

  slot[p].valid := true;
  slot[p].stale := any_write();
  slot[p].ready := false;
  slot[p].mask := reader.mask;
  undefine slot[p].data;
  if !cache_valid[p] then
    reader.phase := R_HEADER;
  elsif cache_header[p].solid then
    fill_slot(cache_header[p].digest);
  else
    start_body_fetch(cache_header[p]);
  endif;
end;

-- The header fetch returns in one step and fills the cache of its port in a
-- later one, so a commit that wrote X in between would show.
rule "memory serves header fetch"
  reader.phase = R_HEADER
==>
begin
  reader.header := memory[reader.image].header;
  reader.phase := R_FILL;
end;

-- A corrupt header returns SLVERR and fills neither the cache nor the slot.
rule "header fill"
  reader.phase = R_FILL
==>
var h: header_t;
    p: port_t;
begin
  h := reader.header;
  p := reader.port;
  if h != memory[reader.image].header then
    error "header fill landed after a newer header";
  endif;
  if h.corrupt then
    drop_slot(p);
    finish_read(true);
    return;
  endif;
  cache_valid[p] := true;
  cache_header[p] := h;
  if h.solid then
    fill_slot(h.digest);
  else
    start_body_fetch(h);
  endif;
end;

-- The decoder takes each run as it arrives and returns its credit. The
-- reader stays registered until the last run ends.
rule "memory serves body run"
  reader.phase = R_BODY & reader.run < reader.requested
==>
var h: header_t;
    m: mask_t;
    p: port_t;
begin
  h := reader.header;
  m := reader.mask;
  p := reader.port;
  reader.credit := reader.credit - run_beats(h, m, reader.run);
  for t: tile_t do
    if t >= run_first(h, m, reader.run) & t <= run_last(h, m, reader.run) then
      reader.tiles[t] := tile_at(reader.image, h, t);
      if !h.reused & reader.tiles[t] != h.digest[t] then
        error "reader saw a tile of another image";
      endif;
    endif;
  endfor;
  if reader.run + 1 < run_count(h, m) then
    reader.run := reader.run + 1;
    if UNREGISTER_PER_RUN = 1 then
      reader.registered := false;
    endif;
    request_runs();
    return;
  endif;
  for t: tile_t do
    if m[t] then
      slot[p].data[t] := reader.tiles[t];
    endif;
  endfor;
  slot[p].ready := true;
  finish_read(false);
  forget_unreachable();
end;

-- FRAME

-- The second set of buffers holds a compressed image with a delta mask,
-- taken here so that runs without FRAME do not carry it, or (b = 2) a header
-- of an earlier epoch over a body that has since been reused, which only
-- the epoch compare keeps from being trusted.
ruleset b: 1..2 do
rule "FRAME written"
  frames_done = 0 & !hold & read_errors_done = 0 & resets_done = 0 & write_errors_done = 0
  & TEXTURE = 0
==>
var v: sb_t;
    d: array [tile_t] of boolean;
    p: array [tile_t] of boolean;
begin
  v[0] := (b = 0) ? 0 : 1;
  v[1] := (b = 0) ? 0 : 3 - b;
  d[0] := false;
  d[1] := TILE_ELIM = 1;
  p[0] := false;
  p[1] := false;
  init_image(1, v, 1, d, p);
  if b = 2 then
    memory[1].header.reused := true;
    for t: tile_t do
      write_record(1, tile_region(memory[1].header, t), offset(memory[1].header, t), t, 0);
      history[1][0][t] := 0;
    endfor;
  endif;
  hold := true;
  for e: entry_t do
    if entry[e].phase = P_FILL then
      entry[e].closed := true;
    endif;
  endfor;
end;
endruleset;

rule "FRAME drain complete"
  hold & !any_write() & (GLOBAL_DRAIN = 1 -> reader.phase = R_IDLE)
==>
begin
  active := 1;
  epoch := 1;
  frames_done := 1;
  drop_caches();
  for p: port_t do
    if reader.phase = R_IDLE | reader.phase = R_HAZARD | reader.port != p then
      drop_slot(p);
    else
      slot[p].stale := true;
    endif;
  endfor;
  hold := false;
  forget_unreachable();
end;

-- RESET

-- Memory keeps what it has written and the block forgets the rest,
-- including posted writes and a read in flight. Software programs the same
-- descriptor again, so the epoch comes back to the one in memory.
rule "reset"
  resets_done < RESETS & frames_done = 0 & !hold & write_errors_done = 0
==>
var i: image_t;
begin
  i := active;
  for e: entry_t do
    clear_entry(e);
  endfor;
  if reader.phase != R_IDLE then
    reads_done := reads_done + 1;
  endif;
  clear_reader();
  drop_slots();
  drop_caches();
  resets_done := resets_done + 1;

  for k: version_t do
    undefine history[i][k];
    undefine history_error[i][k];
  endfor;
  last_b[i] := 0;
  history_error[i][0] := memory[i].header.corrupt;
  if memory[i].header.corrupt then
  elsif memory[i].header.solid then
    history[i][0] := memory[i].header.digest;
  else
    for t: tile_t do
      history[i][0][t] := tile_at(i, memory[i].header, t);
    endfor;
  endif;
  forget_unreachable();
end;

rule "quiescent"
  idle() & writes_done = WRITES
  & ((reads_done = READS & (frames_done = 1 | TEXTURE = 1)) | (read_errors_done > 0 & reads_done > 0)
     | ((resets_done > 0 | write_errors_done > 0) & reads_done = READS))
==>
begin
end;

-- PROPERTIES

invariant "memory holds a whole image that was written"
  forall i: image_t do in_use(i) -> holds_posted_image(i) endforall;

invariant "quiescent memory holds the last B"
  idle() -> forall i: image_t do in_use(i) -> memory_matches(i, last_b[i]) endforall;

invariant "quiescent cache matches memory"
  idle() -> forall p: port_t do cache_valid[p] -> cache_header[p] = memory[active].header endforall;

invariant "quiescent slot holds the last B"
  idle()
  -> forall p: port_t do
       (slot[p].valid & !slot[p].stale)
       -> (slot[p].ready & !history_error[active][last_b[active]]
           & forall t: tile_t do
               slot[p].mask[t] -> slot[p].data[t] = history[active][last_b[active]][t]
             endforall)
     endforall;

liveness "everything can drain"
  idle();
