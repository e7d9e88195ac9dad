-- Cut to finish within five minutes: no run has a FRAME together with a
-- master error or a reset, or a write error together with a reset, a reset
-- comes only while no read is in flight and changes both format and body page
-- or neither, two read errors only hit one old header read and its retry, a
-- retry that succeeds is followed by no write error, signature writes never
-- fail, and only header writes can be stored in spite of an error B.
-- Signature prefetch, merge body and client header reads never fail.

const
  WRITES: 2;
  READS: 1;
  FRAMES: 1;
  RESETS: 1;
  READ_ERRORS: 2;            -- on old header reads, so the retry can fail too
  WRITE_ERRORS: 1;           -- on commit writes

  CHECK_DIGEST: 1;
  CHECK_PAGE: 1;
  CHECK_FORMAT: 1;
  CHECK_EPOCH: 1;

  -- 1 registers a reader at acceptance instead of at the end of its hazard
  -- wait, the earlier form, which deadlocks
  REGISTER_AT_ACCEPT: 0;

  -- 1 places the body in half 0 under a header of another format
  PLACE_BY_FORMAT: 0;

type
  -- The SB is one beat with a low and a high half. A half holds 0 or 1, or 2
  -- when its bytes are unknown (garbage under a changed descriptor). A full
  -- write sets both halves and a partial write sets the high half only.
  half_value_t: 0..2;
  content_t: record
    low: half_value_t;
    high: half_value_t;
  end;

  format_t: 0..1;
  page_t: 0..1;
  epoch_t: 0..1;             -- wraps, as the 8-bit epoch does
  half_t: 0..1;
  version_t: 0..WRITES;
  token_t: 1..WRITES;        -- allocation number of a write of X
  buffer_t: 0..1;
  commit_t: 0..1;

  descriptor_t: record
    format: format_t;
    page: page_t;
    epoch: epoch_t;
  end;

  header_t: record
    corrupt: boolean;        -- bad check code, as the poisoned header has
    solid: boolean;
    format: format_t;
    sig_valid: boolean;
    half: half_t;
    epoch: epoch_t;
    page: page_t;
    colour: content_t;
    digest: content_t;       -- content the signatures were computed from
  end;

  body_t: record
    format: format_t;
    data: content_t;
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
    low_valid: boolean;
    closed: boolean;
    merged: boolean;
    older_write: boolean;
    prefetched: boolean;
    sig_fetch: status_t;
    hdr_fetch: status_t;
    body_fetch: status_t;
    old_sig: content_t;
    old_header: header_t;
  end;

  commit_state_t: enum { C_FREE, C_WAIT_READER, C_POISON, C_SIG, C_WAIT_B, C_HEADER };

  commit_rec_t: record
    state: commit_state_t;
    token: token_t;
    version: version_t;
    buffer: buffer_t;
    data: content_t;
    header: header_t;
    poison: boolean;         -- both old header reads failed
    poison_write: status_t;
    body_write: status_t;
    sig_write: status_t;
    hdr_write: status_t;
  end;

  reader_state_t: enum { R_IDLE, R_HAZARD, R_FETCH, R_FILLED };

  reader_rec_t: record
    state: reader_state_t;
    oldest: version_t;       -- last B at acceptance
    waits: array [token_t] of boolean;
    fetch: status_t;
    header: header_t;
  end;

  -- requests the memory can complete in a cycle
  request_t: enum {
    Q_NONE,
    Q_SIG_FETCH_0, Q_SIG_FETCH_1, Q_HDR_FETCH_0, Q_HDR_FETCH_1,
    Q_MERGE_BODY_0, Q_MERGE_BODY_1,
    Q_BODY_WRITE_0, Q_BODY_WRITE_1, Q_SIG_WRITE_0, Q_SIG_WRITE_1,
    Q_HDR_WRITE_0, Q_HDR_WRITE_1, Q_POISON_WRITE_0, Q_POISON_WRITE_1,
    Q_READER_HEADER
  };

  input_t: enum { I_NONE, I_FULL, I_PARTIAL, I_OTHER_SB };  -- I_OTHER_SB needs a buffer

var
  -- memory
  mem_header: header_t;
  mem_body: array [page_t] of array [half_t] of body_t;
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

  -- tables
  buffer: array [buffer_t] of buffer_rec_t;
  commit: array [commit_t] of commit_rec_t;
  reader: reader_rec_t;
  cache_valid: boolean;
  cache_header: header_t;

  -- budgets
  writes_done: 0..WRITES;
  reads_done: 0..READS;
  frames_done: 0..FRAMES;
  resets_done: 0..RESETS;
  read_errors_done: 0..READ_ERRORS;
  write_errors_done: 0..WRITE_ERRORS;

-- HELPERS

function known(c: content_t): boolean;
begin
  return c.low != 2 & c.high != 2;
end;

function is_solid(c: content_t): boolean;
begin
  return known(c) & c.low = c.high;
end;

function matches(golden: content_t; c: content_t): boolean;
begin
  return (golden.low = 2 | golden.low = c.low) & (golden.high = 2 | golden.high = c.high);
end;

function unknown(): content_t;
var c: content_t;
begin
  c.low := 2;
  c.high := 2;
  return c;
end;

function zero(): content_t;
var c: content_t;
begin
  c.low := 0;
  c.high := 0;
  return c;
end;

function faulty(h: header_t): boolean;
begin
  return h.corrupt | (!h.solid & h.format != active.format);
end;

-- all-zero header with its check code inverted
function poisoned_header(): header_t;
var h: header_t;
begin
  h.corrupt := true;
  h.solid := false;
  h.format := 0;
  h.sig_valid := false;
  h.half := 0;
  h.epoch := 0;
  h.page := 0;
  h.colour := zero();
  h.digest := zero();
  return h;
end;

-- Bytes a header that is not faulty decodes to under the active descriptor.
-- The tile lengths in a header fit only the body packed with it, so a body
-- of other content decodes to unknown bytes.
function decode(h: header_t): content_t;
var b: body_t;
begin
  if h.solid then
    return h.colour;
  endif;
  b := mem_body[active.page][h.half];
  if isundefined(b.format) then
    return unknown();
  endif;
  if b.format != h.format | b.data != h.digest then
    return unknown();
  endif;
  return b.data;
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
  buffer[b].sig_fetch := S_NONE;
  buffer[b].hdr_fetch := S_NONE;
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
  buffer[b].sig_fetch := S_NONE;
  buffer[b].hdr_fetch := S_NONE;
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
  undefine commit[c].header;
  undefine commit[c].poison;
  commit[c].poison_write := S_NONE;
  commit[c].body_write := S_NONE;
  commit[c].sig_write := S_NONE;
  commit[c].hdr_write := S_NONE;
end;

procedure clear_reader();
begin
  reader.state := R_IDLE;
  undefine reader.oldest;
  for t: token_t do
    reader.waits[t] := false;
  endfor;
  reader.fetch := S_NONE;
  undefine reader.header;
end;

procedure drop_cache();
begin
  cache_valid := false;
  undefine cache_header;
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
  if !full then
    c.low := prior.low;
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

procedure register_reader();
begin
  reader.state := R_HAZARD;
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
  return reader.state = R_FETCH | reader.state = R_FILLED;
end;

-- START

-- A compressed old SB differs from every compressed SB a full write makes.
ruleset high: 0..1 do
startstate "memory holds the previous frame"
var c: content_t;
begin
  c.low := 1;
  c.high := high;
  active.format := 0;
  active.page := 0;
  active.epoch := 1;
  hold := false;
  undefine next_format;
  undefine next_page;

  mem_header.corrupt := false;
  mem_header.solid := is_solid(c);
  mem_header.format := 0;
  mem_header.sig_valid := true;
  mem_header.half := 0;
  mem_header.epoch := 1;
  mem_header.page := 0;
  mem_header.digest := c;
  for p: page_t do
    for h: half_t do
      undefine mem_body[p][h];
    endfor;
  endfor;
  if is_solid(c) then
    mem_header.colour := c;
  else
    mem_header.colour := zero();
    mem_body[0][0].format := 0;
    mem_body[0][0].data := c;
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
  rebase_history();
  writes_done := 0;
  reads_done := 0;
  frames_done := 0;
  resets_done := 0;
  read_errors_done := 0;
  write_errors_done := 0;
end;
endruleset;

-- COMMIT ENGINE STEP

-- Write error: the write is lost and memory keeps what it had stored, so the
-- golden image restarts from memory at this write's version.
procedure lose_commit(c: commit_t);
var t: token_t;
begin
  drop_cache();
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

procedure data_write(c: commit_t);
var b: buffer_t;
begin
  if commit[c].header.solid then
    commit[c].body_write := S_OKAY;
    commit[c].sig_write := S_PEND;
    commit[c].state := C_WAIT_B;
  else
    -- the body leaves the buffer as one burst, then the buffer is free
    commit[c].body_write := S_PEND;
    b := commit[c].buffer;
    assert buffer[b].state = A_READOUT "read-out from a buffer in the wrong state";
    clear_buffer(b);
    undefine commit[c].buffer;
    commit[c].state := C_SIG;
  endif;
end;

procedure commit_step(c: commit_t);
var t: token_t;
begin
  switch commit[c].state
  -- The first write (poisoned header, body, or signatures of a solid SB)
  -- waits while a reader of X is registered.
  case C_WAIT_READER:
    if reader_registered() then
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
    if commit[c].body_write = S_PEND | commit[c].sig_write = S_PEND then
      return;
    endif;
    if commit[c].body_write = S_ERROR | commit[c].sig_write = S_ERROR then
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

function eliminate(b: buffer_t): boolean;
var h: header_t;
begin
  if buffer[b].hdr_fetch != S_OKAY then
    return false;
  endif;
  h := buffer[b].old_header;
  return !buffer[b].merged & known(buffer[b].data) & !h.corrupt
       & buffer[b].data = buffer[b].old_sig
       & (CHECK_DIGEST = 1 -> buffer[b].old_sig = h.digest)
       & h.sig_valid
       & (CHECK_FORMAT = 1 -> h.format = active.format)
       & (CHECK_EPOCH = 1 -> h.epoch = active.epoch)
       & (CHECK_PAGE = 1 -> h.page = active.page);
end;

procedure buffer_step(b: buffer_t);
var h: header_t;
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
      buffer[b].sig_fetch := S_PEND;
      buffer[b].hdr_fetch := S_PEND;
      return;
    endif;
    if !buffer[b].closed | buffer[b].sig_fetch != S_OKAY
       | (buffer[b].hdr_fetch != S_OKAY & buffer[b].hdr_fetch != S_ERROR) then
      return;
    endif;
    whole := buffer[b].low_valid;
    leave_fill(b);
    if whole then
      buffer[b].state := A_ENCODE;
      return;
    endif;

    -- merge
    if buffer[b].hdr_fetch = S_ERROR then
      buffer[b].data.low := 0;
      buffer[b].merged := true;
      buffer[b].state := A_ENCODE;

      -- The old bytes are lost, as with a write error, so the golden image
      -- takes the zeros.
      for v: version_t do
        if v >= buffer[b].first & v <= buffer[b].version then
          history[v].low := 0;
          history_error[v] := false;
        endif;
      endfor;
      replay_history(buffer[b].version);
      return;
    endif;
    h := buffer[b].old_header;
    if h.solid then
      buffer[b].data.low := h.colour.low;
      buffer[b].merged := true;
      buffer[b].state := A_ENCODE;
    elsif faulty(h) then
      buffer[b].data.low := 0;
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

  case A_DECIDE:
    if eliminate(b) then
      if slverr() | !matches(buffer[b].data, decoded()) | !known(decoded()) then
        error "elimination dropped a needed write";
      endif;
      t := buffer[b].token;
      clear_buffer(b);
      drop_hazard(t);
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

    commit[k].state := C_WAIT_READER;
    commit[k].token := buffer[b].token;
    commit[k].version := buffer[b].version;
    commit[k].data := buffer[b].data;
    commit[k].poison := buffer[b].hdr_fetch = S_ERROR;
    commit[k].header.corrupt := false;
    commit[k].header.solid := is_solid(buffer[b].data);
    commit[k].header.format := active.format;
    commit[k].header.sig_valid := true;
    -- A format mismatch leaves the half field valid. Taking half 0 for it
    -- could overwrite the live body, which a reset then exposes.
    if commit[k].poison then
      commit[k].header.half := 0;
    else
      h := buffer[b].old_header;
      if h.corrupt | (PLACE_BY_FORMAT = 1 & faulty(h)) then
        commit[k].header.half := 0;
      else
        commit[k].header.half := 1 - h.half;
      endif;
    endif;
    commit[k].header.epoch := active.epoch;
    commit[k].header.page := active.page;
    if is_solid(buffer[b].data) then
      commit[k].header.colour := buffer[b].data;
      clear_buffer(b);
    else
      commit[k].header.colour := zero();
      commit[k].buffer := b;
      enter_readout(b);
    endif;
    commit[k].header.digest := commit[k].data;

  else
  endswitch;
end;

-- MEMORY

-- A request completes at once: a read returns its data, a write is applied
-- and its B returns. An error B may come after memory stored the write.
procedure serve(q: request_t; outcome: outcome_t);
var b: buffer_t;
    c: commit_t;
    h: header_t;
    merged: content_t;
    stored: boolean;
    status: status_t;
begin
  stored := outcome != O_ERROR;
  status := (outcome = O_OKAY) ? S_OKAY : S_ERROR;

  switch q
  case Q_SIG_FETCH_0, Q_SIG_FETCH_1:
    b := (q = Q_SIG_FETCH_0) ? 0 : 1;
    if buffer[b].sig_fetch != S_PEND then error "signature data with no fetch"; endif;
    buffer[b].old_sig := mem_sig;
    buffer[b].sig_fetch := S_OKAY;

  -- the first error reissues the read from the same slot
  case Q_HDR_FETCH_0, Q_HDR_FETCH_1:
    b := (q = Q_HDR_FETCH_0) ? 0 : 1;
    if buffer[b].hdr_fetch != S_PEND & buffer[b].hdr_fetch != S_RETRY then
      error "header data with no fetch";
    endif;
    if outcome = O_OKAY then
      buffer[b].old_header := mem_header;
      buffer[b].hdr_fetch := S_OKAY;
    elsif buffer[b].hdr_fetch = S_PEND then
      buffer[b].hdr_fetch := S_RETRY;
    else
      buffer[b].hdr_fetch := S_ERROR;
    endif;

  case Q_MERGE_BODY_0, Q_MERGE_BODY_1:
    b := (q = Q_MERGE_BODY_0) ? 0 : 1;
    if buffer[b].body_fetch != S_PEND | buffer[b].state != A_MERGE then
      error "merge body with no fetch";
    endif;
    h := buffer[b].old_header;
    merged := decode(h);
    buffer[b].data.low := merged.low;
    buffer[b].body_fetch := S_OKAY;

  case Q_POISON_WRITE_0, Q_POISON_WRITE_1:
    c := (q = Q_POISON_WRITE_0) ? 0 : 1;
    if commit[c].poison_write != S_PEND then error "poisoned header B with no write"; endif;
    if stored then
      mem_header := poisoned_header();
    endif;
    commit[c].poison_write := status;

  case Q_BODY_WRITE_0, Q_BODY_WRITE_1:
    c := (q = Q_BODY_WRITE_0) ? 0 : 1;
    if commit[c].body_write != S_PEND then error "body B with no write"; endif;
    if commit[c].poison & commit[c].poison_write != S_OKAY then
      error "body written before the poisoned header's OKAY";
    endif;
    if stored then
      mem_body[active.page][commit[c].header.half].format := commit[c].header.format;
      mem_body[active.page][commit[c].header.half].data := commit[c].data;
    endif;
    commit[c].body_write := status;

  case Q_SIG_WRITE_0, Q_SIG_WRITE_1:
    c := (q = Q_SIG_WRITE_0) ? 0 : 1;
    if commit[c].sig_write != S_PEND then error "signature B with no write"; endif;
    if commit[c].poison & commit[c].poison_write != S_OKAY then
      error "signatures written before the poisoned header's OKAY";
    endif;
    if stored then
      mem_sig := commit[c].data;
    endif;
    commit[c].sig_write := status;

  case Q_HDR_WRITE_0, Q_HDR_WRITE_1:
    c := (q = Q_HDR_WRITE_0) ? 0 : 1;
    if commit[c].hdr_write != S_PEND then error "header B with no write"; endif;
    if commit[c].body_write != S_OKAY | commit[c].sig_write != S_OKAY then
      error "header written before its body and signature responses";
    endif;
    if stored then
      mem_header := commit[c].header;
    endif;
    commit[c].hdr_write := status;

  case Q_READER_HEADER:
    if reader.fetch != S_PEND then error "header fill with no fetch"; endif;
    reader.header := mem_header;
    reader.fetch := S_OKAY;

  else
  endswitch;
end;

function pending(q: request_t): boolean;
begin
  switch q
  case Q_NONE: return true;
  case Q_SIG_FETCH_0: return buffer[0].sig_fetch = S_PEND;
  case Q_SIG_FETCH_1: return buffer[1].sig_fetch = S_PEND;
  case Q_HDR_FETCH_0: return buffer[0].hdr_fetch = S_PEND | buffer[0].hdr_fetch = S_RETRY;
  case Q_HDR_FETCH_1: return buffer[1].hdr_fetch = S_PEND | buffer[1].hdr_fetch = S_RETRY;
  case Q_MERGE_BODY_0: return buffer[0].body_fetch = S_PEND;
  case Q_MERGE_BODY_1: return buffer[1].body_fetch = S_PEND;
  case Q_POISON_WRITE_0: return commit[0].poison_write = S_PEND;
  case Q_POISON_WRITE_1: return commit[1].poison_write = S_PEND;
  case Q_BODY_WRITE_0: return commit[0].body_write = S_PEND;
  case Q_BODY_WRITE_1: return commit[1].body_write = S_PEND;
  case Q_SIG_WRITE_0: return commit[0].sig_write = S_PEND;
  case Q_SIG_WRITE_1: return commit[1].sig_write = S_PEND;
  case Q_HDR_WRITE_0: return commit[0].hdr_write = S_PEND;
  case Q_HDR_WRITE_1: return commit[1].hdr_write = S_PEND;
  case Q_READER_HEADER: return reader.fetch = S_PEND;
  endswitch;
end;

function is_header_fetch(q: request_t): boolean;
begin
  return q = Q_HDR_FETCH_0 | q = Q_HDR_FETCH_1;
end;

function retrying(q: request_t): boolean;
begin
  return (q = Q_HDR_FETCH_0 & buffer[0].hdr_fetch = S_RETRY)
       | (q = Q_HDR_FETCH_1 & buffer[1].hdr_fetch = S_RETRY);
end;

function is_header_write(q: request_t): boolean;
begin
  return q = Q_POISON_WRITE_0 | q = Q_POISON_WRITE_1 | q = Q_HDR_WRITE_0 | q = Q_HDR_WRITE_1;
end;

function is_signature_write(q: request_t): boolean;
begin
  return q = Q_SIG_WRITE_0 | q = Q_SIG_WRITE_1;
end;

function is_commit_write(q: request_t): boolean;
begin
  return q = Q_POISON_WRITE_0 | q = Q_POISON_WRITE_1
       | q = Q_BODY_WRITE_0 | q = Q_BODY_WRITE_1
       | q = Q_SIG_WRITE_0 | q = Q_SIG_WRITE_1
       | q = Q_HDR_WRITE_0 | q = Q_HDR_WRITE_1;
end;

-- SLAVE WRITE FRONT

function can_accept(kind: input_t): boolean;
begin
  if kind = I_NONE then return true; endif;
  if kind = I_OTHER_SB then
    return exists b: buffer_t do buffer[b].state = A_FILL & !buffer[b].closed endexists;
  endif;
  if hold | writes_done = WRITES then return false; endif;
  return (exists b: buffer_t do buffer[b].state = A_FILL & !buffer[b].closed endexists)
       | (exists b: buffer_t do !buffer_busy(b) endexists);
end;

procedure accept(kind: input_t; v: content_t);
var joined: boolean;
    full: boolean;
    older: boolean;
begin
  if kind = I_NONE then return; endif;

  -- a write to another SB finds no free buffer and closes the FILL one
  if kind = I_OTHER_SB then
    for b: buffer_t do
      if buffer[b].state = A_FILL then
        buffer[b].closed := true;
      endif;
    endfor;
    return;
  endif;

  full := kind = I_FULL;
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
        buffer[b].data.low := 0;
      endif;
      buffer[b].low_valid := full;
      buffer[b].closed := full;
      buffer[b].merged := false;
      buffer[b].older_write := older;
      buffer[b].prefetched := false;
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

-- The body is read while the reader is registered, so it is taken from
-- memory when the body fetch ends.
function read_is_current(): boolean;
var failed: boolean;
    c: content_t;
begin
  failed := faulty(reader.header);
  if failed then
    c := unknown();
  else
    c := decode(reader.header);
  endif;
  return exists k: version_t do
    k >= reader.oldest & k <= last_b & image_matches(k, failed, c)
  endexists;
end;

procedure reader_step(start: boolean);
begin
  switch reader.state
  case R_IDLE:
    if start & !hold & reads_done < READS then
      register_reader();
    endif;
  case R_HAZARD:
    if forall t: token_t do !reader.waits[t] endforall then
      reader.fetch := S_PEND;
      reader.state := R_FETCH;
    endif;
  case R_FETCH:
    if reader.fetch = S_OKAY then
      cache_valid := true;
      cache_header := reader.header;
      reader.state := R_FILLED;
    endif;
  case R_FILLED:
    -- body fetch ended
    if !read_is_current() then
      error "read returned data older than the last B";
    endif;
    clear_reader();
    reads_done := reads_done + 1;
  endswitch;
end;

-- FRAME

procedure frame_step(start: boolean; f: format_t; p: page_t);
begin
  if start & !hold & frames_done < FRAMES then
    hold := true;
    next_format := f;
    next_page := p;
    for b: buffer_t do
      if buffer[b].state = A_FILL then
        buffer[b].closed := true;
      endif;
    endfor;
    return;
  endif;
  if hold & !write_in_flight() & reader.state = R_IDLE then
    active.format := next_format;
    active.page := next_page;
    active.epoch := 1 - active.epoch;
    undefine next_format;
    undefine next_page;
    drop_cache();
    hold := false;
    frames_done := frames_done + 1;
    rebase_history();
  endif;
end;

-- CLOCK

-- Responses arrive between clock edges and are seen by the next cycle, so
-- the memory rules and the clock rule interleave freely.
--
-- Master errors and FRAME never meet in one run, nor write errors and reset.
-- Both read errors hit one old header read, and a retry that succeeds is
-- followed by no write error. A signature write never fails, because its
-- error ends the commit as a body write error does.
ruleset q: request_t; outcome: outcome_t do
rule "memory completes a request"
  q != Q_NONE & pending(q)
  & (outcome != O_OKAY -> frames_done = 0 & !hold)
  & (outcome = O_ERROR
     -> (is_header_fetch(q) & read_errors_done < READ_ERRORS
         & (read_errors_done = 1 -> retrying(q)))
      | (is_commit_write(q) & !is_signature_write(q) & write_errors_done < WRITE_ERRORS
         & read_errors_done != 1 & resets_done = 0))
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

ruleset kind: input_t; low: 0..1; high: 0..1; read: boolean;
        frame: boolean; f: format_t; p: page_t do
rule "cycle"
  can_accept(kind)
  & (kind = I_FULL -> high = 1)
  & (kind = I_PARTIAL -> low = 0)
  & ((kind = I_NONE | kind = I_OTHER_SB) -> low = 0 & high = 0)
  & (read -> reader.state = R_IDLE & reads_done < READS & !hold)
  & (frame -> !hold & frames_done < FRAMES & read_errors_done = 0 & write_errors_done = 0 & resets_done = 0)
  & (!frame -> f = 0 & p = 0)
==>
var v: content_t;
begin
  v.low := low;
  v.high := high;

  for c: commit_t do
    commit_step(c);
  endfor;
  for b: buffer_t do
    buffer_step(b);
  endfor;
  accept(kind, v);
  reader_step(read);
  frame_step(frame, f, p);
end;
endruleset;

-- RESET

-- Memory keeps the writes it has completed. Software then programs the
-- surface again, with the same descriptor or with another format and body
-- page, and the epoch restarts at 1, as the first FRAME would set it.
ruleset f: format_t; p: page_t do
rule "reset"
  resets_done < RESETS & frames_done = 0 & !hold & write_errors_done = 0 & reader.state = R_IDLE
  & f = p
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
  hold := false;
  undefine next_format;
  undefine next_page;
  active.format := f;
  active.page := p;
  active.epoch := 1;
  resets_done := resets_done + 1;
  rebase_history();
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

liveness "everything can drain"
  idle();
