-- Cut to finish within five minutes: no run has a FRAME together with a
-- master error or a reset, or a write error together with a reset, a reset
-- comes only while no read is in flight, never changes both format and body
-- page and changes either only from the first start layout, two read errors
-- only hit one old header read and its retry, a retry that succeeds is
-- followed by no write error, signature writes fail only in a texture run
-- and after the poisoned header, and only header writes can be stored in
-- spite of an error B. Signature prefetch, merge
-- body and client reads never fail. A read and FRAME never start in one
-- cycle, FRAME changes one of format, body page and header buffers, a run
-- from the two-region header has neither FRAME nor reset, and the client
-- writes and start layouts are the first ones of the lists below.

const
  WRITES: 2;
  READS: 1;
  FRAMES: 1;
  RESETS: 1;
  READ_ERRORS: 2;            -- on old header reads, so the retry can fail too
  WRITE_ERRORS: 1;           -- on commit writes

  -- 1 registers a reader at acceptance instead of at the end of its hazard
  -- wait, the earlier form, which deadlocks
  REGISTER_AT_ACCEPT: 0;

  -- 1 places the body in region 0 under a header of another format
  PLACE_BY_FORMAT: 0;

  -- 1 is a surface with tile_elim set (three regions, partial commits),
  -- 0 the two-half surface of the first release
  TILE_ELIM: 1;

  -- A commit that may go partial may also go full, which covers the beat
  -- rule and the run limit. 0 always takes the partial commit.
  EITHER_COMMIT: 0;

  -- Start layouts, first 1 to 4 of: tiles in base and delta region, solid,
  -- a two-region header left from before tile_elim was set, tile 0 in the
  -- delta region over a padded tile 1.
  START_LAYOUTS: 3;

  -- Client writes, the first 1 to 6 of the full writes (1,2), (0,2), (1,1),
  -- (0,0), (0,1), (1,0) and the first 1 to 3 of the partial writes of tile 1
  -- 2, 1, 0. RAW_TILE_0 adds the full writes (2,1), (2,0) and (2,2).
  FULL_INPUTS: 4;
  PARTIAL_INPUTS: 2;
  RAW_TILE_0: 0;

  -- 1 lets FRAME change format and body page together, as a reset can
  FRAME_BOTH: 0;

  -- 1 runs the texture path instead of the display reads: the read is a
  -- texture read of tile 1, the texture cache holds X at the start, a
  -- signature write may fail in a commit that wrote the poisoned header,
  -- and there is no FRAME. make model runs both settings.
  TEXTURE: 0;

  -- Checks of the checks. 1 sends the drop of a commit that ends without its
  -- header to the display cache only, 1 leaves texture readers out of the
  -- write-after-read wait.
  DROP_DISPLAY_ONLY: 0;
  WAR_DISPLAY_ONLY: 0;

type
  -- An SB has two tiles. A tile holds 0 (flat), 1 (coded) or 2 (noise,
  -- stored raw), or 3 when its bytes are unknown (garbage under a changed
  -- descriptor). The SB is solid when both tiles are flat. A full write sets
  -- both tiles and a partial write sets tile 1 only.
  tile_t: 0..1;
  value_t: 0..3;
  content_t: array [tile_t] of value_t;

  -- A region is four units, T is two units and a beat two units. A unit
  -- holds tile * 3 + value of the record that wrote it, and is undefined
  -- when it holds padding, a tail or bytes no header can reach.
  region_t: 0..2;
  unit_t: 0..3;
  length_t: 1..2;
  tag_t: 0..5;

  format_t: 0..1;
  page_t: 0..1;
  epoch_t: 0..1;             -- wraps, as the 8-bit epoch does
  version_t: 0..WRITES;
  token_t: 1..WRITES;        -- allocation number of a write of X
  buffer_t: 0..1;
  commit_t: 0..1;

  descriptor_t: record
    format: format_t;
    page: page_t;
    epoch: epoch_t;
  end;

  -- Length is the reservation R of a three-region header. A solid header
  -- leaves length, delta and raw undefined, and its colour is flat.
  header_t: record
    corrupt: boolean;        -- bad check code, as the poisoned header has
    solid: boolean;
    format: format_t;
    layout: boolean;         -- three regions
    sig_valid: boolean;
    region: region_t;
    len: array [tile_t] of length_t;
    delta: array [tile_t] of boolean;
    raw: array [tile_t] of boolean;
    epoch: epoch_t;
    page: page_t;
    digest: content_t;       -- content the signatures were computed from
    reused: boolean;         -- model only: its bytes now belong to other images
  end;

  status_t: enum { S_NONE, S_PEND, S_RETRY, S_OKAY, S_ERROR };   -- S_RETRY is the second attempt

  outcome_t: enum { O_OKAY, O_ERROR, O_STORED_ERROR };  -- B error after memory stored the write

  buffer_state_t: enum { A_FREE, A_FILL, A_MERGE, A_ENCODE, A_DECIDE, A_READOUT };

  buffer_rec_t: record
    state: buffer_state_t;
    token: token_t;
    first: version_t;        -- first B posted into this buffer
    version: version_t;      -- last B posted into this buffer
    data: content_t;
    low_valid: boolean;      -- tile 0 written or merged
    closed: boolean;
    merged: boolean;
    older_write: boolean;
    prefetched: boolean;
    prefetch: status_t;      -- old signatures and header
    body_fetch: status_t;
    old_sig: content_t;
    old_header: header_t;
  end;

  kind_t: enum { K_FULL, K_PARTIAL, K_SOLID };

  commit_state_t: enum { C_FREE, C_WAIT_READER, C_POISON, C_SIG, C_WAIT_B, C_HEADER };

  commit_rec_t: record
    state: commit_state_t;
    token: token_t;
    version: version_t;
    buffer: buffer_t;
    data: content_t;
    kind: kind_t;
    changed: array [tile_t] of boolean;
    header: header_t;
    poison: boolean;         -- both old header reads failed
    poison_write: status_t;
    body_write: array [tile_t] of status_t;   -- tile bursts, or the body in 0
    sig_write: status_t;
    hdr_write: status_t;
  end;

  reader_state_t: enum { R_IDLE, R_HAZARD, R_FETCH, R_BODY, R_FILLED };

  -- A display read takes both tiles and a texture read one of them.
  mask_t: array [tile_t] of boolean;

  reader_rec_t: record
    state: reader_state_t;
    port: 0..1;              -- 0 slave port (display), 1 texture port
    mask: mask_t;
    oldest: version_t;       -- last B at acceptance
    waits: array [token_t] of boolean;
    fetch: status_t;         -- header, then body runs
    header: header_t;
    run: tile_t;             -- run in flight
    failed: boolean;         -- SLVERR
    tiles: content_t;
  end;

  -- requests the memory can complete in a cycle
  request_t: enum {
    Q_NONE,
    Q_PREFETCH_0, Q_PREFETCH_1,
    Q_MERGE_BODY_0, Q_MERGE_BODY_1,
    Q_BODY_WRITE_0_0, Q_BODY_WRITE_0_1, Q_BODY_WRITE_1_0, Q_BODY_WRITE_1_1,
    Q_SIG_WRITE_0, Q_SIG_WRITE_1,
    Q_HDR_WRITE_0, Q_HDR_WRITE_1, Q_POISON_WRITE_0, Q_POISON_WRITE_1,
    Q_READER_HEADER, Q_READER_BODY
  };

  -- none, a write to another SB that needs a buffer, full writes, partial
  -- writes, full writes with a raw tile 0
  input_t: 0..13;

var
  -- memory
  mem_header: header_t;
  mem_body: array [region_t] of array [unit_t] of tag_t;   -- at the active body page
  mem_sig: content_t;

  -- golden image
  history: array [version_t] of content_t;
  history_error: array [version_t] of boolean;   -- the image reads as SLVERR
  delta_full: array [version_t] of boolean;
  delta_data: array [version_t] of content_t;
  last_b: version_t;

  -- registers
  active: descriptor_t;
  hold: boolean;
  next_format: format_t;
  next_page: page_t;
  next_move: boolean;        -- FRAME moves the header and signature buffers

  -- tables
  buffer: array [buffer_t] of buffer_rec_t;
  commit: array [commit_t] of commit_rec_t;
  reader: reader_rec_t;
  cache_valid: boolean;      -- the header cache of the read's port
  cache_header: header_t;
  tex_slot: record
    valid: boolean;
    stale: boolean;
    ready: boolean;
    mask: mask_t;
    data: content_t;
  end;

  -- budgets
  writes_done: 0..WRITES;
  reads_done: 0..READS;
  frames_done: 0..FRAMES;
  resets_done: 0..RESETS;
  read_errors_done: 0..READ_ERRORS;
  write_errors_done: 0..WRITE_ERRORS;
  start_layout: 1..START_LAYOUTS;

-- CONTENT

function known(c: content_t): boolean;
begin
  return c[0] != 3 & c[1] != 3;
end;

function is_solid(c: content_t): boolean;
begin
  return c[0] = 0 & c[1] = 0;
end;

function matches(golden: content_t; c: content_t): boolean;
begin
  return forall t: tile_t do golden[t] = 3 | golden[t] = c[t] endforall;
end;

function matches_masked(golden: content_t; c: content_t; m: mask_t): boolean;
begin
  return forall t: tile_t do m[t] -> (golden[t] = 3 | golden[t] = c[t]) endforall;
end;

function unknown(): content_t;
var c: content_t;
begin
  for t: tile_t do
    c[t] := 3;
  endfor;
  return c;
end;

function zero(): content_t;
var c: content_t;
begin
  for t: tile_t do
    c[t] := 0;
  endfor;
  return c;
end;

-- LAYOUT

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
  if h.layout & h.delta[t] then
    return (h.region + 1) % 3;
  endif;
  return h.region;
end;

function stored_raw(h: header_t; t: tile_t): boolean;
begin
  if h.layout then
    return h.raw[t];
  endif;
  return h.len[t] = 2;
end;

function single_run(h: header_t): boolean;
begin
  return !h.layout | h.delta[0] = h.delta[1];
end;

-- The runs of a masked read cover its tiles only.
function masked_single_run(h: header_t; m: mask_t): boolean;
begin
  return !m[0] | !m[1] | single_run(h);
end;

function run_first(h: header_t; m: mask_t; r: tile_t): tile_t;
begin
  return (r = 1 | !m[0]) ? 1 : 0;
end;

function run_last(h: header_t; m: mask_t; r: tile_t): tile_t;
begin
  if masked_single_run(h, m) then
    return m[1] ? 1 : 0;
  endif;
  return r;
end;

-- A header makes live the reservation of every tile in the region that
-- holds it, at its own body page. A corrupt or solid header makes no byte
-- live. A header of another format or epoch still does, because its body is
-- the image that a reset to the old descriptor brings back.
function live(h: header_t; g: region_t; u: unit_t): boolean;
begin
  if h.corrupt | h.solid | h.page != active.page then
    return false;
  endif;
  return exists t: tile_t do
    tile_region(h, t) = g & offset(h, t) <= u & u < offset(h, t) + h.len[t]
  endexists;
end;

function tile_at(h: header_t; t: tile_t): value_t;
var g: region_t;
    o: unit_t;
    u: tag_t;
begin
  g := tile_region(h, t);
  o := offset(h, t);
  if isundefined(mem_body[g][o]) then
    return 3;
  endif;
  u := mem_body[g][o];
  if stored_raw(h, t) then
    if u != tag(t, 2) | isundefined(mem_body[g][o + 1]) then
      return 3;
    endif;
    if mem_body[g][o + 1] != tag(t, 2) then
      return 3;
    endif;
    return 2;
  endif;
  if u / 3 != t | u % 3 = 2 then
    return 3;
  endif;
  return u % 3;
end;

-- HELPERS

function faulty(h: header_t): boolean;
begin
  return h.corrupt | (!h.solid & (h.format != active.format | h.layout != (TILE_ELIM = 1)));
end;

-- all-zero header with its check code inverted
function poisoned_header(): header_t;
var h: header_t;
begin
  h.corrupt := true;
  h.solid := false;
  h.format := 0;
  h.layout := false;
  h.sig_valid := false;
  h.region := 0;
  for t: tile_t do
    h.len[t] := 1;
    h.delta[t] := false;
    h.raw[t] := false;
  endfor;
  h.epoch := 0;
  h.page := 0;
  h.digest := zero();
  h.reused := false;
  return h;
end;

-- Bytes a header that is not faulty decodes to under the active descriptor.
-- A header of another body page finds unknown bytes.
function decode(h: header_t): content_t;
var c: content_t;
begin
  if h.solid then
    return h.digest;
  endif;
  if h.page != active.page then
    return unknown();
  endif;
  for t: tile_t do
    c[t] := tile_at(h, t);
  endfor;
  return c;
end;

-- A read of X gets SLVERR with zero data on a faulty header.
function slverr(): boolean;
begin
  return faulty(mem_header);
end;

function decoded(): content_t;
begin
  if slverr() then
    return unknown();
  endif;
  return decode(mem_header);
end;

-- SLVERR matches only a golden image that reads as SLVERR.
function image_matches(k: version_t; failed: boolean; c: content_t): boolean;
begin
  if history_error[k] then
    return failed;
  endif;
  return !failed & matches(history[k], c);
end;

function memory_matches(k: version_t): boolean;
begin
  return image_matches(k, slverr(), decoded());
end;

function poison_in_flight(): boolean;
begin
  return exists c: commit_t do commit[c].state != C_FREE & commit[c].poison endexists;
end;

function buffer_busy(b: buffer_t): boolean;
begin
  return buffer[b].state != A_FREE;
end;

function commit_busy(c: commit_t): boolean;
begin
  return commit[c].state != C_FREE;
end;

function write_in_flight(): boolean;
begin
  return (exists b: buffer_t do buffer_busy(b) endexists)
       | (exists c: commit_t do commit_busy(c) endexists);
end;

function idle(): boolean;
begin
  return !write_in_flight() & reader.state = R_IDLE & !hold;
end;

-- A unit is kept while a header anywhere in the block or in memory can
-- reach it. Bytes no header reaches are forgotten, so states differ only in
-- bytes that some read can return.
function held(h: header_t; g: region_t; u: unit_t): boolean;
begin
  return !isundefined(h.solid) & live(h, g, u);
end;

function reachable(g: region_t; u: unit_t): boolean;
begin
  return live(mem_header, g, u)
       | (cache_valid & held(cache_header, g, u))
       | (reader.state = R_BODY & held(reader.header, g, u))
       | (exists b: buffer_t do buffer_busy(b) & held(buffer[b].old_header, g, u) endexists)
       | (exists c: commit_t do commit_busy(c) & held(commit[c].header, g, u) endexists);
end;

procedure forget_unreachable();
begin
  for g: region_t do
    for u: unit_t do
      if !isundefined(mem_body[g][u]) & !reachable(g, u) then
        undefine mem_body[g][u];
      endif;
    endfor;
  endfor;
end;

procedure clear_buffer(b: buffer_t);
begin
  buffer[b].state := A_FREE;
  undefine buffer[b].token;
  undefine buffer[b].first;
  undefine buffer[b].version;
  undefine buffer[b].data;
  undefine buffer[b].low_valid;
  undefine buffer[b].closed;
  undefine buffer[b].merged;
  undefine buffer[b].older_write;
  undefine buffer[b].prefetched;
  buffer[b].prefetch := S_NONE;
  buffer[b].body_fetch := S_NONE;
  undefine buffer[b].old_sig;
  undefine buffer[b].old_header;
end;

-- flags of the fill stage
procedure leave_fill(b: buffer_t);
begin
  undefine buffer[b].low_valid;
  undefine buffer[b].closed;
  undefine buffer[b].older_write;
  undefine buffer[b].prefetched;
end;

-- the commit entry holds all that read-out needs
procedure enter_readout(b: buffer_t);
begin
  buffer[b].state := A_READOUT;
  undefine buffer[b].merged;
  buffer[b].prefetch := S_NONE;
  undefine buffer[b].old_sig;
  undefine buffer[b].old_header;
end;

procedure clear_commit(c: commit_t);
begin
  commit[c].state := C_FREE;
  undefine commit[c].token;
  undefine commit[c].version;
  undefine commit[c].buffer;
  undefine commit[c].data;
  undefine commit[c].kind;
  undefine commit[c].changed;
  undefine commit[c].header;
  undefine commit[c].poison;
  commit[c].poison_write := S_NONE;
  for t: tile_t do
    commit[c].body_write[t] := S_NONE;
  endfor;
  commit[c].sig_write := S_NONE;
  commit[c].hdr_write := S_NONE;
end;

procedure clear_reader();
begin
  reader.state := R_IDLE;
  undefine reader.port;
  undefine reader.mask;
  undefine reader.oldest;
  for t: token_t do
    reader.waits[t] := false;
  endfor;
  reader.fetch := S_NONE;
  undefine reader.header;
  undefine reader.run;
  undefine reader.failed;
  undefine reader.tiles;
end;

procedure drop_cache();
begin
  cache_valid := false;
  undefine cache_header;
end;

procedure drop_tex_slot();
begin
  tex_slot.valid := false;
  undefine tex_slot.stale;
  undefine tex_slot.ready;
  undefine tex_slot.mask;
  undefine tex_slot.data;
end;

-- A new descriptor with another body page sees none of the old bytes.
procedure set_descriptor(f: format_t; p: page_t);
begin
  if p != active.page then
    undefine mem_body;
  endif;
  active.format := f;
  active.page := p;
end;

-- Golden image restarts from what memory holds.
procedure rebase_history();
begin
  for k: version_t do
    undefine history[k];
    undefine history_error[k];
    undefine delta_full[k];
    undefine delta_data[k];
  endfor;
  history[0] := decoded();
  history_error[0] := slverr();
  last_b := 0;
end;

function apply(prior: content_t; full: boolean; d: content_t): content_t;
var c: content_t;
begin
  c := d;
  if full then
  elsif isundefined(prior[0]) then
    undefine c[0];
  else
    c[0] := prior[0];
  endif;
  return c;
end;

-- Writes posted after version base are applied again on top of it.
procedure replay_history(base: version_t);
begin
  for k: version_t do
    if k > base & k <= last_b then
      history[k] := apply(history[k - 1], delta_full[k], delta_data[k]);
      history_error[k] := false;
    endif;
  endfor;
end;

-- A write of X left the pipeline (eliminated or retired).
procedure drop_hazard(t: token_t);
begin
  for b: buffer_t do
    if buffer[b].state = A_FILL then
      buffer[b].older_write := false;
    endif;
  endfor;
  reader.waits[t] := false;
end;

procedure register_reader(port: 0..1; t: tile_t);
begin
  reader.state := R_HAZARD;
  reader.port := port;
  for u: tile_t do
    reader.mask[u] := port = 0 | u = t;
  endfor;
  reader.oldest := last_b;
  for b: buffer_t do
    if buffer_busy(b) then
      reader.waits[buffer[b].token] := true;
      if buffer[b].state = A_FILL then
        buffer[b].closed := true;
      endif;
    endif;
  endfor;
  for c: commit_t do
    if commit_busy(c) then
      reader.waits[commit[c].token] := true;
    endif;
  endfor;
end;

-- A reader is registered from the end of its hazard wait until its body
-- fetch has ended.
function reader_registered(): boolean;
begin
  if REGISTER_AT_ACCEPT = 1 then
    return reader.state != R_IDLE;
  endif;
  return reader.state = R_FETCH | reader.state = R_BODY | reader.state = R_FILLED;
end;

-- The write-after-read wait sees the readers of both fronts.
function reader_blocks(): boolean;
begin
  return reader_registered() & (WAR_DISPLAY_ONLY = 0 | reader.port = 0);
end;

-- START

-- A compressed old SB differs from every compressed SB a full write makes
-- only in its layout, so the first commit sees both tiles change or stay.
-- The two-region header differs from the surface in its layout bit alone.
-- In a texture run the cache is the texture cache, which holds the header
-- from an earlier texture read, and the display cache, which no read fills,
-- is left out, so X is cached on the texture path only.
ruleset layout: 1..START_LAYOUTS do
startstate "memory holds the previous frame"
var c: content_t;
begin
  active.format := 0;
  active.page := 0;
  active.epoch := 1;
  hold := false;
  undefine next_format;
  undefine next_page;
  undefine next_move;

  switch layout
  case 1:
    c[0] := 1;
    c[1] := 2;
  case 2:
    c := zero();
  else
    c[0] := 1;
    c[1] := 1;
  endswitch;
  mem_header.corrupt := false;
  mem_header.solid := is_solid(c);
  mem_header.format := 0;
  mem_header.layout := TILE_ELIM = 1 & layout != 3;
  mem_header.sig_valid := true;
  mem_header.region := (layout = 3) ? 1 : 0;
  mem_header.epoch := 1;
  mem_header.page := 0;
  mem_header.digest := c;
  mem_header.reused := false;
  undefine mem_body;
  if !is_solid(c) then
    for t: tile_t do
      mem_header.len[t] := ((layout = 4 & t = 1) | c[t] = 2) ? 2 : 1;
      mem_header.raw[t] := mem_header.layout & c[t] = 2;
    endfor;
    mem_header.delta[0] := TILE_ELIM = 1 & layout = 4;
    mem_header.delta[1] := TILE_ELIM = 1 & layout = 1;
    for t: tile_t do
      mem_body[tile_region(mem_header, t)][offset(mem_header, t)] := tag(t, c[t]);
      if c[t] = 2 then
        mem_body[tile_region(mem_header, t)][offset(mem_header, t) + 1] := tag(t, c[t]);
      endif;
    endfor;
  endif;
  mem_sig := c;

  for b: buffer_t do
    clear_buffer(b);
  endfor;
  for k: commit_t do
    clear_commit(k);
  endfor;
  clear_reader();
  drop_cache();
  drop_tex_slot();
  if TEXTURE = 1 then
    cache_valid := true;
    cache_header := mem_header;
  endif;
  rebase_history();
  writes_done := 0;
  reads_done := 0;
  frames_done := 0;
  resets_done := 0;
  read_errors_done := 0;
  write_errors_done := 0;
  start_layout := layout;
end;
endruleset;

-- COMMIT ENGINE STEP

-- Write error: the write is lost and memory keeps what it had stored, so the
-- golden image restarts from memory at this write's version.
procedure lose_commit(c: commit_t);
var t: token_t;
begin
  if DROP_DISPLAY_ONLY = 0 | TEXTURE = 0 then
    drop_cache();
  endif;
  history[commit[c].version] := decoded();
  history_error[commit[c].version] := slverr();
  replay_history(commit[c].version);
  if !isundefined(commit[c].buffer) then
    clear_buffer(commit[c].buffer);
  endif;
  t := commit[c].token;
  clear_commit(c);
  drop_hazard(t);
end;

-- The body, or every tile burst, leaves the buffer, then the buffer is
-- free. A solid SB writes its signatures only.
procedure data_write(c: commit_t);
var b: buffer_t;
begin
  if commit[c].kind = K_SOLID then
    commit[c].sig_write := S_PEND;
    commit[c].state := C_WAIT_B;
    return;
  endif;
  for t: tile_t do
    if (commit[c].kind = K_FULL) ? (t = 0) : commit[c].changed[t] then
      commit[c].body_write[t] := S_PEND;
    endif;
  endfor;
  b := commit[c].buffer;
  assert buffer[b].state = A_READOUT "read-out from a buffer in the wrong state";
  clear_buffer(b);
  undefine commit[c].buffer;
  commit[c].state := C_SIG;
end;

function body_pending(c: commit_t): boolean;
begin
  return exists t: tile_t do commit[c].body_write[t] = S_PEND endexists;
end;

function body_failed(c: commit_t): boolean;
begin
  return exists t: tile_t do commit[c].body_write[t] = S_ERROR endexists;
end;

procedure commit_step(c: commit_t);
var t: token_t;
begin
  switch commit[c].state
  -- The first write (poisoned header, body or first tile burst, or
  -- signatures of a solid SB) waits while a reader of X is registered.
  case C_WAIT_READER:
    if reader_blocks() then
      return;
    endif;
    if commit[c].poison then
      commit[c].poison_write := S_PEND;
      commit[c].state := C_POISON;
      return;
    endif;
    data_write(c);

  -- data writes go only after an OKAY
  case C_POISON:
    if commit[c].poison_write = S_PEND then
      return;
    endif;
    if commit[c].poison_write = S_ERROR then
      lose_commit(c);
      return;
    endif;
    data_write(c);

  case C_SIG:
    commit[c].sig_write := S_PEND;
    commit[c].state := C_WAIT_B;

  case C_WAIT_B:
    if body_pending(c) | commit[c].sig_write = S_PEND then
      return;
    endif;
    if body_failed(c) | commit[c].sig_write = S_ERROR then
      -- header skipped
      lose_commit(c);
      return;
    endif;
    commit[c].hdr_write := S_PEND;
    commit[c].state := C_HEADER;

  case C_HEADER:
    if commit[c].hdr_write = S_ERROR then
      lose_commit(c);
    elsif commit[c].hdr_write = S_OKAY then
      if cache_valid then
        cache_header := commit[c].header;
      endif;
      t := commit[c].token;
      clear_commit(c);
      drop_hazard(t);
    endif;

  else
  endswitch;
end;

-- BUFFER STEP

-- Elimination and partial commits trust the old header and signatures.
function trusted(b: buffer_t): boolean;
var h: header_t;
begin
  if buffer[b].prefetch != S_OKAY then
    return false;
  endif;
  h := buffer[b].old_header;
  return known(buffer[b].data) & !h.corrupt
       & buffer[b].old_sig = h.digest
       & h.sig_valid
       & h.format = active.format
       & h.layout = (TILE_ELIM = 1)
       & h.epoch = active.epoch
       & h.page = active.page;
end;

function eliminate(b: buffer_t): boolean;
begin
  return !buffer[b].merged & trusted(b) & buffer[b].data = buffer[b].old_sig;
end;

function changed_tile(b: buffer_t; t: tile_t): boolean;
begin
  return buffer[b].data[t] != buffer[b].old_sig[t];
end;

-- A changed tile fits when its record is no longer than the reservation,
-- so a raw tile fits only a raw-size reservation.
function partial_allowed(b: buffer_t): boolean;
var h: header_t;
begin
  if TILE_ELIM = 0 | !trusted(b) then
    return false;
  endif;
  h := buffer[b].old_header;
  return !h.solid & !is_solid(buffer[b].data)
       & (exists t: tile_t do changed_tile(b, t) endexists)
       & forall t: tile_t do
           changed_tile(b, t) -> record_length(buffer[b].data[t]) <= h.len[t]
         endforall;
end;

-- Region of a full or solid commit: the free region, or region 0 after a
-- failed or corrupt old header. A format mismatch leaves the region field
-- valid. Taking region 0 for it could overwrite the live body, which a
-- reset then exposes.
function full_region(b: buffer_t): region_t;
var h: header_t;
begin
  if buffer[b].prefetch = S_ERROR then
    return 0;
  endif;
  h := buffer[b].old_header;
  if h.corrupt | (PLACE_BY_FORMAT = 1 & faulty(h)) then
    return 0;
  endif;
  if TILE_ELIM = 1 then
    return (h.region + 2) % 3;
  endif;
  return 1 - h.region;
end;

procedure buffer_step(b: buffer_t; go_full: boolean);
var h: header_t;
    n: header_t;
    d: content_t;
    k: commit_t;
    found: boolean;
    whole: boolean;
    t: token_t;
begin
  switch buffer[b].state
  case A_FILL:
    if buffer[b].older_write then
      return;
    endif;
    if !buffer[b].prefetched then
      buffer[b].prefetched := true;
      buffer[b].prefetch := S_PEND;
      return;
    endif;
    if !buffer[b].closed | (buffer[b].prefetch != S_OKAY & buffer[b].prefetch != S_ERROR) then
      return;
    endif;
    whole := buffer[b].low_valid;
    leave_fill(b);
    if whole then
      buffer[b].state := A_ENCODE;
      return;
    endif;

    -- merge
    if buffer[b].prefetch = S_ERROR then
      buffer[b].data[0] := 0;
      buffer[b].merged := true;
      buffer[b].state := A_ENCODE;

      -- The old bytes are lost, as with a write error, so the golden image
      -- takes the zeros.
      for v: version_t do
        if v >= buffer[b].first & v <= buffer[b].version then
          history[v][0] := 0;
          history_error[v] := false;
        endif;
      endfor;
      replay_history(buffer[b].version);
      return;
    endif;
    h := buffer[b].old_header;
    if h.solid then
      buffer[b].data[0] := h.digest[0];
      buffer[b].merged := true;
      buffer[b].state := A_ENCODE;
    elsif faulty(h) then
      buffer[b].data[0] := 0;
      buffer[b].merged := true;
      buffer[b].state := A_ENCODE;
    else
      buffer[b].body_fetch := S_PEND;
      buffer[b].state := A_MERGE;
    endif;

  case A_MERGE:
    if buffer[b].body_fetch = S_OKAY then
      buffer[b].merged := true;
      buffer[b].body_fetch := S_NONE;
      buffer[b].state := A_ENCODE;
    endif;

  case A_ENCODE:
    buffer[b].state := A_DECIDE;

  -- elimination, then a partial commit, then a full or solid one
  case A_DECIDE:
    if eliminate(b) then
      if slverr() | !matches(buffer[b].data, decoded()) | !known(decoded()) then
        error "elimination dropped a needed write";
      endif;
      t := buffer[b].token;
      clear_buffer(b);
      drop_hazard(t);
      forget_unreachable();
      return;
    endif;

    found := false;
    for c: commit_t do
      if !found & !commit_busy(c) then
        found := true;
        k := c;
      endif;
    endfor;
    if !found then
      return;
    endif;

    h := buffer[b].old_header;
    d := buffer[b].data;
    n.corrupt := false;
    n.format := active.format;
    n.layout := TILE_ELIM = 1;
    n.sig_valid := true;
    n.epoch := active.epoch;
    n.page := active.page;
    n.digest := d;
    n.reused := false;
    if partial_allowed(b) & !go_full then
      commit[k].kind := K_PARTIAL;
      n.solid := false;
      n.region := h.region;
      n.len := h.len;
      for t: tile_t do
        commit[k].changed[t] := changed_tile(b, t);
        n.delta[t] := h.delta[t] != changed_tile(b, t);
        if changed_tile(b, t) then
          n.raw[t] := d[t] = 2;
        else
          n.raw[t] := h.raw[t];
        endif;
      endfor;
    elsif is_solid(d) then
      commit[k].kind := K_SOLID;
      n.solid := true;
      n.region := full_region(b);
    else
      commit[k].kind := K_FULL;
      n.solid := false;
      n.region := full_region(b);
      for t: tile_t do
        n.len[t] := record_length(d[t]);
        n.delta[t] := false;
        n.raw[t] := TILE_ELIM = 1 & d[t] = 2;
      endfor;
    endif;

    commit[k].state := C_WAIT_READER;
    commit[k].token := buffer[b].token;
    commit[k].version := buffer[b].version;
    commit[k].data := d;
    commit[k].poison := buffer[b].prefetch = S_ERROR;
    commit[k].header := n;
    if is_solid(d) then
      clear_buffer(b);
    else
      commit[k].buffer := b;
      enter_readout(b);
    endif;
    forget_unreachable();

  else
  endswitch;
end;

-- MEMORY

procedure store(g: region_t; u: unit_t; x: tag_t; blank: boolean);
begin
  if live(mem_header, g, u) then
    error "write touches a byte that the header in memory makes live";
  endif;
  if blank then
    undefine mem_body[g][u];
  else
    mem_body[g][u] := x;
  endif;
end;

-- A tile of unknown bytes is written as unknown bytes.
procedure store_tile(g: region_t; u: unit_t; t: tile_t; v: value_t);
begin
  store(g, u, (v = 3) ? 0 : tag(t, v), v = 3);
end;

-- A full commit writes its packed body and the tail of the last beat. A
-- tile burst writes the record at its reservation and zeros up to its end,
-- with WSTRB on the reservation only.
procedure write_body(c: commit_t; t: tile_t);
var n: header_t;
    g: region_t;
    o: unit_t;
    last: unit_t;
    d: content_t;
begin
  n := commit[c].header;
  d := commit[c].data;
  if commit[c].kind = K_FULL then
    g := n.region;
    last := ((n.len[0] + n.len[1] + 1) / 2) * 2 - 1;
    for u: unit_t do
      if u <= last then
        if u < n.len[0] then
          store_tile(g, u, 0, d[0]);
        elsif u < n.len[0] + n.len[1] then
          store_tile(g, u, 1, d[1]);
        else
          store(g, u, 0, true);
        endif;
      endif;
    endfor;
  else
    g := tile_region(n, t);
    o := offset(n, t);
    for u: unit_t do
      if u >= o & u < o + n.len[t] then
        if u < o + record_length(d[t]) then
          store_tile(g, u, t, d[t]);
        else
          store(g, u, 0, true);
        endif;
      endif;
    endfor;
  endif;
end;

-- A request completes at once: a read returns its data, a write is applied
-- and its B returns. An error B may come after memory stored the write.
procedure serve(q: request_t; outcome: outcome_t);
var b: buffer_t;
    c: commit_t;
    t: tile_t;
    h: header_t;
    v: content_t;
    stored: boolean;
    status: status_t;
begin
  stored := outcome != O_ERROR;
  status := (outcome = O_OKAY) ? S_OKAY : S_ERROR;

  switch q
  -- Nothing writes X while a buffer prefetches, so the signature and header
  -- reads complete together. The first error reissues the header read from
  -- the same slot.
  case Q_PREFETCH_0, Q_PREFETCH_1:
    b := (q = Q_PREFETCH_0) ? 0 : 1;
    if buffer[b].prefetch != S_PEND & buffer[b].prefetch != S_RETRY then
      error "prefetch data with no fetch";
    endif;
    buffer[b].old_sig := mem_sig;
    if outcome = O_OKAY then
      buffer[b].old_header := mem_header;
      buffer[b].prefetch := S_OKAY;
    elsif buffer[b].prefetch = S_PEND then
      buffer[b].prefetch := S_RETRY;
    else
      buffer[b].prefetch := S_ERROR;
    endif;

  -- The merge fetches every run of the old body at once: nothing else of X
  -- moves while a buffer merges.
  case Q_MERGE_BODY_0, Q_MERGE_BODY_1:
    b := (q = Q_MERGE_BODY_0) ? 0 : 1;
    if buffer[b].body_fetch != S_PEND | buffer[b].state != A_MERGE then
      error "merge body with no fetch";
    endif;
    h := buffer[b].old_header;
    v := decode(h);
    buffer[b].data[0] := v[0];
    if h.page = active.page & !h.reused & buffer[b].data[0] != h.digest[0] then
      error "merge read a tile of another image";
    endif;
    buffer[b].body_fetch := S_OKAY;

  case Q_POISON_WRITE_0, Q_POISON_WRITE_1:
    c := (q = Q_POISON_WRITE_0) ? 0 : 1;
    if commit[c].poison_write != S_PEND then error "poisoned header B with no write"; endif;
    if stored then
      mem_header := poisoned_header();
    endif;
    commit[c].poison_write := status;

  case Q_BODY_WRITE_0_0, Q_BODY_WRITE_0_1, Q_BODY_WRITE_1_0, Q_BODY_WRITE_1_1:
    c := (q = Q_BODY_WRITE_0_0 | q = Q_BODY_WRITE_0_1) ? 0 : 1;
    t := (q = Q_BODY_WRITE_0_0 | q = Q_BODY_WRITE_1_0) ? 0 : 1;
    if commit[c].body_write[t] != S_PEND then error "body B with no write"; endif;
    if commit[c].poison & commit[c].poison_write != S_OKAY then
      error "body written before the poisoned header's OKAY";
    endif;
    if stored then
      write_body(c, t);
    endif;
    commit[c].body_write[t] := status;

  -- WSTRB covers the changed words of a partial commit.
  case Q_SIG_WRITE_0, Q_SIG_WRITE_1:
    c := (q = Q_SIG_WRITE_0) ? 0 : 1;
    if commit[c].sig_write != S_PEND then error "signature B with no write"; endif;
    if commit[c].poison & commit[c].poison_write != S_OKAY then
      error "signatures written before the poisoned header's OKAY";
    endif;
    if stored then
      for t: tile_t do
        if commit[c].kind != K_PARTIAL | commit[c].changed[t] then
          mem_sig[t] := commit[c].data[t];
        endif;
      endfor;
    endif;
    commit[c].sig_write := status;

  case Q_HDR_WRITE_0, Q_HDR_WRITE_1:
    c := (q = Q_HDR_WRITE_0) ? 0 : 1;
    if commit[c].hdr_write != S_PEND then error "header B with no write"; endif;
    if commit[c].sig_write != S_OKAY
       | exists t: tile_t do commit[c].body_write[t] != S_NONE & commit[c].body_write[t] != S_OKAY endexists then
      error "header written before its body and signature responses";
    endif;
    if stored then
      mem_header := commit[c].header;
      if decode(mem_header) != commit[c].data then
        if commit[c].kind = K_PARTIAL then
          error "partial commit dropped a needed write";
        else
          error "header names a body that does not hold its image";
        endif;
      endif;
    endif;
    commit[c].hdr_write := status;

  case Q_READER_HEADER:
    if reader.fetch != S_PEND | reader.state != R_FETCH then error "header fill with no fetch"; endif;
    reader.header := mem_header;
    reader.fetch := S_OKAY;

  -- Runs of tiles in one region, one AR each in tile order on one ID, so
  -- they return in order.
  case Q_READER_BODY:
    if reader.fetch != S_PEND | reader.state != R_BODY then error "body beat with no fetch"; endif;
    h := reader.header;
    for t: tile_t do
      if t >= run_first(h, reader.mask, reader.run) & t <= run_last(h, reader.mask, reader.run) then
        reader.tiles[t] := tile_at(h, t);
        if h.page = active.page & !h.reused & reader.tiles[t] != h.digest[t] then
          error "reader saw a tile of another image";
        endif;
      endif;
    endfor;
    if reader.run = 0 & !masked_single_run(h, reader.mask) then
      reader.run := 1;
    else
      reader.fetch := S_OKAY;
    endif;

  else
  endswitch;
  forget_unreachable();
end;

function pending(q: request_t): boolean;
begin
  switch q
  case Q_NONE: return true;
  case Q_PREFETCH_0: return buffer[0].prefetch = S_PEND | buffer[0].prefetch = S_RETRY;
  case Q_PREFETCH_1: return buffer[1].prefetch = S_PEND | buffer[1].prefetch = S_RETRY;
  case Q_MERGE_BODY_0: return buffer[0].body_fetch = S_PEND;
  case Q_MERGE_BODY_1: return buffer[1].body_fetch = S_PEND;
  case Q_POISON_WRITE_0: return commit[0].poison_write = S_PEND;
  case Q_POISON_WRITE_1: return commit[1].poison_write = S_PEND;
  case Q_BODY_WRITE_0_0: return commit[0].body_write[0] = S_PEND;
  case Q_BODY_WRITE_0_1: return commit[0].body_write[1] = S_PEND;
  case Q_BODY_WRITE_1_0: return commit[1].body_write[0] = S_PEND;
  case Q_BODY_WRITE_1_1: return commit[1].body_write[1] = S_PEND;
  case Q_SIG_WRITE_0: return commit[0].sig_write = S_PEND;
  case Q_SIG_WRITE_1: return commit[1].sig_write = S_PEND;
  case Q_HDR_WRITE_0: return commit[0].hdr_write = S_PEND;
  case Q_HDR_WRITE_1: return commit[1].hdr_write = S_PEND;
  case Q_READER_HEADER: return reader.state = R_FETCH & reader.fetch = S_PEND;
  case Q_READER_BODY: return reader.state = R_BODY & reader.fetch = S_PEND;
  endswitch;
end;

function is_header_fetch(q: request_t): boolean;
begin
  return q = Q_PREFETCH_0 | q = Q_PREFETCH_1;
end;

function retrying(q: request_t): boolean;
begin
  return (q = Q_PREFETCH_0 & buffer[0].prefetch = S_RETRY)
       | (q = Q_PREFETCH_1 & buffer[1].prefetch = S_RETRY);
end;

function is_header_write(q: request_t): boolean;
begin
  return q = Q_POISON_WRITE_0 | q = Q_POISON_WRITE_1 | q = Q_HDR_WRITE_0 | q = Q_HDR_WRITE_1;
end;

function is_signature_write(q: request_t): boolean;
begin
  return q = Q_SIG_WRITE_0 | q = Q_SIG_WRITE_1;
end;

function poisoned_signature_write(q: request_t): boolean;
begin
  return TEXTURE = 1
       & ((q = Q_SIG_WRITE_0 & commit[0].poison) | (q = Q_SIG_WRITE_1 & commit[1].poison));
end;

function is_commit_write(q: request_t): boolean;
begin
  return q = Q_POISON_WRITE_0 | q = Q_POISON_WRITE_1
       | q = Q_BODY_WRITE_0_0 | q = Q_BODY_WRITE_0_1 | q = Q_BODY_WRITE_1_0 | q = Q_BODY_WRITE_1_1
       | q = Q_SIG_WRITE_0 | q = Q_SIG_WRITE_1
       | q = Q_HDR_WRITE_0 | q = Q_HDR_WRITE_1;
end;

-- SLAVE WRITE FRONT

function input_full(i: input_t): boolean;
begin
  return (i >= 2 & i <= 7) | i >= 11;
end;

function input_enabled(i: input_t): boolean;
begin
  return i <= 1 | (i >= 2 & i <= 7 & i - 2 < FULL_INPUTS) | (i >= 8 & i <= 10 & i - 8 < PARTIAL_INPUTS)
       | (i >= 11 & RAW_TILE_0 = 1);
end;

function input_data(i: input_t): content_t;
var c: content_t;
begin
  switch i
  case 2:  c[0] := 1; c[1] := 2;
  case 3:  c[0] := 0; c[1] := 2;
  case 4:  c[0] := 1; c[1] := 1;
  case 5:  c[0] := 0; c[1] := 0;
  case 6:  c[0] := 0; c[1] := 1;
  case 7:  c[0] := 1; c[1] := 0;
  case 8:  c[0] := 0; c[1] := 2;
  case 9:  c[0] := 0; c[1] := 1;
  case 10: c[0] := 0; c[1] := 0;
  case 11: c[0] := 2; c[1] := 1;
  case 12: c[0] := 2; c[1] := 0;
  else     c[0] := 2; c[1] := 2;
  endswitch;
  return c;
end;

function can_accept(i: input_t): boolean;
begin
  if i = 0 then return true; endif;
  if i = 1 then
    return exists b: buffer_t do buffer[b].state = A_FILL & !buffer[b].closed endexists;
  endif;
  if hold | writes_done = WRITES then return false; endif;
  return (exists b: buffer_t do buffer[b].state = A_FILL & !buffer[b].closed endexists)
       | (exists b: buffer_t do !buffer_busy(b) endexists);
end;

procedure accept(i: input_t);
var joined: boolean;
    full: boolean;
    older: boolean;
    v: content_t;
begin
  if i = 0 then return; endif;

  -- a write to another SB finds no free buffer and closes the FILL one
  if i = 1 then
    for b: buffer_t do
      if buffer[b].state = A_FILL then
        buffer[b].closed := true;
      endif;
    endfor;
    return;
  endif;

  full := input_full(i);
  v := input_data(i);
  older := write_in_flight();

  joined := false;
  for b: buffer_t do
    if !joined & buffer[b].state = A_FILL & !buffer[b].closed then
      joined := true;
      buffer[b].data := apply(buffer[b].data, full, v);
      buffer[b].low_valid := buffer[b].low_valid | full;
      buffer[b].closed := buffer[b].low_valid;
      buffer[b].version := last_b + 1;
    endif;
  endfor;

  for b: buffer_t do
    if !joined & !buffer_busy(b) then
      joined := true;
      buffer[b].state := A_FILL;
      buffer[b].token := writes_done + 1;
      buffer[b].first := last_b + 1;
      buffer[b].version := last_b + 1;
      buffer[b].data := v;
      if !full then
        undefine buffer[b].data[0];
      endif;
      buffer[b].low_valid := full;
      buffer[b].closed := full;
      buffer[b].merged := false;
      buffer[b].older_write := older;
      buffer[b].prefetched := false;
      if tex_slot.valid then
        tex_slot.stale := true;
      endif;
    endif;
  endfor;

  -- posted B
  delta_full[last_b + 1] := full;
  delta_data[last_b + 1] := v;
  history[last_b + 1] := apply(history[last_b], full, v);
  history_error[last_b + 1] := false;
  last_b := last_b + 1;
  writes_done := writes_done + 1;
end;

-- READER

function read_is_current(): boolean;
begin
  return exists k: version_t do
    k >= reader.oldest & k <= last_b
    & (history_error[k] ? reader.failed
                        : !reader.failed & matches_masked(history[k], reader.tiles, reader.mask))
  endexists;
end;

-- A read starts on the display port, or in a texture run on the texture
-- port for tile 1. A texture read takes its header from the texture cache
-- when it holds X, and a fetched header fills the cache in the next cycle.
procedure reader_step(start: boolean);
var h: header_t;
begin
  switch reader.state
  case R_IDLE:
    if start & !hold & reads_done < READS then
      register_reader(TEXTURE, 1);
    endif;
  case R_HAZARD:
    if forall t: token_t do !reader.waits[t] endforall then
      if reader.port = 1 then
        tex_slot.valid := true;
        tex_slot.stale := write_in_flight();
        tex_slot.ready := false;
        tex_slot.mask := reader.mask;
        undefine tex_slot.data;
      endif;
      reader.state := R_FETCH;
      if reader.port = 1 & cache_valid then
        reader.header := cache_header;
        reader.fetch := S_OKAY;
      else
        reader.fetch := S_PEND;
      endif;
    endif;
  case R_FETCH:
    if reader.fetch = S_OKAY then
      h := reader.header;
      if h != mem_header then
        error "header fill landed after a newer header";
      endif;
      cache_valid := true;
      cache_header := h;
      reader.failed := faulty(h);
      if reader.failed then
        reader.tiles := unknown();
        reader.state := R_FILLED;
      elsif h.solid then
        reader.tiles := h.digest;
        reader.state := R_FILLED;
      else
        reader.run := 0;
        reader.fetch := S_PEND;
        reader.state := R_BODY;
      endif;
    endif;
  case R_BODY:
    if reader.fetch = S_OKAY then
      reader.state := R_FILLED;
    endif;
  case R_FILLED:
    -- body fetch ended
    if !read_is_current() then
      error "read returned data older than the last B";
    endif;
    if reader.port = 1 then
      if reader.failed then
        drop_tex_slot();
      else
        tex_slot.ready := true;
        for t: tile_t do
          if reader.mask[t] then
            tex_slot.data[t] := reader.tiles[t];
          endif;
        endfor;
      endif;
    endif;
    clear_reader();
    reads_done := reads_done + 1;
  endswitch;
end;

-- FRAME

-- The header and signature buffers that FRAME 5 moves to hold a header of an
-- earlier descriptor with the same format and body page, whose bytes later
-- commits have since reused.
procedure move_header_buffers();
var h: header_t;
begin
  h.corrupt := false;
  h.solid := false;
  h.format := active.format;
  h.layout := TILE_ELIM = 1;
  h.sig_valid := true;
  h.region := 1;
  for t: tile_t do
    h.len[t] := 1;
    h.raw[t] := false;
  endfor;
  h.delta[0] := false;
  h.delta[1] := TILE_ELIM = 1;
  h.epoch := active.epoch;   -- the epoch before this FRAME
  h.page := active.page;
  h.digest[0] := 1;
  h.digest[1] := 1;
  h.reused := true;
  mem_header := h;
  mem_sig := h.digest;
end;

procedure frame_step(frame: 0..5);
begin
  if frame != 0 & !hold & frames_done < FRAMES then
    hold := true;
    next_move := frame = 5;
    next_format := (frame = 5) ? active.format : (frame - 1) / 2;
    next_page := (frame = 5) ? active.page : (frame - 1) % 2;
    for b: buffer_t do
      if buffer[b].state = A_FILL then
        buffer[b].closed := true;
      endif;
    endfor;
    return;
  endif;
  if hold & !write_in_flight() & reader.state = R_IDLE then
    set_descriptor(next_format, next_page);
    if next_move then
      move_header_buffers();
    endif;
    active.epoch := 1 - active.epoch;
    undefine next_format;
    undefine next_page;
    undefine next_move;
    drop_cache();
    drop_tex_slot();
    hold := false;
    frames_done := frames_done + 1;
    rebase_history();
    forget_unreachable();
  endif;
end;

-- CLOCK

-- Responses arrive between clock edges and are seen by the next cycle, so
-- the memory rules and the clock rule interleave freely.
--
-- Master errors and FRAME never meet in one run, nor write errors and reset.
-- Both read errors hit one old header read, and a retry that succeeds is
-- followed by no write error. A signature write fails only in a texture run
-- and after the poisoned header, because elsewhere its error ends the commit
-- as a body write error does.
ruleset q: request_t; outcome: outcome_t do
rule "memory completes a request"
  q != Q_NONE & pending(q)
  & (outcome != O_OKAY -> frames_done = 0 & !hold)
  & (outcome = O_ERROR
     -> (is_header_fetch(q) & read_errors_done < READ_ERRORS
         & (read_errors_done = 1 -> retrying(q)))
      | (is_commit_write(q) & (!is_signature_write(q) | poisoned_signature_write(q))
         & write_errors_done < WRITE_ERRORS & read_errors_done != 1 & resets_done = 0))
  & (outcome = O_STORED_ERROR
     -> is_header_write(q) & write_errors_done < WRITE_ERRORS & read_errors_done != 1
        & resets_done = 0)
==>
begin
  serve(q, outcome);
  if outcome != O_OKAY then
    if is_header_fetch(q) then
      read_errors_done := read_errors_done + 1;
    else
      write_errors_done := write_errors_done + 1;
    endif;
  endif;
end;
endruleset;

-- Event 1 starts a read and 3 to 5 write FRAME with the new format and
-- page (frame 2 to 4), so a read and FRAME never start in one cycle. Event 6
-- writes FRAME with new header and signature buffers (frame 5). Event 2
-- would write FRAME with no descriptor change, which changes no epoch.
-- In a texture run event 1 starts a texture read of tile 1, and a read of
-- tile 0 is left to the message model.
ruleset input: input_t; event: 0..6; go_full: boolean do
rule "cycle"
  input_enabled(input) & can_accept(input)
  & (event = 1 -> reader.state = R_IDLE & reads_done < READS & !hold)
  & event != 2
  & (event = 5 -> FRAME_BOTH = 1)
  & (event >= 2 -> TEXTURE = 0 & !hold & frames_done < FRAMES & read_errors_done = 0 & write_errors_done = 0
                   & resets_done = 0 & start_layout != 3)
  & (go_full -> EITHER_COMMIT = 1
                & exists b: buffer_t do buffer[b].state = A_DECIDE & partial_allowed(b) endexists)
==>
begin
  for c: commit_t do
    commit_step(c);
  endfor;
  for b: buffer_t do
    buffer_step(b, go_full);
  endfor;
  accept(input);
  reader_step(event = 1);
  frame_step((event >= 2) ? event - 1 : 0);
end;
endruleset;

-- RESET

-- Memory keeps the writes it has completed. Software then programs the
-- surface again, with the same descriptor or with another format or body
-- page, and the epoch restarts at 1, as the first FRAME would set it.
ruleset f: format_t; p: page_t do
rule "reset"
  resets_done < RESETS & frames_done = 0 & !hold & write_errors_done = 0 & reader.state = R_IDLE
  & (f = 0 | p = 0) & start_layout != 3 & ((f = 1 | p = 1) -> start_layout = 1)
==>
begin
  for b: buffer_t do
    clear_buffer(b);
  endfor;
  for c: commit_t do
    clear_commit(c);
  endfor;
  clear_reader();
  drop_cache();
  drop_tex_slot();
  hold := false;
  undefine next_format;
  undefine next_page;
  undefine next_move;
  set_descriptor(f, p);
  active.epoch := 1;
  resets_done := resets_done + 1;
  rebase_history();
  forget_unreachable();
end;
endruleset;

-- PROPERTIES

-- SLVERR from the poisoned header stands for no image while its commit
-- is in flight. Once the commit ends the golden image says SLVERR.
invariant "memory holds a whole image that was posted"
  (exists k: version_t do k <= last_b & memory_matches(k) endexists)
  | (mem_header.corrupt & poison_in_flight());

invariant "quiescent memory holds the last B"
  idle() -> memory_matches(last_b);

invariant "quiescent cache matches memory"
  (idle() & cache_valid) -> cache_header = mem_header;

invariant "quiescent texture slot holds the last B"
  (idle() & tex_slot.valid & !tex_slot.stale)
  -> (tex_slot.ready & !history_error[last_b]
      & matches_masked(history[last_b], tex_slot.data, tex_slot.mask));

liveness "everything can drain"
  idle();
