Microarchitecture
=================

Skimmia-FBC has one 256-bit AXI4 slave port, shared by the GPU's render writes and the display reader, a second,
read-only one for the GPU's texture units, and one 256-bit AXI4 master port towards the interconnect. The block runs
on one clock (``clk_i``, 333 MHz in ASAP7) with one active-low asynchronous reset (``rst_ni``), and the APB4 register
port is on the same clock.

Every superblock (SB) of a surface is stored as a header, a body slot and a signature slot, as "Compressed surface
format" describes. Writes are gathered per SB in an assembly buffer, encoded in one pass and committed with the
header as the last write. Reads look up the SB header, fetch the body, decode it into a decompressed SB buffer and
return the requested beats in AXI order.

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
   * - ``tex_req_i``, ``tex_rsp_o``
     - in, out
     - AXI4 request and response structs
     - texture reads, same widths, writes refused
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

``skf_top`` takes the six struct types as type parameters and one ``skf_cfg_t`` configuration struct, whose fields
are listed in "Interface specification", section "Parameters". The figures in this document are for its defaults: 16
surfaces, 4 assembly buffers, 8 decompressed SB buffers (slots), a 64-entry header cache in 16 sets of 4 ways, 8
MSHRs, 8 commit entries, 32 master read credits and 16 master write credits, and 128 beats each for the decoder body
FIFO and the pass-through return queue. The texture path adds a 32-entry header cache in 8 sets of 4 ways, 8 MSHRs,
32 window slots, 16 read credits and 64 beats each for its body FIFO and pass-through return queue. Bus widths are
package parameters. Units talk through ``valid``/``ready`` channels that carry packed structs from ``skf_pkg``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - state
   * - ``skf_regs``
     - APB4 slave, 16 descriptors with shadows, FRAME and INVALIDATE with the global hold, epochs, counters, error
       log, interrupt, pool and ring registers with their shadows, POOL_LEAK and POOL_LOG
     - descriptor flops, pool register flops, counters
   * - ``skf_wr_front``
     - AXI write slave, surface decode, SB split, assembly buffers with byte-valid masks, full or partial
       detection, posted B, pass-through write buffering
     - 4 assembly buffers, B queues, 16-beat pass-through W buffer
   * - ``skf_sig``
     - CRC-32 of 32 bytes a cycle in two 16-byte lanes (two R8 tiles a cycle)
     - none across SBs
   * - ``skf_sig_cache``
     - old signature and old header prefetch per assembly buffer with one retry of a failed header read, compare,
       elimination and partial commit decision, signature write data, header completion, poison flag
     - 4 signature and header slots
   * - ``skf_enc_xform``
     - beat and coding format register, format unpack, low-bit flag of Y10 and UV10, YCoCg-R, FP16 mapping,
       prediction, zigzag
     - one tile row of context
   * - ``skf_enc_pack``
     - width selection, raw and solid escapes, bit packing, byte packing into body beats, header length and mode
       fields
     - tile length prefix
   * - ``skf_wr_engine``
     - commit table, body read-out, poisoned header, body or tile, signature and header writes, B tracking,
       retirement, free requests, ring entry writes and the pool log
     - 8 commit entries, 8-entry free queue
   * - ``skf_rd_front``
     - AXI read slave with 16 IDs, surface decode, split into SB pieces, hazard check, pass-through part split and
       AR
     - hazard snapshot, pass-through part queue, free beats of the return queue
   * - ``skf_hdr_cache``
     - header cache, MSHRs, header checks with fault 8, body fetch in runs or from a pool block, decoder job
       issue
     - tags, header RAM, MSHRs
   * - ``skf_dec``
     - gather of body runs, body unpack, inverse prediction, inverse transforms, format pack, 32 output bytes a
       cycle
     - job FIFO, 128-beat body FIFO
   * - ``skf_rd_buf``
     - 8 slots, slot tags and stale bits, per-ID reorder and return, SLVERR return, pass-through R in acceptance
       order
     - 8 slot RAMs, per-ID queues, 128-beat pass-through return queue
   * - ``skf_mst_arb``
     - AR and AW/W arbitration, credits, ID map, R and B routing, QoS and write floor, ring refill reads
     - credit counters, write-floor window
   * - ``skf_pool``
     - page pool of compacted surfaces: per-class prefetch of ring entries by refill reads, allocation with class
       fallback, bad entry discard, free ring writes with in-order tail advance and one retry, leak count
     - 10 prefetch queues of 16 entries, head, tail, issue and refill pointers per class, 8 frees in flight
   * - ``skf_tex_buf``
     - texture return buffer: 32 window slots with tags, masks, stale and error bits, hits by mask, per-ID reorder
       and return, texture pass-through R
     - slot RAM of 256 beats, 32-entry piece table with per-ID queues, 64-beat pass-through return queue
   * - ``skf_tex_wr_sink``
     - texture port writes: AW accepted, W drained, B SLVERR, ILLEGAL
     - one burst in flight

``skf_rd_front``, ``skf_hdr_cache`` and ``skf_dec`` also serve the texture port as second instances (see "Texture
read path").

The larger units are split into sub-modules, each in its own file.

.. list-table::
   :header-rows: 1

   * - sub-module
     - part of
     - job
   * - ``skf_surf_dec``
     - ``skf_wr_front``, ``skf_rd_front``
     - surface decode of a request address against the active descriptors (2 stages)
   * - ``skf_ab_ctrl``
     - ``skf_wr_front``
     - assembly buffers: allocation, byte-valid masks, closing, merge writes, body read-out and release, buffer
       RAMs
   * - ``skf_ab_enc``
     - ``skf_ab_ctrl``
     - encode queue and the encode pass read of the buffers
   * - ``skf_wr_front_pt``
     - ``skf_wr_front``
     - pass-through writes: part split, W buffer, one B per slave burst
   * - ``skf_enc_pack_width``
     - ``skf_enc_pack``
     - width selection and the raw and solid escapes, which hand each tile group with its residual fields to the
       bit and byte packing
   * - ``skf_sig_decide``
     - ``skf_sig_cache``
     - reservation offsets and tile burst beats, packed offsets, fault 8 of the old header, and the compare,
       tally, decision and header completion stages of the commit decision with the block allocation
   * - ``skf_wr_engine_bus``
     - ``skf_wr_engine``
     - commit AW register, W beats in AW order from the buffers and the entries, buffer release
   * - ``skf_wr_engine_pool``
     - ``skf_wr_engine``
     - pool frees and the pool log of retired compacted commits, and the responses of ring entry writes
   * - ``skf_wr_engine_issue``
     - ``skf_wr_engine``
     - entry queue in allocation order, write-after-read wait, header arbitration and the choice of the next AW
   * - ``skf_hdr_cache_tags``
     - ``skf_hdr_cache``
     - tags, header lines and MSHRs, which hand hits and filled misses to the header checks, and the update port
       used at retirement
   * - ``skf_hdr_cache_issue``
     - ``skf_hdr_cache``
     - job queue, one body AR per run under the body FIFO credit and the fetch lead, and the decoder job push. On
       the texture path a stage in front of the queue sums the run lengths into the fetched beats, and pushed jobs
       wait in a lead queue with one entry per read credit
   * - ``skf_dec_body``
     - ``skf_dec``
     - body FIFO and the eight-beat window that the record aligner reads, with fetched beats merged into it by
       byte mask
   * - ``skf_dec_gather``
     - ``skf_dec``
     - run plan of each job: the bytes that every fetched beat supplies to the gathered body, and which fetched
       beat completes a gathered one
   * - ``skf_dec_unpack``
     - ``skf_dec``
     - field extraction: width codes, bases and residuals per channel lane
   * - ``skf_dec_predict``
     - ``skf_dec``
     - inverse prediction
   * - ``skf_dec_pack``
     - ``skf_dec``
     - inverse colour transform, format pack and beat output
   * - ``skf_rd_buf_slot``
     - ``skf_rd_buf``
     - key compare, written beats and slot RAMs of the display slots
   * - ``skf_rd_slot_ctrl``
     - ``skf_rd_buf_slot``, ``skf_tex_buf``
     - slot state, hits, LRU choice among free slots, stale marking, attach counts, header lookups and the
       write-after-read flag, shared by the display and texture buffers
   * - ``skf_rd_return``
     - ``skf_rd_buf``, ``skf_tex_buf``
     - piece table, per-ID lists, burst selection, beat issue from the slots and the output skid, shared by the
       display and texture buffers
   * - ``skf_rd_buf_pt``
     - ``skf_rd_return``
     - pass-through return queue and the order of the pass-through bursts
   * - ``skf_pool_free``
     - ``skf_pool``
     - free requests, ring entry writes at the issue pointer with their retry, the FIFO of frees in flight, the
       in-order tail, held tails and leaks

``skf_fifo``, ``skf_rr_arb``, ``skf_ram_1r1w`` and ``skf_crc32`` are shared building blocks. Every RAM sits behind
``skf_ram_1r1w``. The block has no clock gates and no synchronizers.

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
   stays open. An INCR burst never returns to an SB it has left. A WRAP burst (512 bytes at most) touches two SBs
   at most, but in 256-byte SBs (R8 or the Y plane of YUV420_8) it can return to the SB it started in, so the
   buffers of both SBs of its window stay open until its last beat. A buffer whose prefetch has not started yet
   (see same-SB ordering below) is not closed.
#. A closed partial buffer merges. The old body is fetched on the body stream with the old header from the
   prefetch, and ``skf_dec`` writes the decoded SB into the holes through the inverted byte mask. A solid old SB
   fills the holes with its colour. A faulty old header fills them with zeros and raises MERGE_HDR_ERR. An old
   header read that failed twice also leaves zeros, with MST_RD_ERR from the read and no MERGE_HDR_ERR. The merge
   shares the header check, the body stream and the read-path credits with client reads, and the header check
   serves hits, fills and merges in turn, so display reads can't starve a merge.
#. The encode pass reads the full buffer at one beat a cycle into ``skf_sig`` and ``skf_enc_xform``.
   ``skf_enc_pack`` writes the packed body back into the same buffer from beat 0. This is safe in place because
   packed tile t ends at or before byte ``(t+1)*T``, and a raw tile has been read in full before its record is
   written.
#. ``skf_sig_cache`` eliminates a full SB that was not merged when all of these hold:

   * the sixteen new CRCs equal the prefetched signatures;
   * the digest of the prefetched signatures equals the digest in the old header;
   * the old header is not faulty and has sig_valid set;
   * its format and plane bit equal the SB format, its epoch equals the active epoch, and its body_page equals the
     active body page (for a UV SB, ``uv_body_page``);
   * the surface has elimination enabled.

   An eliminated SB frees its buffer with no memory write. A merged SB is always written.
#. Otherwise ``skf_sig_cache`` completes the header (digest, live half, SB format, epoch, body page, check code)
   from the mode and lengths that ``skf_enc_pack`` produced, and the SB takes a commit entry in ``skf_wr_engine``.
   The request carries a poison flag when the old header read failed twice.
#. ``skf_wr_engine`` issues the data writes of its entries (poisoned header, body, signatures) in allocation
   order, and a header AW, which retires an entry, goes ahead of them. The first data write of an entry waits until
   no reader of X is registered. The engine presents the keys in allocation order and lets the first write go after
   the reader flag for X has stayed low for three cycles, because the flag lags the read path by up to two cycles.
   A reader registers only at the end of its hazard wait, so a read that waits for this write is never waited for.
#. A poisoned entry writes the poisoned header first and holds the data queue until its B returns, so later
   entries wait behind it for that round trip, which only happens after a double read error. An OKAY lets the
   body go. An error retires the entry at once and drops the cached header of X, and the buffer, whose body is
   never read, is freed after the retirement.
#. The body leaves the buffer as one burst with its exact AWLEN, and the buffer is freed after its last beat. The
   signature write follows. The header is issued only after both B responses have returned OKAY, and the entry
   retires when the header B returns. At retirement the cached header of X is updated in place if present, the
   counters are updated and the hazard on X drops.

Body placement. The new body goes into the half that the old header does not name whenever the old header's check
code and mode are good. A corrupt header (bad check code or reserved mode) or an old header read that failed twice
selects half 0. A compressed header of another format is faulty for reads and merges but its half field is still
used, because its body is the live image of the SB and a reset before the new header would otherwise expose an
overwritten body. With the header as the last write, a reset or a write error at any point leaves every SB wholly
old or wholly new. After a failed header read half 0 can be the live half, which is why the poisoned header
replaces the old header before the body is written. From then until the new header lands the SB reads as a header
fault (SLVERR with RD_HDR_ERR) instead of as the old header over a partly rewritten body. No cached copy of the old
header survives this: reads of X wait for the commit entry in their hazard check, and retirement updates or drops
the cached header.

Same-SB ordering. A younger buffer for X may fill while an older write of X is in flight. It starts its prefetch,
merges and decides only after the older write has retired or been eliminated. Otherwise it could read signatures
that the older write is about to replace and eliminate wrongly.

Write errors. A SLVERR or DECERR on a body or signature write skips the header write of that SB, drops its cache
entry and raises MST_WR_ERR. The signature write is issued even after a body error. The posted data is lost, memory
keeps the old image (or the poisoned header, which reads as an error), and the new signatures that may have landed
no longer match the old header's digest, so the next identical write of X is not eliminated. An error on the
header write retires the entry, drops the cached header and raises MST_WR_ERR. An error on the poisoned header
write also raises MST_WR_ERR and ends the commit as described above. None of these cases updates the counters.

Counters. An eliminated SB adds S to the surface's body bytes saved and 1 to its eliminated count. A written SB
adds ``S - 32 * body_beats``, where a partial commit counts the beats of all its tile bursts (see "Partial
elimination").

Read path
---------

#. ``skf_rd_front`` accepts AR and splits the burst into SB pieces (INCR and WRAP). A FIXED read to a surface, or a
   WRAP read whose length is not 2, 4, 8 or 16, gets SLVERR and raises ILLEGAL. AxSIZE above 5 is taken as 5.
   A WRAP burst that fits in one SB is one piece with a wrap mask. A larger one (a 512-byte window over 256-byte
   SBs) walks both SBs of its window as plain runs, so when it starts inside an SB it makes two pieces of that SB,
   the first and the last, and each has its own hazard check.
   Pieces are processed in arrival order. Per slave ID, surface and pass-through reads are never in flight
   together, and a read of the other class waits until that ID drains. The same holds for writes.
#. Hazard check. When X is in an assembly buffer or a commit entry, the piece waits until every such write present
   at the check has retired, and a FILL buffer of X is asked to close. Writes of X that arrive later do not extend
   the wait. From the end of its wait the piece is a registered reader of X, until the decoder job of its slot has
   finished (at once when it attaches to a finished slot). A waiting piece is not a reader, so it never blocks the
   write it waits for.
#. ``skf_rd_buf`` looks X up in the slot tags. A hit on a slot that is neither stale nor in error (its decoder
   has written a beat with the error flag) attaches the piece. A miss allocates the least recently used free slot
   and sends a lookup to ``skf_hdr_cache``. A slot is free only when no piece is attached and its decoder job has
   finished. A slot allocated while any write of X is in flight starts stale, and a write allocation for X marks
   every slot holding X stale. A stale slot serves only the pieces already attached. Slots are allocated in piece
   order, so the oldest waiting piece always holds a slot.
#. ``skf_hdr_cache`` merges secondary misses in its MSHRs and serves hits under misses. The header checks take
   three stages. A good compressed header issues one body AR per run of its body, in tile order and at most one a
   cycle, and pushes a decoder job with its first AR. A two-region header is one run. Solid, faulty and
   zero-length jobs are pushed without an AR. All body reads use one master ID, so bodies return in issue order
   and never interleave. A run's AR is issued only when the 128-beat body FIFO has room for that run's beats, and
   a job's first AR only when the decoder is due to be free by the time its body arrives (see the busy time
   below).
#. ``skf_dec`` takes jobs in order and writes decoded beats to the job's destination (a slot, or an assembly buffer
   for a merge). Its output never stalls, so the body stream always drains. Length prefix sums are computed when
   the job is accepted, before its body arrives, and so is the job's run plan, which tells for every fetched beat
   the bytes it supplies. Fetched beats of one index from neighbouring runs are merged as they are loaded into the
   record window, so the gather adds no cycle.
#. ``skf_rd_buf`` returns pieces in order per ID. A beat can return as soon as the decoder has written it. A burst
   is returned without interleaving and starts only when all its pieces hold slots or it is the oldest unreturned
   burst. A faulty header, or a master error on the header read, gives a job that writes zeros with the error
   flag, and a master error on a body beat makes the decoder write zeros with the error flag for the rest of the
   job. A beat read from a slot in error leaves with SLVERR and zero data. The responses, interrupts and ERR_LOG
   entries are those of "Interface specification", section "Errors".

Busy time. The display header cache takes a body to arrive FETCH_LEAD plus its fetched beats after the job's first
AR, and keeps a busy time B, the cycles until the decoder is due to be free. The work W of a job is the beats of
its SB that the decoder writes, and the queued work is the sum of W over the pushed jobs less the beats already
written. A job with a body is pushed with its first AR, which may leave only in a cycle that starts with B at most
FETCH_LEAD plus the job's fetched beats. In every cycle B is updated in this order:

#. B runs down by one, also in a cycle that pushes a job.
#. A pushed job sets B to its W past the later of that value and its start. The start is FETCH_LEAD plus the
   fetched beats for a job with a body, and 14 cycles, the delay from a push to the first decoded beat of an idle
   decoder, for a solid, faulty or zero-length job.
#. B is raised to the queued work when it is below it, counted after that cycle's push and decoded beat.

Queued work alone would count the jobs still waiting for their bodies as decoding. The texture path keeps the
queued-work test of "Masked run planning".

FRAME and INVALIDATE
--------------------

A write of FRAME or INVALIDATE sets HOLD. Both slave ports then drop AWREADY and ARREADY, while bursts already
accepted continue and their W beats are still taken. Both commands pulse ``close_all``, which closes every FILL
buffer. The close stays armed until the bursts accepted before the command have drained and no FILL buffer is left,
so a buffer that those bursts open later is closed as well. When no assembly buffer, commit entry, read piece,
decoder job, busy slot or master transaction remains on either read path, the changed shadow descriptors are copied
to the active set and each changed surface's epoch increments. The header cache entries, slots and texture slots of
the affected surfaces (FRAME: the changed surfaces, INVALIDATE: INVAL_MASK) are dropped in both read paths, HOLD
falls and FRAME_DONE is set. The drain also waits for ``skf_pool`` to go idle, and a FRAME applies the pool registers
written since the last one in the cycle in which the descriptors are copied. One that applies POOL_BASE or POOL_PAGES
changes the descriptor of every compacted surface, because their cached headers were checked against the old pool.
Every request therefore sees one active descriptor from acceptance to completion, and units read descriptor fields
from the active set by surface number.

Software writes INVALIDATE after it changes a surface's header, body or signature memory by another path, for
example after zero-filling a header buffer to clear the surface.

IDLE covers the three AXI ports, both read paths, the assembly buffers and the commit entries. Posted data of a
partial SB can sit in a FILL buffer indefinitely, so software writes FRAME and then waits for IDLE before it resets
the block.

Video surfaces
--------------

A YUV420_8 or YUV420_10 surface is one descriptor with two planes, a luma plane Y followed by an interleaved chroma
plane UV, and each plane is compressed in SBs of its own. The Y plane covers the client pages from the base up to
the plane offset of SURF_PLANE, and the UV plane the pages from there to the end of the surface. Both boundaries
are on 4 KB pages, so no burst crosses from one plane to the other, and a burst has one SB format.

.. list-table::
   :header-rows: 1

   * - surface format
     - plane
     - SB size S
     - coding format
     - lanes per beat
   * - YUV420_8
     - Y
     - 256
     - R8
     - 32 samples, two tiles
   * - YUV420_8
     - UV
     - 512
     - RG8
     - 16 pixels of two channels, one tile
   * - YUV420_10
     - Y
     - 512
     - Y10
     - 16 samples, one tile
   * - YUV420_10
     - UV
     - 1024
     - UV10
     - 8 pixels of two channels, half a tile

SB format. From the surface decode on, every struct carries the SB format (``skf_sb_fmt_t``, the 3-bit surface
format and the plane bit) where the single-plane design carried the format. One package function, ``sb_code``, maps
it to the coding format, and S, T, the beat count and the solid pixel bytes all follow from the coding format. The
encoder and decoder work on coding formats only (R8, RG8, RGB565, RGBA8, RGB10A2, RGBA16F, Y10 and UV10), and the
header builder, the header check and the elimination compare work on SB formats. A Y-plane SB of a YUV420_8 surface
is therefore coded exactly as R8 but writes format 6 and plane 0 into its header, so a header left by an R8 image
never passes for it.

Descriptor. When FRAME applies a descriptor, ``skf_regs`` also derives three fields of the active copy from the
base, size, body base and plane offset:

* ``split_page``, the first UV page (the end page for a single-plane surface, which never resolves to plane 1);
* ``uv_base_page``, the base less the plane offset, so a UV address gives its header index j directly as
  ``(addr - uv_base) >> log2(S)``, which equals ``N0 + k``;
* ``uv_body_page``, the body base less twice the plane offset, so the body slot of UV SB j is at
  ``uv_body + 2*S*j``, which is the body base plus twice the client offset of the SB.

The surface decode thus compares the address with ``split_page`` beside its range compares and subtracts one of two
bases, with no extra add on the address path, and body addresses keep the form ``page + 2*S*j`` of the single-plane
design. The same header index j keys the hazard check, the assembly buffers, elimination, merge, commit, the header
cache, decoder jobs and the read buffers, which need no new state.

Coding of 10-bit planes. Y10 and UV10 code the ten significant bits of each 16-bit word. The encoder's unpack
stage flags a tile in which any word has a nonzero bit in 5:0, and the packer stores such a tile raw whatever its
coded length, so every byte still round-trips. ``skf_dec_pack`` restores a coded sample as ``v << 6``, with bits
5:0 zero.

Descriptor changes. A change of SURF_PLANE on a video surface is a descriptor change, as in "FRAME and
INVALIDATE", because the same (surface, j) names another SB afterwards. The FRAME drain covers read pieces,
decoder jobs and slots as well as buffers and commit entries, so a burst accepted before FRAME that sends its W
beats after it still closes under the old descriptor, and no read that captured the old descriptor meets a write
that captured the new one.

Rates. Each SB costs a header and a signature round trip on the write path and a header round trip on the read
path whatever its size, and an assembly buffer or decompressed SB buffer holds one SB. The small-SB planes
therefore run at the rate of the single-plane formats with the same S, and the figures per plane are in the README.

Partial elimination
-------------------

When only some of an SB's sixteen tile signatures differ from the stored ones, a surface with
``SURF_CFG.tile_elim`` set rewrites only the records and signature words of the changed tiles and then the header.
The commit still never writes a byte that the header in memory makes live, so the rules of the write path hold
unchanged: header last, every SB wholly old or wholly new after a reset or a write error, and no reader following
a new header into an old body.

Three-region slots. With tile_elim set the body slot is three regions of S bytes. The header names a base region b
and a delta mask, and tile t is live in b (mask bit 0) or in ``(b+1) mod 3`` (mask bit 1). The third region holds
no live byte, and a full commit writes its packed body there and makes it the base with a zero mask. Each tile keeps
a reservation R_t, its length field, from the last full commit, and its record always starts at
``O_t = sum(R_u, u < t)`` in whichever region holds it. A partial commit writes a changed tile into the one of the
two regions that does not hold it, at O_t, and flips its mask bit. No other tile has a byte in
``[O_t, O_t + R_t)`` of either region, so the write cannot touch a live byte. "Compressed surface format", section
"Three-region body slot", gives the bytes.

Decision. ``skf_sig_cache`` prepares the sums as their inputs arrive and decides in four registered stages, so no
compare chain is longer than the elimination compare of release 1.0:

* When the old header arrives, its reservations are summed into the sixteen offsets O_t and the beats of every tile
  burst, ``ceil((O_t + R_t) / 32) - floor(O_t / 32)``.
* When the encoder result arrives, the new lengths L_t are summed into their packed offsets P_t, and the fit bits
  ``L_t <= R_t`` are formed.
* The compare stage registers the changed mask (tiles whose CRC differs from the stored word), the fit bits and
  the trust conditions, the tally stage the run count of the new delta mask and the beat sum over the changed
  tiles, the decision stage the kind of commit and its region, and the last stage the header with its check code.
  The commit request leaves two cycles later than in the two-region design.

A partial commit needs the trust conditions of elimination (with the layout bit), a compressed old header, a new
SB that is not solid, at least one changed tile, every changed tile fitting, at most ``max_runs`` (4) runs of equal
bits in the new delta mask, and fewer body beats than the full commit's ``ceil(sum(L) / 32)``. The run limit bounds
the body reads of a partially rewritten SB, one AR per run. The beat rule keeps a partial commit from costing more
than a full one, which happens with small tiles, where sixteen one-beat tile bursts replace one beat (PE4), and it
keeps the SAVED increment positive. Merged SBs take the same decision, so a small client write rewrites only the
tiles it touched.

Tile bursts. The encoder packs the body at the offsets P_t of the new lengths before the decision exists, so
``skf_wr_engine`` moves each record on its way out. A partial entry sends one burst per changed tile, lowest tile
first. The base and delta region addresses are formed when the entry is allocated, and since a region starts on a
multiple of S and O_t is below S, a burst address is the region address ORed with the tile's beat, with no adder on
the AW path. In ``skf_wr_engine_bus`` a beat takes two cycles from the buffer read to the W skid FIFO: the read is
issued with the beat's strobe and keep masks, and the next stage rotates the current and the previous buffer beat by
``(O_t - P_t) mod 32`` bytes, zeroes the bytes from L_t to R_t and sets WSTRB to exactly ``[O_t, O_t + R_t)``. When
the record starts later in its buffer beat than in its reservation, the burst reads one buffer beat ahead of its
first W beat, which costs at most one cycle between bursts and none inside one. The signature write becomes a burst
of one or two beats with strobes on the changed words only. The entry counts its open body bursts, and the header AW
waits until the last tile AW has gone out, the count is zero and the signature write has returned OKAY.

Body runs. ``skf_hdr_cache`` plans the body fetch of a three-region header as runs of consecutive tiles in one region
and issues one AR per run in tile order, taking body FIFO credit for that run's beats only. The FIFO therefore needs
room for the longest run, at most ``S/32`` beats because every reservation lies inside one region, and not for the
sum of the runs, which reaches 79 beats for sixteen runs of RGBA16F (PE1). A two-region header is one run. Adjacent
runs can fetch the same beat index, up to sixteen of them in R8, so a gather stage between the body FIFO and the
record window merges the beats of one index by the byte ranges of their runs. The decoder behind it sees the body as
if it were packed in one region at the offsets O_t, reads each coded record from O_t and ignores its padding, and
copies T bytes for a tile whose raw bit is set.

Counters. SAVED adds ``S - 32 * beats`` for every committed SB, with the beats of all tile bursts of a partial
commit, and TILE_ELIM counts the tiles that partial commits left unwritten.

Body compaction
---------------

A surface with ``SURF_CFG.compact`` set keeps no body buffer. The body of each SB lives in a block of one pool of
4 KB pages that every compacted surface shares, in the smallest of ten classes (2 to 64 beats) that holds it, so the
surface's footprint is its headers, its signatures and its live blocks. Bandwidth, elimination, merges and the
commit order stay as they are. "Compressed surface format", section "Compacted layout", gives the blocks and free
rings, and "Interface specification", section "Page pool", the behaviour at the ports.

Effective tile_elim. ``skf_regs`` computes ``tile_elim && !compact`` at FRAME and stores it in the active
descriptor's tile_elim field, so the header builder, the header checks and elimination use one bit and a surface
with compact, tile_elim and elim_en all set still eliminates (CP5). Every compacted commit is therefore full.

Pool unit. ``skf_pool`` keeps, for each class, a prefetch queue of ``pool_queue`` (16) entries and four pointers:

* head, the next entry to hand out, which advances when an entry leaves the front of the queue, handed out or
  discarded;
* refill, the next entry to fetch, between head and tail;
* tail, the end of the free entries, which advances only over frees whose B returned OKAY;
* issue, the entry that the next free writes, at or ahead of tail.

Head and refill live in ``skf_pool``, and tail and issue in ``skf_pool_free``. An entry is kept in the queue slot
given by the low bits of its ring pointer, so the queue holds the entries from head to refill in ring order,
allocation reads the slot of head, and the eight entries of a refill beat land in place in one half of the queue.
This needs ``pool_queue`` to be a power of two of at least two beats of entries, which an assertion checks. Each slot
holds the 28-bit offset with a valid and a bad flag. The ring size decode (class on, pointer mask) is registered,
because the size changes only at a FRAME load, when the pool is idle, and the decode would otherwise sit on the
allocation and refill paths.

Refills. A refill reads one ring beat with ID 0x28 and takes the entries from the refill pointer up to the tail or
the end of that beat, whichever comes first. Each class registers how many entries its next refill would take and
whether it reaches the beat end, and that value is used only when neither pointer jumped in the cycle before. A
class wants a refill when it is on, has none in flight, has entries to take and has room for them in its queue. A
refill that reaches the end of its beat is prefetched as soon as there is room. One that stops short of it, because
the tail lies inside the beat, is prefetched only when the queue is down to 4 entries or an allocation waits on the
class, so a tail that moves one free at a time does not cause one read per free.

The refill pick takes a retry first, then the refill that a waiting allocation needs, then the prefetches, which
take turns over the classes. While HOLD is set only the first two are issued. At most one refill per class is in
flight. The class pick is registered with its ring base and beat, and the address is added in the AR register a
cycle later, because the pick over ten classes and the 35-bit add do not fit one cycle together. Refills share one
ID, so a 10-deep FIFO of classes routes their data back in issue order.

Each entry of a refill beat is checked by ``block_fault`` against the active POOL_PAGES as it lands, and the result
is stored in its bad flag. A bad entry is discarded as soon as it is at the front of its queue, whether or not an
allocation waits, with one POOL_ERR event, and head advances over it as over a handed one (CP2). A refill that
gets an error raises MST_RD_ERR and is issued once more. When the retry fails as well, the refill pointer returns to
the start of the read, the class is marked failed for the allocation that waits, which moves on to a larger class,
and the class is not prefetched again until a refill of it passes. An allocation can still ask for it.

A FRAME load drops the queues of the reprogrammed classes, or of every class when POOL_BASE or POOL_PAGES applies,
and sets the pointers that were written. A refill still in flight for a dropped queue is marked stale and its data
is ignored, and a retry not yet issued is forgotten. The load also takes back a decision that was not yet handed
out, and the allocation decides again. Dropping prefetched copies is always safe, because head and tail describe
memory. The load reaches the pool in the cycle after the drain releases HOLD, so the top holds the pool through that
cycle as well. Otherwise a refill held back by HOLD would go out in the load cycle at the old refill pointer and
fill the queue that the load drops.

Allocation. The request is registered, the decision is taken from registers in the next cycle and is registered
too, and ``alloc_ready_o`` rises from it with the response. The ready therefore comes two cycles after the valid at
the earliest. The decision takes the lowest class at or above min_class that is on, not empty by a registered
compare of head and tail, and not failed during this allocation. It serves that class when its front entry is good,
fails when no class is left, and otherwise waits, deciding again every cycle while that class's refill is
requested. The pick is a 10-bit priority encoder and a slot read, with no adder.

Frees. ``skf_pool_free`` registers a free request and decides it in the next cycle, so its class muxes start from a
register. A free request is FREE_OLD, FREE_RETURN or FREE_LEAK. A leak adds one to the leak count and writes
nothing. The other two are checked against their class: a class above 9, off, full (issue less head equal to 2^n)
or held drops the free and counts a leak, with POOL_ERR for all but the held class, whose error was raised before.
Otherwise the free takes the issue pointer, advances it in the same cycle (CP1) and enters a FIFO of ``pool_frees``
(8) frees in flight. Each FIFO entry stores its class, its pointer and the whole ring entry write
(``skf_free_write_t``, the entry address and the offset), so a retry needs no address add. The write goes to the
write engine from a register, and a queue of FIFO indices pairs each B of ID 0x18 with its entry, because these B
responses return in order.

The oldest entry retires when its B is OKAY and advances the tail of its class by one. An error marks the entry
for one retry, which goes out ahead of new frees to the same address, and the entries behind it wait, so the tail
never passes an entry that memory may not hold (CP3). A second error raises MST_WR_ERR and POOL_ERR. The entry then
retires as a leak and sets the class's held flag. From then on every entry of that class retires as a leak and
every new free of the class is dropped as a leak. A FRAME that reprograms the class releases the hold and brings
the issue pointer back to the tail, or sets both to a written RING_TAIL, because the entries past a held tail
belong to frees that were already counted. The leak increments of a cycle are summed into ``event_o.leak``.

The pool is idle when no free is queued or in flight, no refill is picked, issued or waiting for its retry, no
prefetch is wanted and no bad entry waits at the front of a queue. Head therefore does not move after STATUS.IDLE.
Prefetches are not wanted while HOLD is set, so a drain still ends.

Decision. ``skf_sig_decide`` forms min_class, ``beats_class(ceil(sum(L) / 32))``, in the tally stage, and fault 8 of
the old header beside its offset plan. The class, the block range against POOL_PAGES, the body page and the region
are checked in the cycle of the old header beat, and the class size is compared with the length sum of the plan two
cycles later, so no second adder tree is needed. The result is kept per buffer and used by the trust check of
elimination and by the classification of the old header: good compacted compressed under the active pool (free_old),
faulty by any rule, corrupt or unread (leak_old), or solid (nothing).

A compressed commit of a compacted surface that is not eliminated presents its allocation from the tally stage,
which holds the request until the pool takes it, also while the decision stage is stalled by the commit handshake.
The response is registered in the tally stage and the commit moves on a cycle after the ready, so ``alloc_ready_i``
reaches neither the stall chain nor the issue logic. This costs one cycle per compacted full commit beside the
pool's two. The block goes into bytes 22 to 25 of the header in the completion stage, and the body address,
``POOL_BASE + 32*offset``, is formed in the same stage. A failed allocation makes the request ``alloc_fail``.
Eliminated and solid commits do not allocate, and no commit on a compacted surface carries the poison flag.

Write engine. An ``alloc_fail`` entry writes nothing, frees its assembly buffer, raises POOL_EMPTY and logs the SB
with cause 0. A compacted entry is accepted only when the engine's free queue of ``num_commit`` (8) requests has
room for its free, so the queue can't overflow however long the pool holds it. At retirement the engine sends one
free request: FREE_OLD with the old block after the header's OKAY when free_old is set, FREE_LEAK with a log of
cause 1 when leak_old is set, FREE_RETURN with the new block after a body or signature error, and FREE_LEAK after a
header write error on a commit that holds a block. The request is decoded in the header update cycle from
registered retirement fields and staged for one more cycle, so the header cache holds the new header before the
pool can see the old block. The pool sees the request two cycles after the header B. The pool log is a single
register, because a failed allocation is logged in the cycle after its acceptance unless a leak is logged then,
and commit requests wait while it is pending.

Ring entry writes share the commit AW register. Header AWs go first, then ring entry writes, then body, tile and
signature AWs. A ring entry write is a one-beat burst with ID 0x18, the offset word in its 4-byte lane and only that
lane's strobe, and its length is cleared after the AW register to keep it off the tile burst length path. It takes
a write credit like a commit write, its W beat is counted by the write floor, and the engine passes the responses of
ID 0x18 to the pool in order.

Read path. ``skf_hdr_cache`` receives the active pool registers and adds the compacted bit to fault 3 and fault 8 to
its three check stages. The first checks the class, the 4 KB crossing within the page, the body page against the
POOL_BASE page and the region. The second adds the class beats to the offset for the block end and takes the
block offset above the pool base page as the body address. The third compares the class size with the length sum
and the block end with ``128 * POOL_PAGES``. An assertion compares the split checks with the package functions. A
good compacted compressed header issues one body AR of ``ceil(sum(L) / 32)`` beats at ``POOL_BASE + 32*offset``, as
a two-region header issues its one run. The package function ``run_spans``, which gives the packed byte range of
each run, is shared by the header cache's third stage and ``skf_dec_gather``. The decoder, the merges, the hazards
and the slots are unchanged.

Master arbiter. ``skf_mst_arb`` gains the refill requester on AR. A refill always wins AR arbitration, ahead of the
write floor's preference, because an allocation may wait on it and it is one beat in eight commits. It carries the
write-side ARQOS. Refills have ``rd_pool_refill`` (1) read credit reserved and may also take shared credits. Refill
R beats (ID 0x28) go to ``skf_pool`` and are never back-pressured, because a refill is issued only with room for
the entries it takes. B responses of ID 0x18 come back on the commit B path with the other class 1 IDs.

Budgets. A compacted full commit spends three cycles more in the tally stage than a commit on another surface when
its class's queue holds a good entry: the pool's request and decision registers and the registered response. An SB
takes at least eight cycles to fill, so these cycles do not lower the rate. A class prefetches when eight entries
have left, and the eight still queued last 64 cycles at one commit every eight cycles, against a 60-cycle read
latency. A compacted commit adds one W beat for its free and, per eight allocations, one R beat of refill. For a
half-size RGBA8 SB that is one beat in about 19 W beats (about 5%). For incompressible RGBA8 it is 36 W beats per 32
slave beats, which lowers the W channel cap from 91% to 89%. SAVED keeps its definition.

.. list-table:: Write and scan rates of compacted surfaces
   :header-rows: 1

   * - case
     - run
     - result
   * - ``pool_rgba8_testsrc2``
     - write_throughput, ``+target_dram_pct=60``
     - 99.98% of slave W accepted, DRAM writes 24.04% of the raw bytes
   * - ``pool_rgba8_smptebars``
     - write_throughput, ``+target_dram_pct=60``
     - 99.98%, DRAM writes 17.55%
   * - ``pool_rgba8_testsrc2``
     - scan_throughput
     - 97.15%, first data 11 cycles
   * - ``pool_rgba8_smptebars``
     - scan_throughput
     - 96.92%, first data 11 cycles
   * - ``pool_frame_r8``
     - write_throughput, ``+targets_advisory``
     - 36.89% (37.43% for ``frame_r8`` with compact clear)

The footprint of the compacted RGBA8 frames (headers, signatures, live blocks and the waste of the classes) is
26.22% of the raw surface for testsrc2 and 18.8% for smptebars.

Texture read path
-----------------

A second AXI4 slave port, ``tex_req_i`` and ``tex_rsp_o``, serves the GPU's texture units, which read rendered
surfaces back as textures. Its reads run through a read path of their own, from the port through a second header
cache and decoder to a texture return buffer, so texture reads and display reads never wait for each other inside
the block. The two paths share the master port, the write front's hazard check and the header updates of the write
path. The display figures of "Rates per format" hold with the texture port idle.

Texture reads are small and scattered (one 64-byte line is one RGBA8 tile), so this path fetches and decodes only
the tiles that a read touches. The unit of work is a 256-byte window of an SB (8 beats), not the SB.

Units. The read units are instantiated a second time with ``tex_cfg(Cfg)`` and the parameter ``Texture`` set:

.. list-table::
   :header-rows: 1

   * - instance
     - unit
     - texture behaviour
   * - ``u_tex_front``
     - ``skf_rd_front``
     - splits at every window inside an SB, sets the tile mask, pass-through reads on ID 0x31
   * - ``u_tex_hdr_cache``
     - ``skf_hdr_cache``
     - 32 headers in 8 sets of 4 ways, 8 MSHRs on IDs 0x08 to 0x0F, body reads on ID 0x11, masked run planning,
       no write-side lookups, ``hdr_err_o.texture`` set
   * - ``u_tex_dec``
     - ``skf_dec``
     - 64-beat body FIFO paced by TEX_FETCH_LEAD, masked decode
   * - ``u_tex_buf``
     - ``skf_tex_buf``
     - 32 slots of one window, hits by mask, texture pass-through return
   * - ``u_tex_wr_sink``
     - ``skf_tex_wr_sink``
     - texture AW, W and B: writes drained with SLVERR and ILLEGAL

The per-ID return and reorder logic of ``skf_rd_buf`` moves into one sub-module that both return buffers
instantiate (``skf_rd_return``), and so do the slot state, the LRU choice and the header lookups
(``skf_rd_slot_ctrl``). ``skf_rd_buf_pt`` serves the texture pass-through reads from a 64-beat return queue. The
write path, merges and the pool use the display path's header cache and decoder only.

Pieces and tile masks
~~~~~~~~~~~~~~~~~~~~~

The texture front cuts a burst into pieces at SB boundaries, as the display front does, and also at every window
boundary inside an SB, so a piece lies inside one window. A WRAP burst that fits in one window is one piece with
its wrap. A larger one walks its windows as plain runs and, when it starts inside a window, makes two pieces of
that window. Each piece carries the tag (surface, header index j, window) and a 16-bit tile mask: the tiles that
its beats touch, widened to whole beats. A piece always covers consecutive beats of its window, or every beat of an
aligned wrap, so its mask is one range of consecutive tiles.

.. list-table:: Tiles of window w, and the tiles of one beat
   :header-rows: 1

   * - coding format
     - T
     - windows per SB
     - tiles of window w
     - tiles of beat b of the window
   * - R8, YUV420_8 Y
     - 16
     - 1
     - 0 to 15
     - 2b and 2b+1
   * - RG8, RGB565, YUV420_8 UV, Y10
     - 32
     - 2
     - 8w to 8w+7
     - 8w+b
   * - RGBA8, RGB10A2, UV10
     - 64
     - 4
     - 4w to 4w+3
     - 4w + floor(b/2)
   * - RGBA16F
     - 128
     - 8
     - 2w and 2w+1
     - 2w + floor(b/4)

The display front, the display buffer and merges set every mask bit, so the display path decodes whole SBs as
before.

Masked run planning
~~~~~~~~~~~~~~~~~~~

``skf_hdr_cache`` plans the body reads of a job over its masked tiles only, with the run planner of the
three-region layout. Let ``O_t`` be the offset of tile t in the body, the sum of the length fields of the tiles
before it, and let the masked tiles run from f to l.

* Two-region layout: one run over the beats ``floor(O_f / 32)`` to ``ceil(O_(l+1) / 32) - 1`` of the live half.
* Compacted layout: the same run in the SB's pool block.
* Three-region layout: one run per group of consecutive masked tiles whose delta bits are equal, over the beats
  ``floor(O_first / 32)`` to ``ceil(O_end / 32) - 1`` of the region that holds them, issued in tile order.
* Solid, faulty and zero-length jobs have no run.

A run reads at most 9 beats, because the masked records of one window hold at most 256 bytes. Each run takes body
FIFO credit for its own beats and is issued once the 64-beat FIFO has room for it, and a job's first run only when
the decode work queued ahead of it is within TEX_FETCH_LEAD cycles. A window's run may share its first or last beat
with the run of the neighbouring window, so a sequential scan fetches at most three beats per RGBA8 SB more than a
display scan.

Masked decode. The decoder forms the length prefix sums over all sixteen tiles as before, so the record of a
masked tile is found at its own offset, and the gather stage takes runs that start inside a body. It decodes and
writes the masked tiles only, at the tile rate (two R8 tiles a cycle, one RG8 tile a cycle, one RGBA8 tile in two
cycles, one RGBA16F tile in four), and starts the next job's first tile in the cycle after the previous job's last.
A stream of one-tile RGBA8 jobs therefore decodes one tile every two cycles. The beats of the masked tiles are
written in increasing beat order, to slot address ``8*slot + beat``, with ``last`` on the job's final written beat.
A solid SB writes its colour into the masked tiles, and a raw tile is copied. A body error zeroes the job from the
first masked tile that reads the failed beat, with the error flag on every beat written after it.

Texture return buffer
~~~~~~~~~~~~~~~~~~~~~

``skf_tex_buf`` holds 32 slots of 8 beats in one 256 x 256-bit 1R1W RAM behind ``skf_ram_1r1w``. The decoder
writes one beat a cycle and the return reads one. A texture piece lies inside one window and keeps its piece table
entry until its last beat is returned, so the table holds ``tex_piece_queue`` (32) pieces, at least one per slot.
With fewer entries, reads stalled on R would leave slots unused. Each slot keeps:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - use
   * - valid
     - 1
     - the slot holds a window
   * - tag
     - 4 + 20 + 3
     - surface, header index j, window
   * - mask
     - 16
     - the tiles its job decodes
   * - written
     - 8
     - beats the decoder has written
   * - stale
     - 1
     - serves only the pieces already attached
   * - error
     - 1
     - the decoder has written a beat with the error flag, for a faulty header or a master error
   * - done
     - 1
     - its decoder job has finished
   * - attached
     - 6
     - pieces attached and not yet returned
   * - age
     - 5
     - least recently used order

A piece hits a slot when the tag matches, the slot is neither stale nor in error and its mask covers the piece's
mask. It then attaches, and its beats return as soon as the decoder has written them. When two slots hit, the
lower-numbered one is taken. Otherwise the piece allocates the least recently used free slot with its own mask and
sends one lookup, so a slot never takes a second job, and two slots can hold one window with different masks.
These rules of ``skf_rd_buf`` hold unchanged:

* slots are allocated in piece order, and the oldest waiting piece always holds a slot;
* a slot allocated while a write of X is in flight starts stale, and a write allocation for X marks every texture
  slot of X stale, whatever its window;
* a slot is free when no piece is attached and its job has finished;
* a burst starts returning when all its pieces hold slots or it is the oldest unreturned burst.

A piece detaches from its slot when its last beat is read from the RAM into the output stage of the return, which
holds three beats (the output register and two skid entries). With RREADY low, the slot of a piece of up to three
beats can therefore be free again while those beats wait for R.

A slot in error keeps returning SLVERR with zero data to the pieces attached to it, for the beats that the error
reaches, and takes no new hits. A later read of the window allocates a new slot and a new lookup. Texture slots
are long-lived, and a master error that memory no longer gives would otherwise be returned until the slot is
evicted.

Coherence between the paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Texture pieces take the same hazard check and reader registration as display pieces:

* the write front answers one hazard query a cycle from each read front, and a hit on a FILL buffer asks it to
  close (``close_req_i`` has one entry per front, 0 display and 1 texture);
* a piece waits for the writes of X present at its check and is then a registered reader of X until its slot's job
  has finished;
* the first write of a commit (poisoned header, body, first tile burst, or the signatures of a solid SB) waits
  while a registered reader of X exists on either front. ``war_busy`` of the write engine is the OR of the two
  fronts' and the two buffers' flags.

Every change that the write path makes to a header cache entry goes to both caches over ``hdr_update_i``:

* the update in place when the header B returns OKAY;
* the drop when a commit ends without its header after a body, tile or signature write error;
* the drop when the poisoned header's B is SLVERR or DECERR, which retires its entry at once;
* the drop when the header B is SLVERR or DECERR.

A commit that wrote the poisoned header therefore ends with X either updated or dropped in both caches. Without the
drops, a commit whose old header read failed twice could leave X in the texture cache
only, with a good header naming half 0, while its body in half 0 has been rewritten (TX3). A header fill of
either cache can't land after a newer header, because the fill serves a registered reader and the commit that
writes the newer header waits for that reader before its first write. FRAME and INVALIDATE drop the entries, slots
and jobs of the affected surfaces in both paths. A block freed to the pool after a header update is therefore never
read through a stale texture header.

Master port and credits
~~~~~~~~~~~~~~~~~~~~~~~

``skf_mst_arb`` takes three more AR sources (texture header, body and pass-through) and routes R beats of IDs 0x08
to 0x0F, 0x11 and 0x31 to them. The texture path has 16 read credits of its own, shared by its three sources, so
the master keeps 48 reads outstanding and the split of the first 32 is unchanged. An assertion checks that every
master R beat routes to a source with a read outstanding on that ID.

The grant order is the one of "Interface specification", section "QoS and the write floor": refill, write-side reads
under the floor, display header and body reads, the other display-side reads, then texture reads, which take turns
among themselves in that last group. Each texture source has an age counter, which counts the cycles in which its AR
is presented with a credit free and not granted, and clears when the AR is granted or none is presented. A
registered flag per source adds the source to the display header and body group once its count reaches TEX_AR_AGE.
Within that group a turn flag, set by a display grant and cleared by a texture grant, picks display or texture, so
the two take turns. The shared round-robin pointer sits on a display source after every display grant, so on its
own it would hand every texture turn to the lowest aged source and starve the others. A small round-robin arbiter
over the three texture sources therefore picks the aged AR of each texture turn, and moves on at each such grant.
A texture turn leaves the shared pointer alone, because a pointer moved above the texture sources would give the
display turn after every texture grant to the header fetch and starve body reads at small ages.
Without the age, a texture piece registered on X could wait for good behind display reads on an
interconnect that takes one AR in four cycles, and the writes of X with it, until every assembly buffer is held and
slave W stops (TX2).

The write-after-read wait is bounded as follows. While a texture AR waits with a credit free, a texture grant comes
within TEX_AR_AGE cycles plus one display grant, about 24 cycles at the reset value with one AR accepted in four
cycles. The aged sources take turns, so each of the three sources is served within three texture grants at any
TEX_AR_AGE and AR rate. A registered piece waits for at most the jobs ahead of it in the
texture header cache, that is up to 32 slots of up to two runs each, and for its own header fetch and runs. About
70 texture ARs at 24 cycles each plus a memory round trip give about 1,800 cycles. We take 4,000 cycles from a
buffer's close to its header B as the bound that ``top_tex_age_floor`` checks.

Texture writes
~~~~~~~~~~~~~~

``skf_tex_wr_sink`` takes one texture write burst at a time. It accepts the AW, takes the W beats with WREADY high,
returns SLVERR on B after the last beat and pulses ILLEGAL at the AW handshake. AWREADY is low from that handshake
until the B handshake, during reset and while HOLD is set.

Budgets
~~~~~~~

A random 64-byte RGBA8 texture read costs its header (a cache hit when its SB was read recently, else one 32-byte
fetch), the beats of one coded tile and two decoder cycles. A coded tile of L bytes at offset O spans
``ceil(((O mod 32) + L) / 32)`` beats, so a tile of about 32 bytes takes 2 beats and an unaligned raw tile 3.

.. list-table::
   :header-rows: 1

   * - case
     - limit
     - reads a cycle
     - client bytes a cycle
     - master R beats a read
   * - header hits
     - 16 credits held about 62 cycles each
     - about 0.25
     - 16
     - about 2
   * - header misses
     - each read holds a credit twice, and the 8 MSHRs give the same bound
     - about 0.13
     - 8
     - about 3

The slots are not the limit: a slot lives about 90 cycles with a header hit and 150 with a miss, so 32 slots allow
0.35 and 0.21 reads a cycle. Nor is the decoder, at two cycles a read.

A job is pushed to the decoder together with its first body AR, so every body read in flight stands for a job
that the decoder has taken or that waits for it. The decoder queues four jobs, which is plenty for whole SBs but
covers only about eight cycles of one-tile jobs. The texture path therefore holds pushed jobs in a lead queue of
``tex_rd_credits`` (16) entries in ``skf_hdr_cache_issue``. Without it, about seven body reads were in flight and
random reads with header hits ran at 0.110 a cycle. With it, the figures below reach the budget:

.. list-table::
   :header-rows: 1

   * - case
     - reads a cycle
     - texture reads outstanding (of 16)
     - what stops the slave AR
   * - header hits
     - 0.262
     - 15.7
     - the 16 texture credits
   * - header misses
     - 0.124
     - 15.4
     - the 8 MSHRs (7.8 busy on average) and the credits

In both cases the piece table of the texture return buffer is full whenever the slave AR waits (in 73% of cycles
with hits and 87% with misses), because the pieces queue there for the credits and MSHRs ahead of them. A slot then
lives about 120 cycles with a header hit and 250 with a miss, most of it waiting. A simulation with 32 texture
credits gave 0.367 reads a cycle with hits, with 22 reads outstanding and the piece table still full, and 0.125
with misses, so the piece table is the next limit with hits and the MSHRs stay the limit with misses.

A sequential 1 KB-burst scan of a compressed RGBA8 surface runs as four window jobs per SB with the display path's
decode rate, and it is paced by the 64-beat body FIFO and TEX_FETCH_LEAD. The requirements give the texture port no
target. ``tex_random_hits``, ``tex_random_misses``, ``tex_scan`` and ``tex_display_scan`` measure reads a cycle,
master bytes per read, the latency from the last body beat to the first R beat, the scan's fraction of 32 B a cycle,
and a display scan beside texture traffic, and the display targets still hold with the texture port idle.

Pass-through
------------

Addresses outside every enabled surface go to the master unchanged, under the rules of "Interface specification",
section "Pass-through". Both directions cut a burst into parts of at most 16 beats.

``skf_wr_front_pt`` holds all W beats of a part in its 16-beat buffer before the part's AW is issued, so master W
never waits for slave data and a commit can always use the W channel. It returns one B per slave burst once the B
of every part is back. Master R and B are never held by the slave side (pass-through B wait in a queue of their
own in ``skf_mst_arb``), so surface and pass-through traffic can't block each other.

``skf_rd_front`` issues read parts in the order their bursts were accepted, all on master ID 0x30 whatever their
slave ID, so memory returns the beats of all pass-through reads in issue order. They are written into the return
queue of ``skf_rd_buf_pt``, 128 beats in a RAM. ``skf_rd_front`` counts the free beats of that queue and issues a
part's AR only when the queue has room for all its beats. The order of the data in the queue is thus the
acceptance order of the bursts. ``skf_rd_buf_pt`` keeps that order as a list of slave IDs, and ``skf_rd_buf``
returns pass-through bursts in it, while surface bursts of other IDs may go between them. A burst leaves the list
when it is selected, so the next pass-through burst, of the same ID or another, is selected while the previous one
is still returning, and neither a burst boundary nor an ID switch leaves a gap on R.

We chose one master ID over per-ID return queues because it keeps one queue and one credit counter, and an ID
switch then costs nothing. The price is that the interconnect cannot reorder pass-through reads of different slave
IDs, so a slow target holds back the pass-through reads of every ID issued after it.

Master port
-----------

The master ID is ``{class[1:0], index[3:0]}``.

.. list-table::
   :header-rows: 1

   * - class
     - traffic
     - index
   * - 0
     - header fetch, display path (the write path's reserved MSHR included)
     - MSHR number, 0 to 7
   * - 0
     - header fetch, texture path
     - 8 + MSHR number
   * - 1
     - body stream reads (display and merge)
     - 0
   * - 1
     - texture body stream reads
     - 1
   * - 1
     - commit writes (poisoned header, body, signatures, header)
     - commit entry
   * - 1
     - ring entry writes of frees
     - 8
   * - 2
     - write-side prefetch and the old header retry
     - ``{0, kind, buffer[1:0]}``, kind 0 signatures, 1 header
   * - 2
     - ring refill reads
     - 8
   * - 3
     - pass-through reads of the slave port
     - 0
   * - 3
     - pass-through reads of the texture port
     - 1
   * - 3
     - pass-through writes
     - slave ID

Write IDs are a separate AXI space, so pass-through writes keep the slave ID while every pass-through read of one
port shares one ID. Read credits are 32 for the display and write paths, and the texture path has 16 more (see
"Texture read path"). Header and body reads (for client reads and merges) have 16 reserved, the write-side prefetch 8
(two reads per assembly buffer), pass-through 4 and ring refills 1, and the other 3 are shared. A ring refill wins
AR arbitration over every other source and carries the write-side ARQOS. Ring entry writes leave on the commit AW
path, carry the commit AWQOS and count toward the write floor. Write credits are 16
and are shared by commit writes and pass-through parts. The block's own reads and writes carry AxCACHE 0011, AxPROT
0 and AxLOCK 0. ARQOS of header and body reads and of write-side reads and AWQOS of commit writes come from QOS, and
pass-through keeps the client's AxQOS. The write floor counts commit write beats in windows of ``WFLOOR.window``
cycles. While the count is under the floor, write-side reads win AR arbitration, and commit AWs win over
pass-through AWs and carry the urgent AWQOS. Otherwise header and body reads win AR arbitration and the two write
sources alternate. "Interface specification", section "QoS and the write floor", gives the exact rule.

Reset
-----

``rst_ni`` clears every control flop asynchronously. The RAMs are not reset, and every use of their data is
qualified by control state that is, so the data in the assembly buffers, slots and queues is simply lost, posted
writes included. ``rst_ni`` may fall at any time but must rise synchronously with ``clk_i``, as it does when it
comes from a reset synchronizer on that clock, because the block has no synchronizer of its own. The rising edge is
timed like any other input (see "Pipelines and budgets"), and recovery and removal are checked on the buffered reset
tree once the clock tree is built.

What the ports do around a reset, and which image each SB is left with, is given in "Interface specification",
section "Idle and reset". The commit order above is what makes every SB come out wholly old, wholly new or, after a
failed old header read, reading as a header fault. After a reset the epochs restart, which is why elimination also
compares the body page.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - instances
     - shape
     - macros per instance
     - macros
   * - assembly buffer
     - 4
     - 64 x 256, 1R1W, byte write mask
     - 4
     - 16
   * - slot (decompressed SB buffer)
     - 8
     - 64 x 256, 1R1W
     - 4
     - 32
   * - header cache data
     - 1
     - 64 x 256, 1R1W
     - 4
     - 4
   * - decoder body FIFO
     - 1
     - 128 x 256, 1R1W
     - 8
     - 8
   * - pass-through return queue
     - 1
     - 128 x 256, 1R1W
     - 8
     - 8
   * - texture header cache data
     - 1
     - 32 x 256, 1R1W
     - 4
     - 4
   * - texture return buffer
     - 1
     - 256 x 256, 1R1W
     - 16
     - 16
   * - texture body FIFO
     - 1
     - 64 x 256, 1R1W
     - 4
     - 4
   * - texture pass-through return queue
     - 1
     - 64 x 256, 1R1W
     - 4
     - 4
   * - total
     - 19
     -
     -
     - 96

Every array is built from the ASAP7 register file ``fakeregfile_64x64`` (64 words of 64 bits), so a depth and a width
must each be a multiple of 64. The texture header cache data is the exception. Its 8,192 bits are over the flow's
limit for flops, so it takes four macros and uses half of the words of each. ``skf_ram_1r1w`` has a behavioural model
for simulation and maps to the macros in synthesis, with one bank of macros per 64 words (four for 256 bits) and the
read data of the addressed bank selected a cycle later. The byte write mask of an assembly buffer is expanded to the
bit mask of the macros. Byte-valid masks, tags, MSHRs, the signature and header slots, the commit entries, the
decoder's eight-beat window, the 16-beat pass-through W buffer, and the pool's prefetch queues (160 entries of 28
bits) and free trackers are flops.

Pipelines and budgets
---------------------

The constraints (``syn/skf_top.sdc``) leave 900 ps, 30% of the 3.0 ns period, to the logic outside the block on
every input and output, ``rst_ni`` included. Port delays are counted from the clock of the SoC registers behind the
ports. Those registers hang on the same clock tree as ours, so they see the same tree latency as the block's
registers. Two virtual clocks carry that latency as source latency, 423 ps for every -max delay and 246 ps for
every -min delay, the early ends of the release 1.1 layout's tree at WC and at BC (see the README, section "Known
issues"). Setup is signed off at WC and hold at BC, and a single figure would ease setup or hold by the 177 ps
between the two. Before the clock tree is built, ``clk_i`` is ideal with the WC figure as its network latency,
which gives setup the relation that the tree will give. Hold is repaired on the built tree only.

At 3.0 ns a stage holds about two dependent 32-bit adds at the slow corner. These paths are pipelined:

* encoder front: beat and coding format register, format flag and beat place decode, colour transform into the
  tile accumulator, prediction and zigzag (4 stages). The coding format is registered with the beat ahead of its
  decode, at the cost of one cycle of encoder latency, because the beat path from the assembly buffers leaves no
  time for both in one cycle;
* width selection: OR over fifteen residuals, leading one, width code and tile bit count (2 stages);
* packing: residual placement at offsets ``i*w`` (2 stages), byte alignment into body beats (1 stage), and a tile
  offset prefix of one add per tile;
* decoder: length prefix sums over sixteen 8-bit lengths (2 stages, before the body arrives), field extraction
  (4 stages: record align, width codes and field offsets, field shift, residual select), inverse prediction
  along the anti-diagonals of the tile (3 stages of two adds);
* surface decode: for each of the 16 surfaces, page compares against the base, the end and the plane split,
  then a priority pick, the plane base subtracted and the SB index (2 stages);
* CRC-32 of 32 bytes (1 stage) and the header check code (1 stage);
* pool: allocation request and decision (2 stages), refill class pick and address add (2 stages), free request
  decision (1 stage), with the ring size decode registered and the entry address of a retry kept with its free.

Read latency. From the handshake of the last body beat of an SB on the master to the first R beat of that SB on
the slave takes at most 14 cycles when the decoder is free as the body lands, in a linear scan as well as for a
lone read. A body that lands while the decoder is still busy waits for it, and "Rates per format" gives the worst
SB of each scan.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - body FIFO
     - 1
   * - field extraction
     - 4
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
     - 1

Read throughput. A slot lives about 180 cycles (header miss, body fetch, return of 32 beats), so 6 of 8 slots keep
the decoder and the R channel busy. A body AR holds FIFO room for all its beats from issue until they are
consumed, about 60 + B cycles for a body of B beats. The 128-beat FIFO therefore covers the latency for 32-beat
RGBA8 bodies (128 beats per 93 cycles) and nearly for 64-beat raw RGBA16F bodies (128 per about 125 cycles).

Pass-through read throughput. A beat holds room in the return queue from its part's AR until it leaves for the
slave, about 70 cycles against a 60-cycle memory, so 128 beats keep R busy with room to spare for a slower memory.
The master read credit of a 16-beat part is held for about 85 cycles, so a full rate needs 6 parts in flight, the 4
reserved for pass-through and 2 of the shared ones. Because an ID switch costs nothing, four IDs that alternate at
every burst reach the rate of one ID.

Write throughput. An RGBA8 SB takes 32 cycles to fill and 32 to encode, so 4 buffers cover fill, encode, the
elimination decision and body read-out, for 1 KB and 4 KB bursts alike, because a full buffer closes in mid-burst.
The prefetch is issued at allocation, at least 64 cycles before the decision, against a 60-cycle memory latency.
A commit entry lives about 150 cycles, which needs 5 of the 8 entries and about 6 write credits. Incompressible
RGBA8 is limited by the master W channel instead (see the README, section "Measured results").

Rates per format
----------------

The encoder and the decoder move 32 bytes a cycle in every format, but a client sees that rate only where an SB
is large enough to cover the round trips that each SB makes. Every assembly buffer and every slot holds one SB,
so N buffers that each stay busy for T cycles per SB of S beats allow at most N * S / T beats a cycle. S is 8 in
R8, 16 in RG8, RGB565 and the P010 Y plane, 32 in RGBA8, RGB10A2 and the P010 UV plane and 64 in RGBA16F.

.. list-table::
   :header-rows: 1

   * - format
     - case
     - write, cycles accepting
     - scan, 32 B a cycle
     - first data, cycles
     - limit
   * - R8
     - ``frame_r8``
     - 37.43%
     - 42.21%
     - 14
     - assembly buffers, slots
   * - RG8
     - ``frame_rg8``
     - 73.20%
     - 79.13%
     - 13
     - assembly buffers, slots
   * - RGB565
     - ``frame_rgb565``
     - 72.96%
     - 79.01%
     - 13
     - assembly buffers, slots
   * - RGBA8
     - ``frame_rgba8_testsrc2``
     - 99.98%
     - 97.15%
     - 11
     - body fetch pacing
   * - RGB10A2
     - ``frame_rgb10a2``
     - 99.98%
     - 97.11%
     - 11
     - body fetch pacing
   * - RGBA16F
     - ``frame_rgba16f``
     - 99.99%
     - 98.34%
     - -1
     - body fetch pacing
   * - P010, Y plane
     - ``frame_p010_testsrc2``
     - 73.86%
     - 79.18%
     - 14
     - assembly buffers, slots
   * - P010, UV plane
     - ``frame_p010_testsrc2``
     - 99.90%
     - 96.92%
     - 9
     - body fetch pacing

The figures come from ``make sim-verilator TEST=write_throughput CASE=case SIM_ARGS=+targets_advisory`` and the
same command with ``TEST=scan_throughput``, against the DRAM model with 60-cycle latency. The P010 case reports
each plane apart. First data is the worst SB of the scan, counted from its last body beat on the master to its
first R beat on the slave.

Writes. Once fill and encode take less time than the prefetch, an assembly buffer stays busy for about 79 cycles
per SB whatever the format. The signatures and the old header are requested a few cycles after allocation and
return about 65 cycles later, and the decision, the commit request and the body write take the rest. Four buffers
then allow 4 * 8 / 79 = 40% in R8 and 81% in RG8 and RGB565. From RGBA8 up, fill and encode alone take 64 cycles
or more, which covers the prefetch, and the buffers are not the limit.

Scans. A slot stays busy from the last R beat of one SB to the last R beat of the next. In RG8 that is about 167
cycles: about 76 from the release to the body AR (lookup, header miss and header checks), 66 to the last body
beat, 9 to the first R beat and 16 R beats. Eight slots then allow 8 * 16 / 167 = 77%, close to the 79% measured.
R8 needs about 157 cycles for 8 beats. From RGBA8 up the slots cover the round trips and the body fetch pacing
sets the rate.

Body ARs are paced by the busy time of "Read path". The reset value of FETCH_LEAD, 64 cycles, is a few cycles
above the round trip of a body AR (the 60-cycle memory latency and about two cycles of queue and arbitration), so
a body lands a few cycles before the decoder finishes the SB ahead of it, and long bodies are requested earlier
than short ones. A noise SB takes 33 master R beats (one header, 32 body) for 32 client beats, so its scan is held
to 32/33 = 97.0% by the R channel. An RGBA8 scan must reach 90% of 32 B a cycle, with first data within 14 cycles,
whatever the content, and the scan cases of testsrc2, smptebars, noise, short first bodies and solid first SBs all
run against these targets.

.. list-table:: RGBA8 scan against FETCH_LEAD
   :header-rows: 1

   * - FETCH_LEAD
     - ``frame_rgba8_testsrc2``
     - ``scan_short_first``
   * - 32
     - 77.01%, 11 cycles
     - 67.37%, 10 cycles
   * - 48
     - 86.87%, 11 cycles
     - 79.88%, 10 cycles
   * - 64 (reset)
     - 97.15%, 11 cycles
     - 96.63%, 10 cycles
   * - 96 to 255
     - 98.49%, 11 cycles
     - 97.29%, 10 cycles

The figures come from the scan cases with a write of FETCH_LEAD ahead of their scan. Below the round trip the
header cache expects bodies before memory returns them, so the decoder idles and the rate falls. From 96 up the
lead holds back no AR, and each body AR leaves as soon as its header has been checked.

First data. The first R beat of an SB needs only tile 0 (tiles 0 and 1 in R8). From RGBA8 up, tile 0 sits in the
first beats of a body, so decoding starts before the last body beat arrives. It is negative for the long RGBA16F
bodies and the 32-beat noise bodies (-16 cycles). The worst SBs of every testsrc2 scan have a short body behind a
run of solid SBs (SB 250 of the R8, RG8, RGB565 and RGBA8 scans). Their AR leaves when the busy time reaches
FETCH_LEAD plus the body's beats, the body lands when the decoder finishes the SB ahead or after it has gone idle,
and the first R beat follows the last body beat by the decode pipeline alone: 11 cycles to the first decoded beat
and 3 to the R channel in R8 and the P010 Y plane (14), 10 and 3 in RG8 and RGB565 (13), and 8 and 3 in RGBA8 and
RGB10A2 (11). In the P010 UV plane the worst SB's 7-beat body arrives 4 cycles before the header cache expects it,
3 cycles before the decoder finishes the solid SB ahead, and its first R beat comes 9 cycles after its last body
beat.

At the start of a scan the busy time spaces the body ARs by one SB of decode, so the first bodies do not arrive
together. In ``scan_short_first``, whose first SBs have bodies of 5 to 11 beats, the worst SB waits 10 cycles.

Protocol models
---------------

Four Murphi models check the protocols of the write commit, the reads and the page pool. Two of them (``skf_commit``
and ``skf_wrpipe``) take a surface with tile_elim set, so three body regions, the delta mask and partial commits, and
run a second time with the read on the texture path (see "Texture read path" below). Two more (``skf_commit_pool``
and ``skf_wrpipe_pool``) take a compacted surface and the pool. In each pair one is a message model, where memory
serves every request in any order, and one models the pipeline a clock cycle at a time, with memory completing
requests between cycles in any order. ``make model`` builds them with rumur, compiles the verifier with ``-O2
-mcx16`` and runs each with two threads under a five-minute limit, outside CI. Each checks safety invariants and
deadlock, in the sense that from every state a state with nothing in flight can be reached. No model finds an error.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - run time
   * - ``skf_commit``
     - 1,648,302
     - 155 s
   * - ``skf_wrpipe``
     - 658,037
     - 248 s
   * - ``skf_commit_pool``
     - 306,953
     - 46 s
   * - ``skf_wrpipe_pool``
     - 336,070
     - 60 s
   * - ``skf_commit_tex``
     - 2,052,223
     - 163 s
   * - ``skf_wrpipe_tex``
     - 511,029
     - 213 s

These figures come from ``make -j2 model``. The two ``skf_wrpipe`` rows are from a later run than the others, at a
load average of 22 to 28 on eight cores against 14 to 16. The liveness pass after the search slows most under load,
and the run time of one model varies by a factor of two between runs. ``skf_wrpipe`` has the states of the model
before the texture runs and, run side by side with it, the same run time (175 s and 176 s at a load of 21). It took
between 139 s and 255 s in the runs at loads of 10 to 28, and one run of an earlier form of the texture change, at a
load of 20, did not finish within 300 s. Building each model takes about 30 s more. Fields that no later step reads
are undefined in every state, or the state space grows past the limit.

Three-region surfaces
~~~~~~~~~~~~~~~~~~~~~

Both models shrink the SB to two tiles, which is enough for every delta mask, two body runs and the rotation of
the base region:

.. list-table::
   :header-rows: 1

   * - item
     - in the models
   * - SB
     - two tiles, solid when both are flat
   * - tile
     - flat or coded (a record of one unit), or noise (stored raw, two units)
   * - body region
     - four units, with T and a beat two units each
   * - body unit
     - the tile and content of the record that wrote it, or unknown bytes
   * - signatures and digest
     - the content of each tile

Padding and the tail of a full body's last beat are written as unknown bytes. A unit that no header in memory or
in the block can reach is forgotten after every step, so two states differ only in bytes that a read could return.

The commit follows the specification:

* elimination first, then a partial commit, then a full or solid one;
* a partial commit writes each changed tile at its reservation in the one of base and delta region that does not
  hold it, with WSTRB on the reservation, then the signature words of the changed tiles, and the header once every
  B has returned OKAY;
* a full commit writes the free region (b+2) mod 3, or region 0 after a corrupt or unread old header, and in the
  last case the poisoned header goes first and must return OKAY;
* a solid commit writes its signatures and a header whose region field is the region a full commit would have
  written.

The beat rule and the run limit can only turn a partial commit into a full one. ``skf_commit`` therefore lets
every commit that may go partial go full instead (``EITHER_COMMIT``), while ``skf_wrpipe`` always takes the
partial commit. Two tiles never make more than two runs.

Both models follow the write-after-read rule of the RTL:

* a read of X is registered from the end of its hazard wait until the last run of its body fetch has ended;
* the first write of a commit (poisoned header, first tile burst, body, or the signatures of a solid SB) waits
  while any reader of X is registered;
* a slot allocated while a write of X is in flight starts stale.

Both models check that:

* no write touches a byte that the header in memory makes live, that is the reservation of a tile in the region
  that holds it (a corrupt or solid header makes no byte live, and a header of another format or epoch keeps its
  bytes live);
* every tile that a read or a merge takes from the body belongs to the image its header was committed with, so no
  reader sees a mixed image;
* the header is written after the responses of its body or tile bursts, its signatures and the poisoned header;
* no read returns data older than the last B;
* memory holds a posted image, or the poisoned header while its commit is in flight, and the last image when idle;
* no elimination drops a needed write, and the header of every commit lands over bytes that decode to its image,
  so no partial commit drops a changed tile.

Each trust compare of elimination is seen on its own. A descriptor change in these runs alters exactly one of
the compared fields in at least one run:

* format alone: a reset after which software programs another format with the same body page;
* body page alone: a reset to another body page with the same format;
* layout alone: a start layout whose header is a good two-region header, left from before tile_elim was set and
  a reset, with the same format, epoch and body page;
* epoch alone: a FRAME that moves the header and signature buffers to ones that hold a header of an earlier
  epoch, with the same format and body page, over body bytes that later commits have reused.

A header of the last kind carries a flag of the models alone, so that a read of it, which returns whatever the
reused bytes decode to, is not reported as a mixed image.

``dv/protocol/skf_commit.m`` is the message model. It has one SB, two client writes (full or partial), two reads
one after the other, one slot, one header cache entry, one FRAME, which moves the surface to a second set of
buffers, and one reset. Memory serves requests in any order, and the reset can come at any point, so it falls
between any two memory writes and in the middle of a read. Up to two errors hit one old header read, so the retry
either succeeds or the commit ends in the poisoned header and a body in region 0. Region 0 is the base of all
four start layouts: one tile in the base and one in the delta region, the same swapped over a padded tile, both
tiles in the base, and a solid SB. The poisoned commit's body therefore lands on live tiles of the base, of the
delta region, or on none. The second set of buffers holds a compressed image with a delta mask, or the header of
an earlier epoch over reused bytes. The model also checks that the header cache and a slot that
is not stale match memory when idle.

The read path of ``skf_commit`` takes the body FIFO credits of PE1. Each run AR takes credit for that run's beats
and goes out once the FIFO has room for them, and the decoder returns a run's credit as the run arrives. The FIFO
holds two beats, the longest run of the model (a whole region), so a header with two runs of one and two beats
sends its second AR only after the first run has arrived, and no read ever stalls for good.

It leaves out write errors other than a signature write error after the poisoned header, slot pressure, several IDs,
pass-through, counters and corrupt headers other than the poisoned one. A run with a read error has no FRAME and only
one read, and a run with a reset has no FRAME. A header fault on a read fills no slot. A reader registers in the same
step that ends its wait, where the RTL takes up to two cycles. Steps that nothing else of X can overtake are taken
together: the signature and header prefetch, a read's body run, the use of its data and the AR of the next run, the
header write and its B, and the runs of a merge's body fetch.

``dv/protocol/skf_wrpipe.m`` models the write pipeline, one rule per clock cycle. It starts from a solid SB, from
one tile in the base and one in the delta region, or from the two-region header above, and has two writes, one
read, one FRAME, one reset, two old header read errors and one write error. FRAME changes the format or the body
page, or moves the header and signature buffers, and a reset reprograms the surface with the same descriptor or
with another format or body page. It also checks that the header cache matches memory when idle. It is cut as
follows:

* no run has a FRAME together with a master error or a reset, or a write error together with a reset;
* a reset comes only while no read is in flight, it never changes both the format and the body page, and it
  changes either only in runs that start from one tile in the base and one in the delta region;
* FRAME changes one of format, body page and header buffers, and a read and FRAME never start in the same cycle;
* a run that starts from the two-region header has neither FRAME nor reset;
* signature prefetches, merge body reads and client reads never fail, signature writes fail only in a texture
  run and after the poisoned header, and only header writes can be stored in spite of an error B;
* the client writes are the full writes (1,2), (0,2), (1,1) and (0,0) and the partial writes of tile 1 with 2
  and 1, in tile values as above;
* the tile bursts of a commit are issued in one cycle, and the signature and header prefetch complete together;
* the read path has no body FIFO credits, which ``skf_commit`` covers.

Texture read path
~~~~~~~~~~~~~~~~~

``skf_commit`` and ``skf_wrpipe`` have a constant ``TEXTURE``. With it clear they run as described above, and with it
set the read comes from the texture path instead. ``make model`` builds each source twice, the second time as
``skf_commit_tex`` and ``skf_wrpipe_tex`` with ``TEXTURE`` set. A message model with reads on both ports in one run
had passed 3.2 million states after two minutes with over 500,000 still queued, too many to finish with its liveness
pass within five, so each source runs twice. A texture run adds:

* a texture header cache that holds the header of X at the start, as an earlier texture read would leave it, while
  the display cache is empty, so that X is cached on the texture path only;
* texture reads of one tile (either tile in ``skf_commit``, tile 1 in ``skf_wrpipe``), whose body runs cover that
  tile alone, so a read of tile 1 in a three-region header with both tiles in one region fetches only the beats of
  tile 1;
* a texture read that takes its header from the texture cache when the cache holds X, and otherwise fetches it
  and fills the cache;
* a texture slot with its tile mask, hit by a later read (``skf_commit``) only when its mask covers the read's;
* the hazard wait and registration of display reads, and the write-after-read wait on the readers of both fronts;
* a signature write error in a commit that wrote the poisoned header, which ends the commit without its header and
  drops X from both caches, so the TX3 sequence is reachable: both old header reads fail, the poisoned header and
  the body go into region 0, the signature write fails and the header is skipped, while only the texture cache
  holds X.

In ``skf_commit`` the header fetch and the fill of the cache are two steps, with memory free to move between them,
as in ``skf_wrpipe``, and its display runs take the signature write error as well. Both settings of both models
also check that:

* no header fill of either cache lands after a newer header, that is the header fetched still equals the header in
  memory when it fills the cache;
* every cache that holds X when nothing is in flight holds the header in memory;
* a texture slot that is not stale when nothing is in flight holds the last B in the tiles of its mask;
* every texture read returns, in the tiles of its mask, an image posted since its acceptance, as a display read
  does.

No run finds an error on the intended protocol. A texture run leaves out:

* display reads, so no run has reads on both ports and the two caches never both hold X from reads (in
  ``skf_commit`` the display cache still takes every update and drop, and ``skf_wrpipe`` leaves it out);
* FRAME, which drops both caches and slots in the same step as in the display runs;
* texture reads of both tiles, which take the display path's run planning, and slot pressure, several windows and
  texture pass-through;
* signature write errors outside a poisoned commit, where the body went to a free region and no cached header can
  go stale, and body write errors in ``skf_commit``.

The models decide what the plan leaves open as follows:

* a texture read that hits the texture cache still takes the hazard wait and registers, as a display read does;
* a corrupt header fills neither the texture cache nor the texture slot;
* a write allocation for X marks the texture slot of X stale, whatever its mask.

Page pool
~~~~~~~~~

A compacted surface has no body regions, partial commits or merges, and the pool needs a second SB, so the pool has a
message model and a pipeline model of its own beside the two above. The pool models take one class of three blocks, a
ring of four entries and two SBs of a compacted surface, with three client writes, one read of SB 0 and one reset. A
write covers its SB. Writes of SB 0 are solid or compressed and writes of SB 1 are solid, which is enough for two
frees in flight: a compressed write of SB 0 frees its old block and a solid write of SB 1 frees block 1. SB 0 starts
in block 0 and SB 1 in block 1, and the ring holds block 2, followed in the second start layout by a block outside
the pool. The ring entries past the tail hold blocks of an earlier lap, so a free that lands in the wrong entry or a
tail that moves too far hands out a block that a header still names. With one class there is no fallback, and an
allocation from an empty ring fails, which a second compressed write of SB 0 reaches while the free of its old block
is in flight.

The commit, the write engine and the pool follow the specification:

* every commit that is not eliminated is full; a compressed SB takes a block at its decision, and a solid SB takes
  none;
* the first data write waits while a reader of X is registered, and the header goes once the body and signature
  Bs have returned;
* after an OKAY header B the old block is freed when the old header named one, and one leak is counted when both
  old header reads failed; a header write error frees neither block and counts one leak, and a body write error
  returns the new block (the specification counts the header error's leak only when the commit took a block or
  its old header named one or was faulty, and the models count it on every header error, which the check of the
  leak count below allows);
* a free takes the issue pointer and advances it at once, and is dropped and counted as a leak when the issue
  pointer is a ring ahead of head; two frees can be in flight;
* the tail advances in order over entries whose B returned OKAY; an error B writes the same entry again, and a
  second error holds the tail and counts that free and every later free of the class as leaks;
* a refill reads entries below the tail into a queue of two; head advances when the front entry is handed out or,
  for a block outside the pool, discarded;
* a reset cuts every commit, free and refill, and software rebuilds the ring from the headers before it writes
  again: every block that no header names is free.

They check that:

* no block is written while a header in memory or a registered reader names it;
* no block is named by two headers;
* no block is both free (between head and tail) and named by a header, and no block is free twice;
* no block is handed out while a header or a commit in flight holds it;
* a refill reads only entries below the tail, and a free never writes an entry between head and tail;
* every read returns a posted image and finds in its block the body its header names, and memory holds the last B
  when idle;
* when idle, every block is free, named by a header or counted as leaked.

The last check is an inequality. An old header that could not be read counts one leak even when it was solid and
named no block, so POOL_LEAK can exceed the blocks lost by one for each such commit.

The models decide what the plan leaves open as follows:

* the ring has four entries (n = 2), below the smallest ring software can program, because the laps matter and
  not the size;
* memory serves the free writes in any order, which covers the in-order B of their one ID, and the pool takes
  the free requests of the engine in any order;
* a write of X stops holding back later writes and reads of X at its header B, while its free may still be
  pending;
* the frees in flight after the failing one are counted as leaks when the tail is held, and their Bs are not
  awaited;
* in ``skf_wrpipe_pool`` the pool sees a B or a refill beat in the cycle after memory returned it, takes one B,
  one allocation and one free a cycle, and answers an allocation in the cycle it can serve it; a refill issued in
  a cycle reads up to the tail of that cycle, after the B of that cycle has moved it.

In ``skf_commit_pool`` the read of SB 0 is a texture read. A texture header cache holds the header of SB 0 at the
start and serves the read when it holds it, a miss fills it, the header B updates it in place, and a commit of SB 0
that ends without its header or with a header error drops it. The model also checks that no block is handed out
while the cached header names it, and that the cached header matches memory when nothing is in flight, so a block
freed after a commit is never read through a stale texture header.

Both pool models leave out FRAME (and so reprogramming and the release of a held tail), refill read errors, signature
write errors, a second class, elimination trust beyond the digest, partial client writes and merges, the display
header cache and the slots, and the POOL_LOG register. ``skf_wrpipe_pool`` has no header cache. A run has either a
reset or master errors, a second error hits only the retry of a failed header read or free write, and a reset comes
only while no read is in flight. The message model serves the body and signature writes of a commit in one step, and
both issue a refill only for an allocation that waits, so the queue never holds more than one refill.

Faults in copies
~~~~~~~~~~~~~~~~

``make model-faults`` applies each deliberate fault of the table below to a copy of its model, outside the source
tree, and runs the copy. It passes only when every copy reports the check given. The models themselves carry
none of these faults, and ``dv/protocol/fault_copies.rst`` lists the same rows. The results below come from one
run of every copy against the models above, taken in batches at a load average between 10 and 27. The rows of
``skf_wrpipe_pool``, whose model the texture port left unchanged, are from the run before it. A copy of
``skf_commit_tex`` or ``skf_wrpipe_tex`` is built from the source with ``TEXTURE`` set, as ``make model`` builds
it. A
discarded entry that leaves head in place shows up as a free block that a header names, because head then lags
the queue and takes a handed-out entry back between head and tail.

.. list-table::
   :header-rows: 1

   * - copy
     - deliberate fault
     - reported
     - result
   * - ``skf_wrpipe.no_format_compare``
     - format compare removed from the trust of elimination
     - elimination dropped a needed write
     - reported after 59,366 states (4 s)
   * - ``skf_wrpipe.no_layout_compare``
     - layout compare removed
     - elimination dropped a needed write
     - reported after 39,494 states (2 s)
   * - ``skf_wrpipe.no_epoch_compare``
     - epoch compare removed
     - elimination dropped a needed write
     - reported after 45,404 states (3 s)
   * - ``skf_wrpipe.no_page_compare``
     - body page compare removed
     - elimination dropped a needed write
     - reported after 54,303 states (4 s)
   * - ``skf_wrpipe.no_digest_compare``
     - digest compare removed
     - elimination dropped a needed write
     - reported after 186,363 states (21 s)
   * - ``skf_commit.no_epoch_compare``
     - epoch compare removed
     - elimination dropped a needed write
     - reported after 37,345 states (1 s)
   * - ``skf_commit.body_fifo_below_run``
     - body FIFO of one beat, below the longest run
     - nothing can drain (deadlock or liveness)
     - reported after 68,132 states (1 s)
   * - ``skf_commit.credit_for_all_runs``
     - the first run AR takes credit for every run of the body
     - nothing can drain (deadlock or liveness)
     - reported after 38,240 states (1 s)
   * - ``skf_commit.register_at_accept``
     - reader registered at acceptance (the earlier rule)
     - nothing can drain (deadlock or liveness)
     - reported after 61,820 states (1 s)
   * - ``skf_commit.surface_drain``
     - FRAME waits for the writes of the surface only
     - quiescent cache matches memory
     - reported after 60,834 states (2 s)
   * - ``skf_commit.whole_beat_strobe``
     - WSTRB on whole beats of a tile burst
     - write touches a byte that the header in memory makes live
     - reported after 30,564 states (1 s)
   * - ``skf_commit.unregister_per_run``
     - reader registration ends with its first body run
     - reader saw a tile of another image
     - reported after 563,702 states (18 s)
   * - ``skf_wrpipe.register_at_accept``
     - reader registered at acceptance
     - nothing can drain (deadlock or liveness)
     - reported after 597,724 states (218 s)
   * - ``skf_wrpipe.place_by_format``
     - body placed in region 0 under a header of another format
     - write touches a byte that the header in memory makes live
     - reported after 117,924 states (15 s)
   * - ``skf_commit_pool.free_at_tail``
     - a free takes the tail instead of the issue pointer
     - free write to an entry between head and tail
     - reported after 137,093 states (10 s)
   * - ``skf_commit_pool.tail_on_error``
     - tail advances over a free whose B is an error
     - no block is both free and named
     - reported after 9,905 states (0 s)
   * - ``skf_commit_pool.discard_keeps_head``
     - a discarded bad entry leaves head in place
     - no block is both free and named
     - reported after 286,216 states (18 s)
   * - ``skf_commit_pool.refill_to_issue``
     - refill reads up to the issue pointer instead of the tail
     - refill read an entry at or above the tail
     - reported after 44,081 states (2 s)
   * - ``skf_commit_pool.no_reader_wait``
     - first data write ignores a registered reader
     - block written while a header in memory or a registered reader names it
     - reported after 395,986 states (28 s)
   * - ``skf_commit_pool.free_on_header_error``
     - a header write error frees the old block
     - no block is both free and named
     - reported after 9,471 states (1 s)
   * - ``skf_wrpipe_pool.free_at_tail``
     - a free takes the tail instead of the issue pointer
     - free write to an entry between head and tail
     - reported after 159,920 states (28 s)
   * - ``skf_wrpipe_pool.tail_on_error``
     - tail advances over a free whose B is an error
     - no block is both free and named
     - reported after 25,017 states (3 s)
   * - ``skf_wrpipe_pool.discard_keeps_head``
     - a discarded bad entry leaves head in place
     - no block is both free and named
     - reported after 326,793 states (82 s)
   * - ``skf_wrpipe_pool.no_reader_wait``
     - first data write ignores a registered reader
     - block written while a header in memory or a registered reader names it
     - reported after 498,957 states (117 s)
   * - ``skf_commit_tex.drop_display_only``
     - a commit that ends without its header drops X from the display cache only
     - quiescent cache matches memory
     - reported after 181,658 states (5 s)
   * - ``skf_commit_tex.war_display_only``
     - the write-after-read wait ignores texture readers
     - reader saw a tile of another image
     - reported after 417,004 states (12 s)
   * - ``skf_commit_tex.texture_fetch_unregistered``
     - a texture reader is not waited for while its header fetch is in flight
     - header fill landed after a newer header
     - reported after 543,261 states (11 s)
   * - ``skf_commit_tex.texture_slot_not_stale``
     - a write allocation marks the display slot stale only
     - quiescent slot holds the last B
     - reported after 364,445 states (10 s)
   * - ``skf_wrpipe_tex.drop_display_only``
     - a commit that ends without its header drops X from the display cache only
     - quiescent cache matches memory
     - reported after 37,367 states (3 s)
   * - ``skf_wrpipe_tex.war_display_only``
     - the write-after-read wait ignores texture readers
     - header fill landed after a newer header
     - reported after 93,415 states (9 s)
   * - ``skf_wrpipe_tex.texture_fetch_unregistered``
     - a texture reader is not waited for while its header fetch is in flight
     - header fill landed after a newer header
     - reported after 88,912 states (7 s)
   * - ``skf_wrpipe_tex.texture_slot_not_stale``
     - a write allocation leaves the texture slot as it was
     - quiescent texture slot holds the last B
     - reported after 70,960 states (6 s)
   * - ``skf_commit_pool.texture_cache_not_updated``
     - the header B leaves the texture header cache as it was
     - quiescent texture cache matches memory
     - reported after 5,769 states (0 s)

The wider settings below were run by hand with the release 1.2 models and pass. They were not run again with the
changes above:

.. list-table::
   :header-rows: 1

   * - model
     - setting
     - states
   * - ``skf_commit``
     - ``TILE_ELIM`` = 0 (two halves, release 1.1)
     - 1,076,737
   * - ``skf_commit``
     - ``RAW_TILE_0`` = 1 (tile 0 may be raw)
     - 2,583,514
   * - ``skf_wrpipe``
     - ``TILE_ELIM`` = 0
     - 524,421
   * - ``skf_wrpipe``
     - ``EITHER_COMMIT`` = 1, ``START_LAYOUTS`` = 3
     - 919,279
   * - ``skf_wrpipe``
     - every client write, start layout and FRAME, ``EITHER_COMMIT`` = 1, no deadlock check
     - 3,843,569
