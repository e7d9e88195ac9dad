const
  WRITES: 2;                 -- client writes of X
  READS: 2;                  -- client reads of X, one in flight at a time
  READ_ERRORS: 2;            -- on old header reads, so the retry can fail too

  -- 1 registers a reader at acceptance instead of at the end of its hazard
  -- wait, the earlier form, which deadlocks
  REGISTER_AT_ACCEPT: 0;

  -- Descriptor change. 0 waits for the writes of the surface only,
  -- 1 drains every unit.
  GLOBAL_DRAIN: 1;

type
  -- Bit 0 is the low half of the SB and bit 1 the high half. Values 0 and 3
  -- are solid. A partial write sets bit 1 only and merges bit 0 from memory.
  value_t: 0..3;
  -- two descriptor images, so FRAME can move the surface to other buffers
  image_t: 0..1;
  half_t: 0..1;
  version_t: 0..WRITES;
  entry_t: 1..2;             -- assembly buffer and its commit entry

  header_t: record
    corrupt: boolean;        -- bad check code, as the poisoned header has
    solid: boolean;
    half: half_t;
    colour: value_t;
    digest: value_t;         -- content the signatures were computed from
    sig_valid: boolean;
    epoch: 0..1;
  end;

  memory_t: record
    header: header_t;
    body: array [half_t] of value_t;
    sig: value_t;
  end;

  -- request in flight, response in flight, error response in flight
  msg_t: enum { M_IDLE, M_REQ, M_RSP, M_ERR };

  read_msg_t: record
    state: msg_t;
    data: value_t;
  end;

  header_msg_t: record
    state: msg_t;
    header: header_t;
  end;

  phase_t: enum { P_FREE, P_FILL, P_MERGE, P_WAIT_READER, P_POISON, P_WRITE, P_HEADER };

  entry_rec_t: record
    phase: phase_t;
    image: image_t;
    epoch: 0..1;
    first: version_t;        -- first B posted into this buffer
    data: value_t;
    low_valid: boolean;
    closed: boolean;
    merged: boolean;
    older_write: boolean;    -- the other entry holds an older write of X
    prefetched: boolean;
    sig_fetch: read_msg_t;
    hdr_fetch: header_msg_t;
    hdr_retried: boolean;
    hdr_failed: boolean;     -- both old header reads failed
    old_sig: value_t;
    old_header: header_t;
    body_fetch: read_msg_t;
    new_header: header_t;
    poison_write: msg_t;
    body_write: msg_t;
    sig_write: msg_t;
    hdr_write: msg_t;
    body_done: boolean;
    sig_done: boolean;
  end;

  read_phase_t: enum { R_IDLE, R_HAZARD, R_SLOT, R_HEADER, R_BODY, R_RETURN };

  reader_t: record
    phase: read_phase_t;
    image: image_t;
    oldest: version_t;       -- version of the last B at acceptance
    waits: array [entry_t] of boolean;
    registered: boolean;
    half: half_t;
    hdr_fetch: header_msg_t;
    body_fetch: read_msg_t;
  end;

  slot_t: record
    valid: boolean;
    stale: boolean;
    ready: boolean;
    data: value_t;
  end;

var
  memory: array [image_t] of memory_t;
  history: array [image_t] of array [version_t] of value_t;
  last_b: array [image_t] of version_t;
  writes_done: 0..WRITES;
  reads_done: 0..READS;
  read_errors_done: 0..READ_ERRORS;

  active: image_t;
  epoch: 0..1;
  hold: boolean;
  frames_done: 0..1;

  entry: array [entry_t] of entry_rec_t;
  reader: reader_t;
  slot: slot_t;
  cache_valid: boolean;
  cache_header: header_t;

-- HELPERS

function is_solid(v: value_t): boolean;
begin
  return v = 0 | v = 3;
end;

function decoded(m: memory_t): value_t;
var v: value_t;
begin
  if m.header.corrupt then
    error "decode of the poisoned header";
  endif;
  if m.header.solid then
    return m.header.colour;
  endif;
  if isundefined(m.body[m.header.half]) then
    error "header names a body half that was never written";
  endif;
  v := m.body[m.header.half];
  return v;
end;

function seen_since(i: image_t; oldest: version_t; v: value_t): boolean;
begin
  return exists k: version_t do
    k >= oldest & k <= last_b[i] & history[i][k] = v
  endexists;
end;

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

-- SLVERR from the poisoned header stands for no image while its commit is
-- in flight.
function holds_posted_image(i: image_t): boolean;
begin
  if memory[i].header.corrupt then
    return poison_in_flight(i);
  endif;
  return exists k: version_t do k <= last_b[i] & history[i][k] = decoded(memory[i]) endexists;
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
  entry[e].sig_fetch.state := M_IDLE;
  undefine entry[e].sig_fetch.data;
  entry[e].hdr_fetch.state := M_IDLE;
  undefine entry[e].hdr_fetch.header;
  undefine entry[e].hdr_retried;
  undefine entry[e].hdr_failed;
  undefine entry[e].old_sig;
  undefine entry[e].old_header;
  entry[e].body_fetch.state := M_IDLE;
  undefine entry[e].body_fetch.data;
  undefine entry[e].new_header;
  entry[e].poison_write := M_IDLE;
  entry[e].body_write := M_IDLE;
  entry[e].sig_write := M_IDLE;
  entry[e].hdr_write := M_IDLE;
  undefine entry[e].body_done;
  undefine entry[e].sig_done;
end;

procedure clear_reader();
begin
  reader.phase := R_IDLE;
  undefine reader.image;
  undefine reader.oldest;
  for e: entry_t do
    reader.waits[e] := false;
  endfor;
  reader.registered := false;
  undefine reader.half;
  reader.hdr_fetch.state := M_IDLE;
  undefine reader.hdr_fetch.header;
  reader.body_fetch.state := M_IDLE;
  undefine reader.body_fetch.data;
end;

procedure drop_slot();
begin
  slot.valid := false;
  undefine slot.stale;
  undefine slot.ready;
  undefine slot.data;
end;

procedure drop_cache();
begin
  cache_valid := false;
  undefine cache_header;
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

-- A partial write whose old header read failed twice fills its low half with
-- zeros, so the golden image takes them from its first B on. Every B in
-- that buffer was partial. A later B sits in the other buffer, which waits in
-- FILL, and was partial when that buffer still lacks its low half.
procedure zero_low_half(e: entry_t);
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
        history[i][k] := 2 * (history[i][k] / 2);
      else
        history[i][k] := (history[i][k - 1] % 2) + 2 * (history[i][k] / 2);
      endif;
    endif;
  endfor;
end;

function poisoned_header(): header_t;
var h: header_t;
begin
  h.corrupt := true;
  h.solid := false;
  h.half := 0;
  h.colour := 0;
  h.digest := 0;
  h.sig_valid := false;
  h.epoch := 0;
  return h;
end;

procedure init_image(i: image_t; v: value_t);
begin
  memory[i].header.corrupt := false;
  memory[i].header.solid := is_solid(v);
  memory[i].header.half := 0;
  memory[i].header.digest := v;
  memory[i].header.sig_valid := true;
  memory[i].header.epoch := 0;
  memory[i].sig := v;
  undefine memory[i].body[1];
  if is_solid(v) then
    memory[i].header.colour := v;
    undefine memory[i].body[0];
  else
    memory[i].header.colour := 0;
    memory[i].body[0] := v;
  endif;
  history[i][0] := v;
  for k: version_t do
    if k != 0 then
      undefine history[i][k];
    endif;
  endfor;
  last_b[i] := 0;
end;

function idle(): boolean;
begin
  return !any_write() & reader.phase = R_IDLE & !hold;
end;

-- START

ruleset a: value_t do
startstate "memory holds an earlier frame"
begin
  init_image(0, a);
  undefine memory[1];
  undefine history[1];
  undefine last_b[1];
  writes_done := 0;
  reads_done := 0;
  read_errors_done := 0;
  active := 0;
  epoch := 0;
  hold := false;
  frames_done := 0;
  for e: entry_t do
    clear_entry(e);
  endfor;
  clear_reader();
  drop_slot();
  drop_cache();
end;
endruleset;

-- CLIENT WRITES

-- The B of a write is posted once its data is in a buffer, so the golden
-- image advances here.
ruleset full: boolean; v: value_t do
rule "write accepted"
  writes_done < WRITES & !hold & (full | v <= 1)
==>
var joined: boolean;
    new_value: value_t;
    prior: value_t;
begin
  prior := history[active][last_b[active]];
  if full then
    new_value := v;
  else
    new_value := (prior % 2) + 2 * v;
  endif;

  joined := false;
  for e: entry_t do
    if entry[e].phase = P_FILL & !entry[e].closed & !joined then
      joined := true;
      if full then
        entry[e].data := v;
        entry[e].low_valid := true;
      else
        entry[e].data := (entry[e].data % 2) + 2 * v;
      endif;
      entry[e].closed := entry[e].low_valid;
    endif;
  endfor;

  if !joined then
    for e: entry_t do
      if !entry_busy(e) & !joined then
        joined := true;
        entry[e].phase := P_FILL;
        entry[e].image := active;
        entry[e].epoch := epoch;
        entry[e].first := last_b[active] + 1;
        if full then
          entry[e].data := v;
        else
          entry[e].data := 2 * v;
        endif;
        entry[e].low_valid := full;
        entry[e].closed := full;
        entry[e].merged := false;
        entry[e].older_write := exists o: entry_t do o != e & entry_busy(o) endexists;
        entry[e].prefetched := false;
        if slot.valid then
          slot.stale := true;
        endif;
      endif;
    endfor;
  endif;
  assert joined "no free assembly buffer for the second write";

  last_b[active] := last_b[active] + 1;
  history[active][last_b[active]] := new_value;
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

ruleset e: entry_t do
rule "prefetch old signatures and header"
  entry[e].phase = P_FILL & !entry[e].prefetched & !entry[e].older_write
==>
begin
  entry[e].prefetched := true;
  entry[e].sig_fetch.state := M_REQ;
  entry[e].hdr_fetch.state := M_REQ;
  entry[e].hdr_retried := false;
  entry[e].hdr_failed := false;
end;

rule "merge or decide"
  entry[e].phase = P_FILL & entry[e].closed & !entry[e].older_write
  & entry[e].prefetched
  & entry[e].sig_fetch.state = M_IDLE & entry[e].hdr_fetch.state = M_IDLE
==>
var h: header_t;
    elim: boolean;
    failed: boolean;
begin
  h := entry[e].old_header;
  failed := entry[e].hdr_failed;
  if !entry[e].low_valid then
    if failed then
      entry[e].data := 2 * (entry[e].data / 2);
      entry[e].low_valid := true;
      entry[e].merged := true;
      zero_low_half(e);
    elsif h.solid then
      entry[e].data := (h.colour % 2) + 2 * (entry[e].data / 2);
      entry[e].low_valid := true;
      entry[e].merged := true;
    else
      entry[e].phase := P_MERGE;
      entry[e].body_fetch.state := M_REQ;
      return;
    endif;
  endif;

  elim := false;
  if !failed then
    elim := !entry[e].merged & !h.corrupt & entry[e].data = entry[e].old_sig
            & entry[e].old_sig = h.digest & h.sig_valid & h.epoch = entry[e].epoch;
  endif;
  if elim then
    if decoded(memory[entry[e].image]) != entry[e].data then
      error "elimination dropped a needed write";
    endif;
    drop_hazard(e);
    clear_entry(e);
    return;
  endif;

  -- After a failed old header read the body goes to half 0, which may be live.
  entry[e].new_header.corrupt := false;
  entry[e].new_header.solid := is_solid(entry[e].data);
  if failed then
    entry[e].new_header.half := 0;
  else
    entry[e].new_header.half := 1 - h.half;
  endif;
  if is_solid(entry[e].data) then
    entry[e].new_header.colour := entry[e].data;
  else
    entry[e].new_header.colour := 0;
  endif;
  entry[e].new_header.digest := entry[e].data;
  entry[e].new_header.sig_valid := true;
  entry[e].new_header.epoch := entry[e].epoch;
  entry[e].body_done := is_solid(entry[e].data);
  entry[e].sig_done := false;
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
end;

-- The first write (poisoned header, body, or signatures of a solid SB) waits
-- while a reader of X is registered.
rule "issue first write"
  entry[e].phase = P_WAIT_READER & !reader.registered
==>
begin
  if entry[e].hdr_failed then
    entry[e].poison_write := M_REQ;
    entry[e].phase := P_POISON;
  elsif entry[e].new_header.solid then
    entry[e].sig_write := M_REQ;
    entry[e].phase := P_WRITE;
  else
    entry[e].body_write := M_REQ;
    entry[e].phase := P_WRITE;
  endif;
end;

rule "issue signature write"
  entry[e].phase = P_WRITE & (entry[e].body_write != M_IDLE | entry[e].body_done)
  & entry[e].sig_write = M_IDLE & !entry[e].sig_done
==>
begin
  entry[e].sig_write := M_REQ;
end;

rule "issue header write"
  entry[e].phase = P_WRITE & entry[e].body_done & entry[e].sig_done
==>
begin
  entry[e].hdr_write := M_REQ;
  entry[e].phase := P_HEADER;
end;
endruleset;

-- MEMORY

-- The memory serves every request in any order, which covers every AXI
-- reordering across IDs.
ruleset e: entry_t do
rule "memory serves signature prefetch"
  entry[e].sig_fetch.state = M_REQ
==>
begin
  entry[e].sig_fetch.data := memory[entry[e].image].sig;
  entry[e].sig_fetch.state := M_RSP;
end;

rule "memory serves header prefetch"
  entry[e].hdr_fetch.state = M_REQ
==>
begin
  entry[e].hdr_fetch.header := memory[entry[e].image].header;
  entry[e].hdr_fetch.state := M_RSP;
end;

-- Read errors and FRAME never meet in one run, and only the retry of the
-- failed read can fail again.
rule "memory fails header prefetch"
  entry[e].hdr_fetch.state = M_REQ & read_errors_done < READ_ERRORS & frames_done = 0 & !hold
  & reads_done < READS & (read_errors_done = 1 -> entry[e].hdr_retried)
==>
begin
  entry[e].hdr_fetch.state := M_ERR;
  read_errors_done := read_errors_done + 1;
end;

rule "memory serves poisoned header write"
  entry[e].poison_write = M_REQ
==>
begin
  memory[entry[e].image].header := poisoned_header();
  entry[e].poison_write := M_RSP;
end;

rule "memory serves merge body read"
  entry[e].body_fetch.state = M_REQ
==>
var h: header_t;
begin
  h := entry[e].old_header;
  if isundefined(memory[entry[e].image].body[h.half]) then
    error "merge reads a body half that was never written";
  endif;
  entry[e].body_fetch.data := memory[entry[e].image].body[h.half];
  entry[e].body_fetch.state := M_RSP;
end;

rule "memory serves body write"
  entry[e].body_write = M_REQ
==>
begin
  if entry[e].hdr_failed & !memory[entry[e].image].header.corrupt then
    error "body written into half 0 over a header that is not poisoned";
  endif;
  memory[entry[e].image].body[entry[e].new_header.half] := entry[e].data;
  entry[e].body_write := M_RSP;
end;

rule "memory serves signature write"
  entry[e].sig_write = M_REQ
==>
begin
  memory[entry[e].image].sig := entry[e].data;
  entry[e].sig_write := M_RSP;
end;

rule "memory serves header write"
  entry[e].hdr_write = M_REQ
==>
begin
  assert entry[e].body_done & entry[e].sig_done "header before its body and signature responses";
  assert !entry[e].hdr_failed | entry[e].poison_write = M_IDLE "header before the poisoned header's response";
  memory[entry[e].image].header := entry[e].new_header;
  entry[e].hdr_write := M_RSP;
end;
endruleset;

rule "memory serves header fetch"
  reader.hdr_fetch.state = M_REQ
==>
begin
  reader.hdr_fetch.header := memory[reader.image].header;
  reader.hdr_fetch.state := M_RSP;
end;

rule "memory serves body fetch"
  reader.body_fetch.state = M_REQ
==>
begin
  if isundefined(memory[reader.image].body[reader.half]) then
    error "read fetches a body half that was never written";
  endif;
  reader.body_fetch.data := memory[reader.image].body[reader.half];
  reader.body_fetch.state := M_RSP;
end;

-- RESPONSES

ruleset e: entry_t do
rule "signature prefetch response"
  entry[e].sig_fetch.state = M_RSP
==>
begin
  if entry[e].phase != P_FILL then
    error "signature response in an unexpected state";
  endif;
  entry[e].old_sig := entry[e].sig_fetch.data;
  entry[e].sig_fetch.state := M_IDLE;
  undefine entry[e].sig_fetch.data;
end;

rule "header prefetch response"
  entry[e].hdr_fetch.state = M_RSP | entry[e].hdr_fetch.state = M_ERR
==>
begin
  if entry[e].phase != P_FILL then
    error "header response in an unexpected state";
  endif;
  if entry[e].hdr_fetch.state = M_RSP then
    entry[e].old_header := entry[e].hdr_fetch.header;
    entry[e].hdr_fetch.state := M_IDLE;
    undefine entry[e].hdr_fetch.header;
  elsif !entry[e].hdr_retried then
    entry[e].hdr_retried := true;
    entry[e].hdr_fetch.state := M_REQ;
  else
    entry[e].hdr_failed := true;
    entry[e].hdr_fetch.state := M_IDLE;
  endif;
end;

-- The poisoned header's OKAY lets the body go, or the signatures of a solid SB.
rule "poisoned header write response"
  entry[e].poison_write = M_RSP
==>
begin
  if entry[e].phase != P_POISON then
    error "poisoned header B in an unexpected state";
  endif;
  entry[e].poison_write := M_IDLE;
  if entry[e].new_header.solid then
    entry[e].sig_write := M_REQ;
  else
    entry[e].body_write := M_REQ;
  endif;
  entry[e].phase := P_WRITE;
end;

rule "merge body response"
  entry[e].body_fetch.state = M_RSP
==>
begin
  if entry[e].phase != P_MERGE then
    error "merge body in an unexpected state";
  endif;
  entry[e].data := (entry[e].body_fetch.data % 2) + 2 * (entry[e].data / 2);
  entry[e].low_valid := true;
  entry[e].merged := true;
  entry[e].phase := P_FILL;
  entry[e].body_fetch.state := M_IDLE;
  undefine entry[e].body_fetch.data;
end;

rule "body write response"
  entry[e].body_write = M_RSP
==>
begin
  if entry[e].phase != P_WRITE | entry[e].body_done then
    error "body B in an unexpected state";
  endif;
  entry[e].body_done := true;
  entry[e].body_write := M_IDLE;
end;

rule "signature write response"
  entry[e].sig_write = M_RSP
==>
begin
  if entry[e].phase != P_WRITE | entry[e].sig_done then
    error "signature B in an unexpected state";
  endif;
  entry[e].sig_done := true;
  entry[e].sig_write := M_IDLE;
end;

-- Retirement updates a cached header in place and drops the hazard.
rule "header write response"
  entry[e].hdr_write = M_RSP
==>
begin
  if entry[e].phase != P_HEADER then
    error "header B in an unexpected state";
  endif;
  if cache_valid then
    cache_header := entry[e].new_header;
  endif;
  drop_hazard(e);
  clear_entry(e);
end;
endruleset;

-- CLIENT READS

-- A run with a read error has one client read.
rule "read accepted"
  reads_done < READS & reader.phase = R_IDLE & !hold & (read_errors_done > 0 -> reads_done = 0)
==>
begin
  reader.phase := R_HAZARD;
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

rule "hazard clear, slot lookup"
  reader.phase = R_HAZARD & forall e: entry_t do !reader.waits[e] endforall
==>
begin
  assert reader.registered "reader past its hazard wait is not registered";
  if slot.valid & !slot.stale then
    assert slot.ready "hit on a slot still fetching";
    reader.registered := false;
    reader.phase := R_RETURN;
    return;
  endif;

  slot.valid := true;
  slot.stale := any_write();
  slot.ready := false;
  undefine slot.data;
  if cache_valid then
    if cache_header.solid then
      slot.data := cache_header.colour;
      slot.ready := true;
      reader.registered := false;
      reader.phase := R_RETURN;
    else
      reader.body_fetch.state := M_REQ;
      reader.half := cache_header.half;
      reader.phase := R_BODY;
    endif;
  else
    reader.hdr_fetch.state := M_REQ;
    reader.phase := R_HEADER;
  endif;
end;

rule "header fetch response"
  reader.hdr_fetch.state = M_RSP
==>
var h: header_t;
begin
  if reader.phase != R_HEADER then
    error "header fill in an unexpected state";
  endif;
  h := reader.hdr_fetch.header;
  if h.corrupt then
    error "read saw the poisoned header";
  endif;
  cache_valid := true;
  cache_header := h;
  reader.hdr_fetch.state := M_IDLE;
  undefine reader.hdr_fetch.header;
  if h.solid then
    slot.data := h.colour;
    slot.ready := true;
    reader.registered := false;
    reader.phase := R_RETURN;
  else
    reader.body_fetch.state := M_REQ;
    reader.half := h.half;
    reader.phase := R_BODY;
  endif;
end;

rule "body fetch response"
  reader.body_fetch.state = M_RSP
==>
begin
  if reader.phase != R_BODY then
    error "body beat in an unexpected state";
  endif;
  slot.data := reader.body_fetch.data;
  slot.ready := true;
  reader.body_fetch.state := M_IDLE;
  undefine reader.body_fetch.data;
  reader.registered := false;
  reader.phase := R_RETURN;
end;

rule "read data returned"
  reader.phase = R_RETURN
==>
begin
  if !seen_since(reader.image, reader.oldest, slot.data) then
    error "read returned data older than the last B";
  endif;
  reads_done := reads_done + 1;
  clear_reader();
end;

-- FRAME

-- The second set of buffers holds a solid (0) or a compressed (1) image,
-- taken here so that runs without FRAME do not carry it.
ruleset b: 0..1 do
rule "FRAME written"
  frames_done = 0 & !hold & read_errors_done = 0
==>
begin
  init_image(1, b);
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
  drop_cache();
  if reader.phase = R_IDLE | reader.phase = R_HAZARD then
    drop_slot();
  else
    slot.stale := true;
  endif;
  hold := false;
end;

rule "quiescent"
  idle() & writes_done = WRITES
  & ((reads_done = READS & frames_done = 1) | (read_errors_done > 0 & reads_done > 0))
==>
begin
end;

-- PROPERTIES

invariant "memory holds a whole image that was written"
  forall i: image_t do in_use(i) -> holds_posted_image(i) endforall;

invariant "quiescent memory holds the last B"
  idle() -> forall i: image_t do in_use(i) -> decoded(memory[i]) = history[i][last_b[i]] endforall;

invariant "quiescent cache matches memory"
  (idle() & cache_valid) -> cache_header = memory[active].header;

invariant "quiescent slot holds the last B"
  (idle() & slot.valid & !slot.stale)
  -> (slot.ready & slot.data = history[active][last_b[active]]);

liveness "everything can drain"
  idle();
