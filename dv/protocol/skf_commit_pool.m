-- Cut to finish within five minutes: one class, no FRAME and no refill read
-- errors, only body and header writes fail among the commit writes, a run
-- has either a reset or master errors, a second error hits only the retry
-- of a failed header read or free write, and a reset comes only while no
-- read is in flight. Every client write covers its whole SB, writes of SB 0
-- are solid or image 1 and writes of SB 1 are solid, and the read is a
-- texture read of SB 0 through a texture header cache that holds its header
-- at the start.
-- Memory serves the body and signature writes of a commit together, and a
-- refill goes out only for an allocation that waits.

const
  WRITES: 3;
  READS: 1;
  RESETS: 1;
  ERRORS: 2;                 -- master errors in one run
  RING: 4;                   -- ring entries, 2^n with n = 2
  QUEUE: 2;                  -- prefetch queue entries
  FREES: 2;                  -- frees in flight

type
  sb_t: 0..1;
  block_t: 0..2;
  ring_value_t: 0..3;        -- 3 is a block outside the pool
  index_t: 0..RING - 1;
  pointer_t: 0..2 * RING - 1;
  queue_t: 0..QUEUE - 1;
  free_t: 0..FREES - 1;
  entry_t: 0..1;
  value_t: 0..2;             -- 0 is a solid SB, 1 and 2 compressed images
  version_t: 0..WRITES;
  tag_t: 0..WRITES;          -- client write whose body a block holds, 0 at start

  -- A compressed header names a block and the body write the block must
  -- hold. A solid header names no block.
  header_t: record
    solid: boolean;
    block: block_t;
    tag: tag_t;
    value: value_t;          -- digest, the image the signatures were computed from
  end;

  msg_t: enum { M_IDLE, M_REQ, M_DONE, M_ERROR };

  phase_t: enum { P_FREE, P_WAIT_OLDER, P_PREFETCH, P_ALLOCATE, P_WAIT_READER, P_WRITE, P_HEADER,
                  P_FREE_REQUEST };

  free_kind_t: enum { FREE_OLD, FREE_RETURN };

  entry_rec_t: record
    phase: phase_t;
    sb: sb_t;
    value: value_t;
    version: version_t;
    tag: tag_t;
    prefetch: msg_t;
    hdr_retried: boolean;
    hdr_failed: boolean;     -- both old header reads failed
    old_header: header_t;
    old_sig: value_t;
    alloc: boolean;
    block: block_t;
    body_write: msg_t;
    sig_write: msg_t;
    hdr_write: msg_t;
    free_kind: free_kind_t;
    free_block: block_t;
  end;

  free_state_t: enum { F_NONE, F_PEND, F_RETRY, F_OKAY };

  free_rec_t: record
    state: free_state_t;
    pointer: pointer_t;
    block: block_t;
  end;

  read_phase_t: enum { R_IDLE, R_HAZARD, R_HEADER, R_BODY };

  reader_t: record
    phase: read_phase_t;
    sb: sb_t;
    oldest: version_t;
    waits: array [entry_t] of boolean;
    registered: boolean;
    header: header_t;
  end;

var
  -- memory
  mem_header: array [sb_t] of header_t;
  mem_sig: array [sb_t] of value_t;
  mem_block: array [block_t] of tag_t;
  ring: array [index_t] of ring_value_t;

  -- golden image
  history: array [sb_t] of array [version_t] of value_t;
  last_b: array [sb_t] of version_t;

  -- pool
  head: pointer_t;
  tail: pointer_t;
  issue: pointer_t;
  refill: pointer_t;         -- next entry to prefetch
  refill_count: 0..QUEUE;    -- entries of the refill read in flight
  queue: array [queue_t] of ring_value_t;
  queue_count: 0..QUEUE;
  held: boolean;             -- tail held after a free failed twice
  frees: array [free_t] of free_rec_t;
  leaks: 0..7;               -- POOL_LEAK

  entry: array [entry_t] of entry_rec_t;
  reader: reader_t;
  cache_valid: boolean;      -- texture header cache, SB 0
  cache_header: header_t;

  writes_done: 0..WRITES;
  reads_done: 0..READS;
  resets_done: 0..RESETS;
  errors_done: 0..ERRORS;

-- POINTERS

function ring_index(p: pointer_t): index_t;
begin
  return p % RING;
end;

function distance(origin: pointer_t; target: pointer_t): 0..2 * RING - 1;
begin
  return (target + 2 * RING - origin) % (2 * RING);
end;

function next(p: pointer_t): pointer_t;
begin
  return (p + 1) % (2 * RING);
end;

function is_free_entry(p: pointer_t): boolean;
begin
  return distance(head, p) < distance(head, tail);
end;

function good(v: ring_value_t): boolean;
begin
  return v <= 2;
end;

-- NAMES

function names(h: header_t; b: block_t): boolean;
begin
  return !isundefined(h.solid) & !h.solid & h.block = b;
end;

function named_in_memory(b: block_t): boolean;
begin
  return exists s: sb_t do names(mem_header[s], b) endexists;
end;

function named_by_cache(b: block_t): boolean;
begin
  return cache_valid & names(cache_header, b);
end;

procedure drop_cache();
begin
  cache_valid := false;
  undefine cache_header;
end;

function named_by_reader(b: block_t): boolean;
begin
  return reader.registered & (reader.phase = R_BODY) & names(reader.header, b);
end;

function held_by_commit(b: block_t): boolean;
begin
  return exists e: entry_t do
    entry[e].phase != P_FREE & entry[e].phase != P_FREE_REQUEST & !isundefined(entry[e].block)
    & entry[e].block = b
  endexists;
end;

function free_in_ring(b: block_t): boolean;
begin
  return exists p: pointer_t do is_free_entry(p) & ring[ring_index(p)] = b endexists;
end;

-- HELPERS

function entry_busy(e: entry_t): boolean;
begin
  return entry[e].phase != P_FREE;
end;

-- a write of X that has not retired, which later writes and reads of X wait for
function write_of(e: entry_t; s: sb_t): boolean;
begin
  return entry_busy(e) & entry[e].phase != P_FREE_REQUEST & entry[e].sb = s;
end;

function free_blocks(): 0..RING;
var n: 0..RING;
begin
  n := 0;
  for p: pointer_t do
    if is_free_entry(p) & good(ring[ring_index(p)]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function named_blocks(): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: sb_t do
    if !mem_header[s].solid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function frees_in_flight(): 0..FREES;
var n: 0..FREES;
begin
  n := 0;
  for f: free_t do
    if frees[f].state != F_NONE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function pool_idle(): boolean;
begin
  return frees_in_flight() = 0 & refill_count = 0;
end;

function idle(): boolean;
begin
  return !exists e: entry_t do entry_busy(e) endexists & reader.phase = R_IDLE & pool_idle();
end;

function decode(s: sb_t): value_t;
begin
  return mem_header[s].value;
end;

procedure clear_entry(e: entry_t);
begin
  entry[e].phase := P_FREE;
  undefine entry[e].sb;
  undefine entry[e].value;
  undefine entry[e].version;
  undefine entry[e].tag;
  entry[e].prefetch := M_IDLE;
  undefine entry[e].hdr_retried;
  undefine entry[e].hdr_failed;
  undefine entry[e].old_header;
  undefine entry[e].old_sig;
  undefine entry[e].alloc;
  undefine entry[e].block;
  entry[e].body_write := M_IDLE;
  entry[e].sig_write := M_IDLE;
  entry[e].hdr_write := M_IDLE;
  undefine entry[e].free_kind;
  undefine entry[e].free_block;
end;

procedure clear_reader();
begin
  reader.phase := R_IDLE;
  undefine reader.sb;
  undefine reader.oldest;
  for e: entry_t do
    reader.waits[e] := false;
  endfor;
  reader.registered := false;
  undefine reader.header;
end;

procedure clear_free(f: free_t);
begin
  frees[f].state := F_NONE;
  undefine frees[f].pointer;
  undefine frees[f].block;
end;

procedure count_leak();
begin
  if leaks < 7 then
    leaks := leaks + 1;
  endif;
end;

-- A write of X left the pipeline: younger writes of X and readers stop
-- waiting for it.
procedure drop_hazard(e: entry_t);
begin
  for o: entry_t do
    if o != e & entry[o].phase = P_WAIT_OLDER & entry[o].sb = entry[e].sb then
      entry[o].phase := P_PREFETCH;
      entry[o].prefetch := M_REQ;
      entry[o].hdr_retried := false;
      entry[o].hdr_failed := false;
    endif;
  endfor;
  reader.waits[e] := false;
  if reader.phase = R_HAZARD & forall o: entry_t do !reader.waits[o] endforall then
    reader.registered := true;
  endif;
end;

-- The write is lost and memory keeps the old image, so the golden image of
-- its version is what memory holds.
-- A commit that ends without its header drops the cached header of its SB.
procedure lose_write(e: entry_t);
begin
  history[entry[e].sb][entry[e].version] := decode(entry[e].sb);
  if entry[e].sb = 0 then
    drop_cache();
  endif;
end;

procedure retire(e: entry_t);
begin
  drop_hazard(e);
  clear_entry(e);
end;

-- Tail moves in order over entries whose B was OKAY.
procedure advance_tail();
var moved: boolean;
begin
  moved := true;
  while moved do
    moved := false;
    for f: free_t do
      if frees[f].state = F_OKAY & frees[f].pointer = tail then
        tail := next(tail);
        clear_free(f);
        moved := true;
      endif;
    endfor;
  endwhile;
end;

-- The front of the queue is handed out or discarded, and head moves over it.
procedure pop_queue();
begin
  for q: queue_t do
    if q < QUEUE - 1 then
      if q + 1 < queue_count then
        queue[q] := queue[q + 1];
      else
        undefine queue[q];
      endif;
    endif;
  endfor;
  undefine queue[QUEUE - 1];
  queue_count := queue_count - 1;
  head := next(head);
end;

-- Software builds the ring from the headers: every block that no header
-- names is free.
procedure rebuild_ring();
begin
  head := 0;
  tail := 0;
  for b: block_t do
    if !named_in_memory(b) then
      ring[ring_index(tail)] := b;
      tail := next(tail);
    endif;
  endfor;
  issue := tail;
  refill := head;
  refill_count := 0;
  for q: queue_t do
    undefine queue[q];
  endfor;
  queue_count := 0;
  held := false;
  for f: free_t do
    clear_free(f);
  endfor;
  leaks := 0;
end;

-- START

-- SB 0 names block 0 and SB 1 block 1. The ring holds block 2, and in
-- layout 1 a block outside the pool after it. The entries past the tail hold
-- blocks of an earlier lap.
ruleset layout: 0..1 do
startstate "pool carved, two SBs written"
begin
  for s: sb_t do
    mem_header[s].solid := false;
    mem_header[s].block := s;
    mem_header[s].tag := 0;
    mem_header[s].value := s + 1;
    mem_sig[s] := s + 1;
  endfor;
  for b: block_t do
    mem_block[b] := 0;
  endfor;

  for i: index_t do
    ring[i] := i % 3;
  endfor;
  head := 0;
  tail := 0;
  for b: block_t do
    if !named_in_memory(b) then
      ring[ring_index(tail)] := b;
      tail := next(tail);
    endif;
  endfor;
  if layout = 1 then
    ring[ring_index(tail)] := 3;
    tail := next(tail);
  endif;
  issue := tail;
  refill := 0;
  refill_count := 0;
  undefine queue;
  queue_count := 0;
  held := false;
  for f: free_t do
    clear_free(f);
  endfor;
  leaks := 0;
  cache_valid := true;
  cache_header := mem_header[0];

  for s: sb_t do
    undefine history[s];
    history[s][0] := mem_header[s].value;
    last_b[s] := 0;
  endfor;
  for e: entry_t do
    clear_entry(e);
  endfor;
  clear_reader();
  writes_done := 0;
  reads_done := 0;
  resets_done := 0;
  errors_done := 0;
end;
endruleset;

-- CLIENT WRITES

-- Every write covers its SB and its B is posted at once.
ruleset s: sb_t; v: 0..1 do
rule "write accepted"
  writes_done < WRITES & exists e: entry_t do !entry_busy(e) endexists & (s = 1 -> v = 0)
==>
var taken: boolean;
begin
  taken := false;
  for e: entry_t do
    if !taken & !entry_busy(e) then
      taken := true;
      entry[e].sb := s;
      entry[e].value := v;
      entry[e].version := last_b[s] + 1;
      entry[e].tag := writes_done + 1;
      if exists o: entry_t do o != e & write_of(o, s) endexists then
        entry[e].phase := P_WAIT_OLDER;
      else
        entry[e].phase := P_PREFETCH;
        entry[e].prefetch := M_REQ;
        entry[e].hdr_retried := false;
        entry[e].hdr_failed := false;
      endif;
    endif;
  endfor;
  last_b[s] := last_b[s] + 1;
  history[s][last_b[s]] := v;
  writes_done := writes_done + 1;
end;
endruleset;

-- COMMIT

function trusted(e: entry_t): boolean;
begin
  return !entry[e].hdr_failed & entry[e].old_sig = entry[e].old_header.value;
end;

ruleset e: entry_t do

-- Elimination, then a solid commit or an allocation.
rule "decide"
  entry[e].phase = P_PREFETCH & entry[e].prefetch = M_DONE
==>
begin
  if trusted(e) & entry[e].value = entry[e].old_sig then
    if decode(entry[e].sb) != entry[e].value then
      error "elimination dropped a needed write";
    endif;
    retire(e);
    return;
  endif;
  entry[e].alloc := entry[e].value != 0;
  entry[e].phase := entry[e].alloc ? P_ALLOCATE : P_WAIT_READER;
end;

-- The first write waits while a reader of X is registered.
rule "issue data writes"
  entry[e].phase = P_WAIT_READER & !(reader.registered & reader.sb = entry[e].sb)
==>
begin
  entry[e].phase := P_WRITE;
  if entry[e].alloc then
    entry[e].body_write := M_REQ;
  endif;
  entry[e].sig_write := M_REQ;
end;

-- The header goes once every data B is back. A body error skips it and
-- returns the new block.
rule "header write"
  entry[e].phase = P_WRITE & entry[e].sig_write = M_DONE
==>
begin
  if entry[e].body_write = M_ERROR then
    lose_write(e);
    drop_hazard(e);
    entry[e].phase := P_FREE_REQUEST;
    entry[e].free_kind := FREE_RETURN;
    entry[e].free_block := entry[e].block;
    return;
  endif;
  entry[e].phase := P_HEADER;
  entry[e].hdr_write := M_REQ;
end;

-- POOL

-- Allocation from the front of the queue. A ring that is empty fails the
-- commit, and an empty queue of a ring that is not waits for a refill.
rule "allocate"
  entry[e].phase = P_ALLOCATE & (head = tail | (queue_count > 0 & good(queue[0])))
==>
var b: block_t;
begin
  if head = tail then
    lose_write(e);
    retire(e);
    return;
  endif;
  b := queue[0];
  if named_in_memory(b) | held_by_commit(b) then
    error "block handed out while a header or a commit holds it";
  endif;
  if named_by_cache(b) then
    error "block handed out while a cached header names it";
  endif;
  pop_queue();
  entry[e].block := b;
  entry[e].phase := P_WAIT_READER;
end;

-- Retirement sends the free to the pool, which takes the issue pointer at
-- once.
rule "pool takes free"
  entry[e].phase = P_FREE_REQUEST & (held | frees_in_flight() < FREES)
==>
var taken: boolean;
begin
  if held | distance(head, issue) = RING then
    count_leak();
  else
    taken := false;
    for f: free_t do
      if !taken & frees[f].state = F_NONE then
        taken := true;
        frees[f].state := F_PEND;
        frees[f].pointer := issue;
        frees[f].block := entry[e].free_block;
      endif;
    endfor;
    issue := next(issue);
  endif;
  clear_entry(e);
end;

endruleset;

-- A bad entry at the front of the queue is dropped and consumed.
rule "discard bad entry"
  queue_count > 0 & !good(queue[0])
==>
begin
  pop_queue();
end;

-- A refill reads entries below the tail only.
rule "refill read"
  refill_count = 0 & queue_count = 0 & refill != tail
  & exists e: entry_t do entry[e].phase = P_ALLOCATE endexists
==>
var n: 0..2 * RING - 1;
begin
  n := distance(refill, tail);
  if n > QUEUE - queue_count then
    n := QUEUE - queue_count;
  endif;
  refill_count := n;
end;

-- MEMORY

ruleset e: entry_t do

ruleset fail: boolean do
rule "memory serves prefetch"
  entry[e].prefetch = M_REQ
  & (fail -> resets_done = 0 & (errors_done = 0 | (errors_done = 1 & entry[e].hdr_retried)))
==>
begin
  entry[e].old_sig := mem_sig[entry[e].sb];
  if !fail then
    entry[e].old_header := mem_header[entry[e].sb];
    entry[e].prefetch := M_DONE;
  else
    errors_done := errors_done + 1;
    if entry[e].hdr_retried then
      entry[e].hdr_failed := true;
      entry[e].prefetch := M_DONE;
    else
      entry[e].hdr_retried := true;
    endif;
  endif;
end;

rule "memory serves body and signature writes"
  entry[e].sig_write = M_REQ & (fail -> resets_done = 0 & errors_done = 0 & entry[e].alloc)
==>
var b: block_t;
begin
  mem_sig[entry[e].sb] := entry[e].value;
  entry[e].sig_write := M_DONE;
  if !entry[e].alloc then
    return;
  endif;
  b := entry[e].block;
  if named_in_memory(b) | named_by_reader(b) then
    error "block written while a header in memory or a registered reader names it";
  endif;
  if fail then
    errors_done := errors_done + 1;
    undefine mem_block[b];
    entry[e].body_write := M_ERROR;
  else
    mem_block[b] := entry[e].tag;
    entry[e].body_write := M_DONE;
  endif;
end;

-- A header write error may come after memory stored the header. Either
-- block may then be named, so neither is freed and one is counted leaked.
ruleset stored: boolean do
rule "memory serves header write"
  entry[e].hdr_write = M_REQ & (fail -> resets_done = 0 & errors_done = 0) & (stored -> fail)
==>
var h: header_t;
    s: sb_t;
begin
  s := entry[e].sb;
  h.solid := !entry[e].alloc;
  h.value := entry[e].value;
  if entry[e].alloc then
    h.block := entry[e].block;
    h.tag := entry[e].tag;
    if mem_block[h.block] != h.tag then
      error "header names a block that does not hold its body";
    endif;
  endif;
  entry[e].hdr_write := M_DONE;
  if !fail | stored then
    mem_header[s] := h;
  endif;
  if s = 0 & cache_valid then
    cache_header := h;
  endif;
  if fail then
    errors_done := errors_done + 1;
    if s = 0 then
      drop_cache();
    endif;
    history[s][entry[e].version] := decode(s);
    count_leak();
    retire(e);
    return;
  endif;
  drop_hazard(e);
  if entry[e].hdr_failed then
    count_leak();
    clear_entry(e);
  elsif !entry[e].old_header.solid then
    entry[e].phase := P_FREE_REQUEST;
    entry[e].free_kind := FREE_OLD;
    entry[e].free_block := entry[e].old_header.block;
  else
    clear_entry(e);
  endif;
end;
endruleset;

endruleset;

endruleset;

rule "memory serves refill read"
  refill_count > 0
==>
begin
  for i: 0..QUEUE - 1 do
    if i < refill_count then
      if !is_free_entry(refill) then
        error "refill read an entry at or above the tail";
      endif;
      queue[queue_count] := ring[ring_index(refill)];
      queue_count := queue_count + 1;
      refill := next(refill);
    endif;
  endfor;
  refill_count := 0;
end;

-- Frees share one write ID. Memory may still serve them in any order, which
-- the in-order tail covers.
ruleset f: free_t; fail: boolean do
rule "memory serves free write"
  (frees[f].state = F_PEND | frees[f].state = F_RETRY)
  & (fail -> resets_done = 0 & (errors_done = 0 | (errors_done = 1 & frees[f].state = F_RETRY)))
==>
var p: pointer_t;
begin
  p := frees[f].pointer;
  if is_free_entry(p) then
    error "free write to an entry between head and tail";
  endif;
  if fail then
    errors_done := errors_done + 1;
    if frees[f].state = F_PEND then
      frees[f].state := F_RETRY;
    else
      held := true;
      for o: free_t do
        if frees[o].state != F_NONE & distance(head, frees[o].pointer) >= distance(head, p) then
          count_leak();
          clear_free(o);
        endif;
      endfor;
    endif;
    return;
  endif;
  ring[ring_index(p)] := frees[f].block;
  frees[f].state := F_OKAY;
  advance_tail();
end;
endruleset;

-- CLIENT READS

rule "read accepted"
  reads_done < READS & reader.phase = R_IDLE
==>
begin
  reader.phase := R_HAZARD;
  reader.sb := 0;
  reader.oldest := last_b[0];
  for e: entry_t do
    reader.waits[e] := write_of(e, 0);
  endfor;
  reader.registered := forall e: entry_t do !reader.waits[e] endforall;
end;

procedure finish_read(v: value_t);
begin
  if !exists k: version_t do
       k >= reader.oldest & k <= last_b[reader.sb] & history[reader.sb][k] = v
     endexists then
    error "read returned data older than the last B";
  endif;
  reads_done := reads_done + 1;
  clear_reader();
end;

-- A hit in the texture header cache takes the cached header, and a miss
-- fills the cache.
rule "memory serves header fetch"
  reader.phase = R_HAZARD & reader.registered
==>
var h: header_t;
begin
  if cache_valid then
    h := cache_header;
  else
    h := mem_header[reader.sb];
    cache_valid := true;
    cache_header := h;
  endif;
  if h.solid then
    finish_read(h.value);
    return;
  endif;
  reader.header := h;
  reader.phase := R_BODY;
end;

rule "memory serves body fetch"
  reader.phase = R_BODY
==>
begin
  if mem_block[reader.header.block] != reader.header.tag then
    error "reader saw a block of another image";
  endif;
  finish_read(reader.header.value);
end;

-- RESET

-- Memory keeps headers, blocks and ring entries. Software rebuilds the ring
-- from the headers before it enables the surface again.
rule "reset"
  resets_done < RESETS & errors_done = 0 & reader.phase = R_IDLE
==>
begin
  for e: entry_t do
    clear_entry(e);
  endfor;
  if reader.phase != R_IDLE then
    reads_done := reads_done + 1;
  endif;
  clear_reader();
  drop_cache();
  rebuild_ring();
  for s: sb_t do
    undefine history[s];
    history[s][0] := decode(s);
    last_b[s] := 0;
  endfor;
  resets_done := resets_done + 1;
end;

rule "quiescent"
  idle() & writes_done = WRITES & reads_done = READS
==>
begin
end;

-- PROPERTIES

invariant "no block is named by two headers"
  forall b: block_t do !(names(mem_header[0], b) & names(mem_header[1], b)) endforall;

invariant "no block is both free and named"
  forall b: block_t do !(free_in_ring(b) & named_in_memory(b)) endforall;

invariant "no block is free twice"
  forall p: pointer_t do forall o: pointer_t do
    (is_free_entry(p) & is_free_entry(o) & p != o & good(ring[ring_index(p)]))
    -> ring[ring_index(p)] != ring[ring_index(o)]
  endforall endforall;

invariant "quiescent texture cache matches memory"
  (idle() & cache_valid) -> cache_header = mem_header[0];

invariant "quiescent memory holds the last B"
  idle() -> forall s: sb_t do decode(s) = history[s][last_b[s]] endforall;

-- Every block is free, named by a header or counted as leaked. The count
-- can exceed the blocks lost: an old header that could not be read counts
-- one leak even when it named no block.
invariant "quiescent pool accounts for every block"
  idle() -> free_blocks() + named_blocks() + leaks >= 3;

liveness "everything can drain"
  idle();
