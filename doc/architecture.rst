Microarchitecture
=================

Skimmia-FBC has one 256-bit AXI4 slave port, shared by the GPU's render writes and the display reader, and one
256-bit AXI4 master port towards the interconnect. The block runs on one clock (``clk_i``, 333 MHz in ASAP7) with
one active-low asynchronous reset (``rst_ni``), and the APB4 register port is on the same clock.

Every superblock (SB) of a surface is stored as a header, a body slot and a signature slot, as the compressed
surface format document describes. Writes are gathered per SB in an assembly buffer, encoded in one pass and
committed body first, header last. Reads look up the SB header, fetch the body, decode it into a decompressed SB
buffer and return the requested beats in AXI order.

Top level
---------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clk_i``
     - in
     - logic
     - core clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``slv_req_i``, ``slv_rsp_o``
     - in, out
     - AXI4 request and response structs
     - GPU writes and display reads, 40-bit address, 256-bit data, 4-bit ID
   * - ``mst_req_o``, ``mst_rsp_i``
     - out, in
     - AXI4 request and response structs
     - memory side, 40-bit address, 256-bit data, 6-bit ID, AxQOS driven
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - APB4 structs
     - registers, 12-bit address, 32-bit data
   * - ``irq_o``
     - out
     - logic
     - level interrupt

``skf_top`` takes the six struct types as type parameters and one ``skf_cfg_t`` configuration struct. Its default
values are 16 surfaces, 4 assembly buffers, 8 decompressed SB buffers (slots), a 64-entry header cache in 16 sets of
4 ways, 8 MSHRs, 8 commit entries, 32 master read credits and 16 master write credits. Bus widths are package
parameters. Units talk through ``valid``/``ready`` channels that carry packed structs from ``skf_pkg``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - state
   * - ``skf_regs``
     - APB4 slave, 16 descriptors with shadows, FRAME and INVALIDATE with the global hold, epochs, counters, error
       log, interrupt
     - descriptor flops, counters
   * - ``skf_wr_front``
     - AXI write slave, surface decode, SB split, assembly buffers with byte-valid masks, full or partial
       detection, posted B, pass-through write buffering
     - 4 assembly buffers, B queues, 16-beat pass-through W buffer
   * - ``skf_sig``
     - CRC-32 of 32 bytes a cycle in two 16-byte lanes (two R8 tiles a cycle)
     - none across SBs
   * - ``skf_sig_cache``
     - old signature and old header prefetch per assembly buffer, compare, elimination decision, signature write
       data, header completion
     - 4 signature and header slots
   * - ``skf_enc_xform``
     - format unpack, YCoCg-R, FP16 mapping, prediction, zigzag
     - one tile row of context
   * - ``skf_enc_pack``
     - width selection, raw and solid escapes, bit packing, byte packing into body beats, header length and mode
       fields
     - tile length prefix
   * - ``skf_wr_engine``
     - commit table, body read-out, body, signature and header writes, B tracking, retirement
     - 8 commit entries
   * - ``skf_rd_front``
     - AXI read slave with 16 IDs, surface decode, split into SB pieces, hazard check, pass-through AR
     - hazard snapshot, pass-through part queue
   * - ``skf_hdr_cache``
     - header cache, MSHRs, header checks, body fetch, decoder job issue
     - tags, header RAM, MSHRs
   * - ``skf_dec``
     - body unpack, inverse prediction, inverse transforms, format pack, 32 output bytes a cycle
     - job FIFO, 128-beat body FIFO
   * - ``skf_rd_buf``
     - 8 slots, slot tags and stale bits, per-ID reorder and return, SLVERR return, pass-through R
     - 8 slot RAMs, per-ID queues, pass-through R FIFO
   * - ``skf_mst_arb``
     - AR and AW/W arbitration, credits, ID map, R and B routing, QoS and write floor
     - credit counters, write-floor window

``skf_fifo``, ``skf_rr_arb``, ``skf_ram_1r1w`` and ``skf_crc32`` are shared building blocks. RAMs, clock gates and
synchronizers sit behind wrappers.

Encoder and decoder each move 32 client bytes a cycle in every format. That is two tiles a cycle in R8, one tile a
cycle in RG8 and RGB565, one tile every two cycles in RGBA8 and RGB10A2 and one tile every four cycles in RGBA16F.
Lanes are sized for the widest case of each stage (48 channel samples a cycle for RGB565, 17-bit samples for
RGBA16F).

Write path
----------

#. ``skf_wr_front`` takes AW and W in order and splits a surface write into SB pieces. The first piece for SB X
   allocates a free assembly buffer in state FILL, or joins the FILL buffer that already holds X. WSTRB, cut to the
   lanes of the beat's transfer, is the byte write mask of the buffer RAM and is ORed into the byte-valid mask, so
   partial beats need no read-modify-write. A beat left with no strobe is dropped in the fill stage and allocates
   no buffer. The B of a write returns OKAY once its last beat is in a buffer. At most 16 bursts are held between
   AW and B.
#. At allocation ``skf_sig_cache`` reads the old signatures (2 beats) and the old header (1 beat) of X straight from
   memory. Both land in the buffer's own slot, so their R beats are always accepted. The header cache is not used
   for this, because memory holds the newest header of X at that point (see the same-SB rule below). A header read
   that gets SLVERR or DECERR is issued once more from the same slot, and only the second error counts as a
   failed header read.
#. A full buffer closes two cycles after the beat that completes it reaches the fill stage. It also closes when a
   read of X hits it, when FRAME or INVALIDATE is written, or when another SB needs a buffer and none is free (the
   least recently written FILL buffer closes). Only a partial buffer that the burst in progress will still write
   stays open. An INCR burst never returns to an SB it has left, and a WRAP burst (512 bytes at most) touches two
   SBs at most. A buffer whose prefetch has not started yet (see same-SB ordering below) is not closed.
#. A closed partial buffer merges. The old body is fetched on the body stream with the old header from the
   prefetch, and ``skf_dec`` writes the decoded SB into the holes through the inverted byte mask. A solid old SB
   fills the holes with its colour. A faulty old header fills them with zeros and raises MERGE_HDR_ERR. The merge
   shares the header check, the body stream and the read-path credits with client reads, and the header check
   serves hits, fills and merges in turn, so display reads can't starve a merge.
#. The encode pass reads the full buffer at one beat a cycle into ``skf_sig`` and ``skf_enc_xform``. ``skf_enc_pack``
   writes the packed body back into the same buffer from beat 0. This is safe in place because packed tile t ends
   at or before byte ``(t+1)*T``, and a raw tile has been read in full before its record is written.
#. ``skf_sig_cache`` eliminates a full SB that was not merged when all of these hold:

   * the sixteen new CRCs equal the prefetched signatures;
   * the digest of the prefetched signatures equals the digest in the old header;
   * the old header is not faulty and has sig_valid set;
   * its format, epoch and body_page equal those of the surface's active descriptor;
   * the surface has elimination enabled.

   An eliminated SB frees its buffer with no memory write. A merged SB is always written.
#. Otherwise ``skf_sig_cache`` completes the header (digest, live half, epoch, body page, check code) from the mode
   and lengths that ``skf_enc_pack`` produced, and the SB takes a commit entry in ``skf_wr_engine``. The request
   carries a poison flag when the old header read failed twice.
#. The first memory write of the commit (the poisoned header, the body, or the signatures of a solid SB) waits
   until no reader of X is registered. ``skf_wr_engine`` checks its entries in allocation order and lets the first write go after the
   reader flag for X has stayed low for three cycles, because the flag lags the read path by up to two cycles. A reader
   registers only at the end of its hazard wait, so a read that waits for this write is never waited for.
#. A poisoned entry writes the poisoned header first and holds the head of the data queue until its B returns.
   Later entries wait behind it for that round trip, which only happens after a double read error. An OKAY lets
   the body go. An error retires the entry at once with the cached header of X dropped, and the buffer, whose
   body is never read, is freed in the cycles after the retirement.
#. The body leaves the buffer as one burst with its exact AWLEN, and the buffer is freed after its last beat. The
   signature write follows. The header is issued only after both B responses have returned OKAY, and the entry
   retires when the header B returns. At retirement the cached header of X is updated in place if present, the
   counters are updated and the hazard on X drops.

Body placement. The new body goes into the half that the old header does not name whenever the old header's check
code and mode are good. Only a corrupt header (bad check code or reserved mode) or a failed header read selects
half 0. A compressed header of another format is faulty for reads and merges but its half field is still used,
because its body is the live image of the SB and a reset before the new header would otherwise expose an
overwritten body. With the header as the last write, a reset or a write error at any point leaves every SB wholly
old or wholly new. After a failed header read half 0 can be the live half, so the commit first replaces the old
header with the poisoned header and waits for its B. From then until the new header lands the SB reads as a header
fault (SLVERR with RD_HDR_ERR) instead of as the old header over a partly rewritten body. No cached copy of the old
header survives this: reads of X wait for the commit entry in their hazard check, and retirement updates or drops
the cached header.

Same-SB ordering. A younger buffer for X may fill while an older write of X is in flight. It starts its prefetch,
merges and decides only after the older write has retired or been eliminated. Otherwise it could read signatures
that the older write is about to replace and eliminate wrongly.

Write errors. A SLVERR or DECERR on a body or signature write skips the header write of that SB, drops its cache
entry and raises MST_WR_ERR. The signature write is issued even after a body error. The posted data is lost, memory
keeps the old image (or the poisoned header, which reads as an error), and the new signatures that may have landed no longer match the old header's digest, so the
next identical write of X is not eliminated. An error on the header write retires the entry, drops the cached
header and raises MST_WR_ERR. An error on the poisoned header write is handled like a body error with nothing
written after it. None of these cases updates the counters.

Counters. An eliminated SB adds S to the surface's body bytes saved and 1 to its eliminated count. A written SB
adds ``S - 32 * body_beats``.

Read path
---------

#. ``skf_rd_front`` accepts AR and splits the burst into SB pieces (INCR and WRAP). A FIXED read to a surface, or a
   WRAP read whose length is not 2, 4, 8 or 16, gets SLVERR and raises ILLEGAL. AxSIZE above 5 is taken as 5.
   Pieces are processed in arrival order. Per slave ID, surface and pass-through reads are never in flight
   together, and a read of the other class waits until that ID drains. The same holds for writes.
#. Hazard check. When X is in an assembly buffer or a commit entry, the piece waits until every such write present
   at the check has retired, and a FILL buffer of X is asked to close. Writes of X that arrive later do not extend
   the wait. From the end of its wait the piece is a registered reader of X, until the decoder job of its slot has
   finished (at once when it attaches to a finished slot). A waiting piece is not a reader, so it never blocks the
   write it waits for.
#. ``skf_rd_buf`` looks X up in the slot tags. A hit on a slot that is not stale attaches the piece. A miss
   allocates the least recently used free slot and sends a lookup to ``skf_hdr_cache``. A slot is free only when
   no piece is attached and its decoder job has finished. A slot allocated while any write of X is in flight starts
   stale, and a write allocation for X marks every slot holding X stale. A stale slot serves only the pieces
   already attached. Slots are allocated in piece order, so the oldest waiting piece always holds a slot.
#. ``skf_hdr_cache`` merges secondary misses in its MSHRs and serves hits under misses. A good compressed header
   issues one body AR with the body's beat count and pushes a decoder job in the same order. Solid, faulty and
   zero-length jobs are pushed without an AR. All body reads use one master ID, so bodies return in issue order
   and never interleave. A body AR is issued only when the 128-beat body FIFO has room for all its beats and the
   decode work queued ahead of it is within FETCH_LEAD cycles.
#. ``skf_dec`` takes jobs in order and writes decoded beats to the job's destination (a slot, or an assembly buffer
   for a merge). Its output never stalls, so the body stream always drains. Length prefix sums are computed when
   the job is accepted, before its body arrives.
#. ``skf_rd_buf`` returns pieces in order per ID. A beat can return as soon as the decoder has written it. A burst
   is returned without interleaving and starts only when all its pieces hold slots or it is the oldest unreturned
   burst. A faulty header returns SLVERR with zero data for the beats of that SB, raises RD_HDR_ERR and logs the
   surface and SB index in ERR_LOG. A master error on a header read is returned the same way with MST_RD_ERR. A
   master error on a body beat makes the decoder write zeros with the error flag for the rest of that job, so the
   beats of the SB returned from then on get SLVERR with zero data while those already returned stay OKAY.

FRAME and INVALIDATE
--------------------

A write of FRAME or INVALIDATE sets HOLD. Both slave fronts then drop AWREADY and ARREADY, while bursts already accepted
continue and their W beats are still taken. Both commands pulse ``close_all``, which closes every FILL buffer. The close
stays armed until the bursts accepted before the command have drained and no FILL buffer is left, so a buffer that those
bursts open later is closed as well. When no assembly buffer, commit entry, read piece, decoder job, busy slot or master
transaction remains, the changed shadow descriptors are copied to the active set and each changed surface's epoch
increments. The header cache entries and slots of the affected surfaces (FRAME: the changed surfaces, INVALIDATE:
INVAL_MASK) are dropped, HOLD falls and FRAME_DONE is set. Every request therefore sees one active descriptor from
acceptance to completion, and units read descriptor fields from the active set by surface number.

Software writes INVALIDATE after it changes a surface's header, body or signature memory by another path, for
example after zero-filling a header buffer to clear the surface.

IDLE is set only when no transaction is in flight on either port and every assembly buffer and commit entry is
free. Posted data of a partial SB can sit in a FILL buffer indefinitely, so software writes FRAME and then waits
for IDLE before it resets the block.

Pass-through
------------

Addresses outside every enabled surface go to the master unchanged. A pass-through write burst is cut into parts
of at most 16 beats. All W beats of a part are held in ``skf_wr_front`` before its AW is issued, so master W never
waits for slave data and a commit can always use the W channel. One B returns to the slave per original burst,
with the worst response of its parts. WSTRB goes out unchanged. A pass-through read is cut into parts of at most
16 beats, and a part's AR is issued only when the pass-through R FIFO has room for all its beats. The FIFO is one
queue, so a part of another slave ID waits until it has drained and only one ID has pass-through reads in flight.
Master R and B are never held by the slave side, so surface and pass-through traffic can't block each other.

Master port
-----------

The master ID is ``{class[1:0], index[3:0]}``.

.. list-table::
   :header-rows: 1

   * - class
     - traffic
     - index
   * - 0
     - header fetch
     - MSHR number
   * - 1
     - body stream reads (display and merge)
     - 0
   * - 1
     - commit writes (body, signatures, header)
     - commit entry
   * - 2
     - write-side prefetch
     - ``{0, kind, buffer[1:0]}``, kind 0 signatures, 1 header
   * - 3
     - pass-through reads and writes
     - slave ID

Read credits are 32. Header and body reads (for client reads and merges) have 16 reserved, the write-side
prefetch 8 (two reads per assembly buffer) and pass-through 4, and the other 4 are shared. Write credits are 16 and
are shared by commit writes and pass-through parts. The block's own reads and writes carry AxCACHE 0011, AxPROT 0
and AxLOCK 0. ARQOS of header and body reads and of write-side reads and AWQOS of commit writes come from QOS, and
pass-through keeps the client's AxQOS. A window of WFLOOR cycles counts commit write beats. While the count is
under the floor, write-side reads win AR arbitration and AWQOS takes the urgent value. Otherwise display reads win.

Reset
-----

Reset clears all control state. The contents of the assembly buffers and slots are lost, including posted writes,
and no port accepts a transfer while ``rst_ni`` is low. An access in the first cycle after ``rst_ni`` rises is
handled normally. The reset of the block is also a reset of its AXI and APB links, so the clients and the
interconnect abandon the transactions they have in flight with it and memory keeps what it has already written.
Every SB keeps either its old or its new image, whichever header memory holds, or reads as a header fault when its
commit had written the poisoned header. After a reset the epochs restart,
which is why elimination also compares the body page.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - count
     - shape
     - ASAP7 macros
   * - assembly buffer
     - 4
     - 64 x 256, 1R1W, byte write mask
     - 4 x fakeregfile_64x64 each
   * - slot (decompressed SB buffer)
     - 8
     - 64 x 256, 1R1W
     - 4 x fakeregfile_64x64 each
   * - header cache data
     - 1
     - 64 x 256, 1R1W
     - 4 x fakeregfile_64x64
   * - decoder body FIFO
     - 1
     - 128 x 256, 1R1W
     - 8 x fakeregfile_64x64

The byte write mask of an assembly buffer is expanded to the bit mask of the macros. ``skf_ram_1r1w`` has a
behavioural model for simulation and maps to the macros in synthesis. Byte-valid masks, tags, signature slots and
the 16-beat pass-through buffers are flops.

Pipelines and budgets
---------------------

At 3.0 ns a stage holds about two dependent 32-bit adds at the slow corner. These paths are pipelined:

* width selection: zigzag, OR over fifteen residuals, leading one, width code and tile bit count (2 stages);
* packing: residual placement at offsets ``i*w`` (2 stages), byte alignment into body beats (1 stage), and a tile
  offset prefix of one add per tile;
* decoder: length prefix sums over sixteen 8-bit lengths (2 stages, before the body arrives), field extraction
  (3 stages), inverse prediction along the anti-diagonals of the tile (3 stages of two adds);
* surface decode: 16 pairs of 40-bit compares and a priority pick (2 stages), CRC-32 of 32 bytes (1 stage), header
  check code (1 stage).

Read latency. From the handshake of the last body beat of an SB on the master to the first R beat of that SB on
the slave takes at most 14 cycles, in a linear scan as well as for a lone read.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - body FIFO
     - 1
   * - field extraction
     - 3
   * - inverse prediction
     - 3
   * - inverse transform and pack
     - 2
   * - slot write
     - 1
   * - slot read
     - 1
   * - output register
     - 1
   * - spare
     - 2

Read throughput. A slot lives about 180 cycles (header miss, body fetch, return of 32 beats), so 6 of 8 slots keep
the decoder and the R channel busy. A body AR holds FIFO room for all its beats from issue until they are
consumed, about 60 + B cycles for a body of B beats. The 128-beat FIFO therefore covers the latency for 32-beat
RGBA8 bodies (128 beats per 93 cycles) and nearly for 64-beat raw RGBA16F bodies (128 per about 125 cycles).

Write throughput. An RGBA8 SB takes 32 cycles to fill and 32 to encode, so 4 buffers cover fill, encode, the
elimination decision and body read-out, for 1 KB and 4 KB bursts alike, because a full buffer closes in mid-burst.
The prefetch is issued at allocation, at least 64 cycles before the decision, against a 60-cycle memory latency.
A commit entry lives about 150 cycles, which needs 5 of the 8 entries and about 6 write credits. Incompressible
RGBA8 needs 35 master W beats per 32 slave beats, so the W channel alone caps it at 91%. The 95% target is
measured on the testsrc2 and smptebars frames and the noise figure is reported beside it.

Protocol models
---------------

The ordering between the write commit and reads was model-checked in Murphi before the RTL of ``skf_wr_engine``,
``skf_hdr_cache`` and the hazard logic of ``skf_rd_front``. ``make model`` runs both models outside CI. Both check
safety invariants and a liveness property (from every state, a state with nothing in flight can be reached), which
is the deadlock check.

``dv/protocol/skf_commit.m`` is the message model. It has one SB, two client writes (full or partial, so one can
merge), two reads one after the other, one slot, one header cache entry and one FRAME that moves the surface to a
second set of buffers. The memory serves every request and returns every response in any order, and a response in
a state that does not expect it is an error. It checks that:

* the header is written only after its body and signature responses;
* no read returns data older than the last B given for X;
* memory always decodes to a whole image that was posted, and to the last one when nothing is in flight;
* no elimination drops a needed write;
* a cached header and a non-stale slot match memory when nothing is in flight.

It leaves out slot pressure, several IDs, pass-through, merges of a faulty header, reset and master errors.

``dv/protocol/skf_wrpipe.m`` is the pipeline model. One rule is one clock cycle of the write front, the assembly
buffer table (2 buffers), the commit table (2 entries) and the registered-reader table (one reader that fills the
header cache), with only the stalls and bypasses listed in the write path above. Memory responses arrive between
cycles in any order. The SB has two halves, so a write can be full or partial, and the descriptor has a format, a
body page and a one-bit epoch that wraps. It includes one reset at any point (descriptors reprogrammed with any
format and page, epoch restarting), up to two errors on one old header read, so that its retry succeeds or fails
and leads to the poisoned header, one error on the poisoned header, body, signature or header write (a header may
be stored in spite of its error), one FRAME with any new format and page in runs without master errors, and writes
to other SBs that close a FILL buffer. It checks the same properties as the message model, with the data a read
decodes when its body fetch ends, plus elimination against the digest, epoch, body page and format. After both old
header reads fail, the SB must decode to a posted image or read as SLVERR through the poisoned header. It leaves
out slots, bursts that end partway through a body (the body half is never live while it is written), corrupt
headers other than the poisoned one, errors on the signature prefetch, the merge body read and client header reads,
a write error after a retry that succeeded, body and signature writes stored in spite of an error, and more than
two writes.

.. list-table:: Model results
   :header-rows: 1

   * - model
     - states
     - run time (8 threads)
     - result
   * - ``skf_commit.m``
     - 2,053,288
     - 77 s
     - pass
   * - ``skf_wrpipe.m``
     - 906,170
     - 144 s
     - pass

Both models keep constants that select the earlier form of each settled rule, and every such variant fails except
one. Without the epoch compare the pipeline model still passes, because its descriptor changes keep the header and
signature bases, so the epoch guards only base changes that the model leaves out. The models found these faults,
whose fixes are the rules stated above:

* A reader that registers while X is still in an assembly buffer waits for that write, and the write's body (or
  first) write waited for every registered reader, so the two waited for each other. The models fix this by letting
  the first write wait only for readers registered before its buffer was allocated, with a reader registering at
  acceptance. The RTL reaches the same outcome differently: a piece registers only at the end of its hazard wait,
  and the first write waits for every registered reader. Readers that passed their check before the buffer was
  allocated are waited for, and readers that wait for the write never are. The models keep registration at
  acceptance and do not check this form.
* A compressed old header of another format put the new body into half 0, which can be its own live half. A reset
  before the new header then left the old header over an overwritten body, and an identical rewrite of the old
  image was eliminated. Placement now uses the half field of any header with a good check code and mode.

They also reproduce a solid write overtaken by an old header fill, a descriptor change dropping cached data while
an old read is still queued, and the eliminations that the digest, body page and format checks prevent.
