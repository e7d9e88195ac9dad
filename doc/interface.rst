Interface specification
=======================

Skimmia-FBC sits between its clients (the GPU's render back end and the display reader) and the system interconnect.
Clients see up to 16 surfaces uncompressed and block-linear on a 256-bit AXI4 slave port, and the GPU's texture
units read the same surfaces on a second, read-only slave port of the same kind. The block keeps each
surface compressed in memory as a header buffer, a body buffer and a signature buffer, which it reads and writes
through a 256-bit AXI4 master port. A compacted surface has no body buffer and keeps its bodies in blocks of a page
pool that all compacted surfaces share. Addresses outside every enabled surface pass through to the master
unchanged on both slave ports. An APB4 port holds the surface descriptors, commands, counters and interrupt
status.

Everything runs on one clock (``clk_i``) with one asynchronous active-low reset (``rst_ni``). The layout of the
three buffers, the tile coding and the list of header faults are given in "Compressed surface format" and are not
repeated here. We use the terms of that document: an SB is a superblock of 16 tiles, S is its size in bytes and T
the tile size.

Parameters
----------

``skf_top`` takes one configuration struct ``Cfg`` of type ``skf_pkg::skf_cfg_t`` and six struct type parameters.
Bus widths are package constants, not parameters.

.. list-table:: Fields of ``Cfg``
   :header-rows: 1

   * - field
     - default
     - use
   * - ``num_surf``
     - 16
     - surfaces decoded (at most 16, the descriptors and counters of the others are not mapped)
   * - ``num_ab``
     - 4
     - write assembly buffers (at most 4)
   * - ``num_slot``
     - 8
     - decompressed SB buffers on the read side (at most 8)
   * - ``hc_sets``, ``hc_ways``
     - 16, 4
     - header cache geometry (64 headers), powers of two whose product is a multiple of 64
   * - ``num_mshr``
     - 8
     - outstanding header fetches of the display path (at most 8)
   * - ``num_commit``
     - 8
     - commit entries (at most 8)
   * - ``rd_credits``
     - 32
     - master reads outstanding
   * - ``wr_credits``
     - 16
     - master writes outstanding
   * - ``rd_pool_read``, ``rd_pool_write``, ``rd_pool_pt``
     - 16, 8, 4
     - read credits reserved for the read path, the write path and pass-through (the rest are shared)
   * - ``body_fifo_beats``
     - 128
     - body beats buffered in front of the decoder (a power of two, at least 64)
   * - ``max_runs``
     - 4
     - most runs of equal delta bits that a partial commit may leave in an SB's delta mask (1 to 16)
   * - ``piece_queue``
     - 16
     - SB pieces of accepted reads queued ahead of the return buffers
   * - ``pt_ret_beats``
     - 128
     - pass-through read beats buffered for return (a power of two)
   * - ``pt_part_beats``
     - 16
     - longest pass-through burst issued on the master
   * - ``rd_pool_refill``
     - 1
     - read credits reserved for ring refill reads (at least 1)
   * - ``pool_queue``
     - 16
     - prefetched ring entries per block class (a power of two, at least 16)
   * - ``pool_frees``
     - 8
     - ring entry writes of frees in flight
   * - ``tex_hc_sets``, ``tex_hc_ways``
     - 8, 4
     - texture header cache geometry (32 headers), powers of two whose product is a multiple of 32
   * - ``tex_num_mshr``
     - 8
     - outstanding header fetches of the texture path (at most 8)
   * - ``tex_num_slot``
     - 32
     - texture return slots of one 256-byte window each (at most 32)
   * - ``tex_rd_credits``
     - 16
     - master reads outstanding for the texture path, on top of ``rd_credits``
   * - ``tex_body_fifo_beats``
     - 64
     - body beats buffered in front of the texture decoder (a power of two, at least 64)
   * - ``tex_piece_queue``
     - 32
     - window pieces of accepted texture reads queued ahead of the texture return buffer (at least
       ``tex_num_slot``)
   * - ``tex_pt_ret_beats``
     - 64
     - texture pass-through read beats buffered for return (a power of two, at least 16)

.. list-table:: Type parameters
   :header-rows: 1

   * - parameter
     - default
   * - ``slv_req_t``, ``slv_rsp_t``
     - ``skf_pkg::skf_axi_slv_req_t``, ``skf_pkg::skf_axi_slv_rsp_t``
   * - ``mst_req_t``, ``mst_rsp_t``
     - ``skf_pkg::skf_axi_mst_req_t``, ``skf_pkg::skf_axi_mst_rsp_t``
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``skf_pkg::skf_apb_req_t``, ``skf_pkg::skf_apb_rsp_t``

A type given in place of a default must have the same fields and widths. The AXI structs carry the AW, W, B, AR
and R channels with ID, address, length, size, burst, lock, cache, protection and QoS. They carry no region or
user signals.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clk_i``
     - in
     - ``logic``
     - clock, 333 MHz in the reference flow
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``slv_req_i``, ``slv_rsp_o``
     - in, out
     - ``slv_req_t``, ``slv_rsp_t``
     - AXI4 slave for client writes and reads (40-bit address, 256-bit data, 4-bit ID)
   * - ``tex_req_i``, ``tex_rsp_o``
     - in, out
     - ``slv_req_t``, ``slv_rsp_t``
     - AXI4 slave for texture reads (40-bit address, 256-bit data, 4-bit ID), writes refused
   * - ``mst_req_o``, ``mst_rsp_i``
     - out, in
     - ``mst_req_t``, ``mst_rsp_t``
     - AXI4 master towards memory (40-bit address, 256-bit data, 6-bit ID)
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 register port (12-bit address, 32-bit data)
   * - ``irq_o``
     - out
     - ``logic``
     - interrupt, level, active high

Surfaces
--------

Surface s is enabled when ``SURF_CFG(s).enable`` is set in the active descriptor. All eight format codes are
legal. The surface covers the client bytes from ``base`` to ``base + 4096 * pages``, where ``base`` is
``SURF_BASE(s)`` shifted left by 12 and ``pages`` is ``SURF_SIZE(s)``. SB k of a single-plane surface is the
client range ``[base + k*S, base + (k+1)*S)``. A video surface (YUV420_8 or YUV420_10) holds its Y plane and then
its UV plane, split ``SURF_PLANE(s)`` pages after ``base``, and its SBs and header indices are those of "Compressed
surface format", section "Client layout". Because each surface starts and ends on a 4 KB boundary, an AXI burst
is either wholly inside one surface or wholly outside all of them. The plane split is 4 KB aligned as well, so a
burst never touches both planes.

Each enabled surface needs three buffers in memory. Their sizes follow from the format, and the body buffer from
``SURF_CFG.tile_elim`` as well, which selects three body regions per SB instead of two (see "Compressed surface
format", section "Body slot").

.. list-table:: Buffer bytes per 4 KB page of client surface
   :header-rows: 1

   * - format
     - SBs per page
     - header buffer
     - body buffer, tile_elim 0
     - body buffer, tile_elim 1
     - signature buffer
   * - R8
     - 16
     - 512
     - 8192
     - 12288
     - 1024
   * - RG8, RGB565
     - 8
     - 256
     - 8192
     - 12288
     - 512
   * - RGBA8, RGB10A2
     - 4
     - 128
     - 8192
     - 12288
     - 256
   * - RGBA16F
     - 2
     - 64
     - 8192
     - 12288
     - 128

A video surface split into N0 Y SBs and N1 UV SBs needs a header buffer of ``32*(N0 + N1)`` bytes, a signature
buffer of ``64*(N0 + N1)`` bytes and a body buffer of ``2*4096*pages`` bytes, or ``3*4096*pages`` bytes with
tile_elim set. For example, a 256x256 NV12 frame with its Y plane in 16 pages and its UV plane in 8 pages has
N0 = 256 and N1 = 64, and a body buffer of 196,608 bytes or, with tile_elim, 294,912 bytes.

A compacted surface (``SURF_CFG.compact`` set) needs only its header and signature buffers, of the sizes above. Its
bodies take blocks of the page pool (see "Page pool"), and SURF_BODY is not used. For example, a 256x256 RGBA8
surface of 64 pages needs a header buffer of 8,192 bytes and a signature buffer of 16,384 bytes, and its bodies take
no block for a solid SB and otherwise between 128 bytes (class 1) and 1,024 bytes (class 7) per SB.

A surface whose index is ``num_surf`` or more is treated as disabled, so its client range passes through.

Slave port
----------

Surface writes
~~~~~~~~~~~~~~

A write burst to a surface may be INCR or WRAP, of any length, size and alignment that AXI4 allows. For each beat
the block writes the bytes whose WSTRB bit is set and which lie inside that beat's transfer as AXI defines
it from the address, size and burst type. Strobes outside the transfer are ignored. A beat with no byte enabled
leaves the surface unchanged and takes no assembly buffer. AxCACHE, AxPROT and AxQOS of surface writes are ignored.

Writes are collected per SB in one of four assembly buffers. The B response of a surface write is posted. It is
OKAY and is returned once the burst's last beat is in an assembly buffer, before anything reaches memory.

When all S bytes of an SB have been written into one buffer, the SB is encoded and committed to memory (or
eliminated, see below). A buffer that holds only part of an SB stays open and collects later writes of the same
SB. It is closed and merged with the old image when one of these happens:

* a read of that SB is accepted on either read port;
* FRAME or INVALIDATE is written;
* a write needs a buffer for another SB and none is free, in which case the least recently written open buffer
  that the burst in progress will not write again is closed.

When no buffer can be freed, WREADY stays low until one is. An open partial buffer therefore holds acknowledged
data for as long as none of the events above occurs.

A read that closes the buffer of a burst still in progress splits that write. The burst's later beats to the SB
collect in a new buffer, so the write reaches memory in parts that are committed one after the other.

Surface reads
~~~~~~~~~~~~~

A read burst to a surface may be INCR or WRAP, of any length, size and alignment that AXI4 allows. Each R beat
carries the whole 32-byte row of the SB that holds its address, so the lanes outside a narrow or unaligned transfer
hold the neighbouring bytes of the surface. An AxSIZE above 5, which a 256-bit bus does not allow, is taken as 5.
RRESP is OKAY, or SLVERR with zero data under the conditions listed in "Errors" below. A burst that covers several
SBs can get SLVERR on the beats of one SB and OKAY on the others. AxCACHE, AxPROT and AxQOS of surface reads are
ignored.

FIXED bursts and exclusive accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A FIXED burst to a surface is refused and raises ILLEGAL. A FIXED write takes all its W beats, drops their data
and gets SLVERR. A FIXED read gets SLVERR with zero data on all its beats. A WRAP read to a surface whose length is
not 2, 4, 8 or 16 beats is treated as a FIXED read.

An exclusive access (AxLOCK set) is performed as a normal access, to a surface or through pass-through, and its
response is OKAY, not EXOKAY. Note that a client takes OKAY to an exclusive write as a failed exclusive access even
though the data was written, so clients must not use exclusive accesses through the block.

Pass-through
~~~~~~~~~~~~

A burst outside all enabled surfaces goes to the master port, a write with master ID ``{3, slave ID}`` and a read
with master ID ``{3, 0}``, whatever its slave ID. Texture pass-through reads use ``{3, 1}`` (see "Texture port").
AxLOCK is cleared, and the address, length, size, burst type, AxCACHE, AxPROT and AxQOS are kept. Bursts longer than
16 beats (INCR only, since AXI4 limits FIXED and WRAP to 16) are split into parts of at most 16 beats, and each later
part starts at the address that follows the previous one.

* Writes. The W beats of each part are all buffered in the block before the part's AW is issued on the master, so
  master W does not wait for a client. WSTRB is passed on unchanged, including bits outside the beat's transfer. One
  B is returned per client burst, after the B of all its parts, and it carries the worst response of its parts in
  the order DECERR, SLVERR, OKAY. Pass-through B is not posted.
* Reads. Parts are issued in the order their bursts were accepted, whatever their slave ID, and memory returns them
  in issue order because they share one master ID. The returned beats of all slave IDs share one queue of
  ``pt_ret_beats`` (128) beats. A part's AR is issued only when the queue has room for all its beats, and up to
  three more beats wait between the queue and the R channel. A part of another ID does not wait for the beats of
  earlier parts to leave. Pass-through read bursts are returned to the client in the order they were accepted,
  with surface bursts of other IDs free to go between them. The client gets the beats of all parts in order as one
  burst, with RLAST only on the last beat, and each beat carries the RRESP that memory gave it.

Pass-through errors are returned to the client only. They raise no interrupt.

Ordering on the slave port
~~~~~~~~~~~~~~~~~~~~~~~~~~

* B responses of one ID are returned in AW order, and R bursts of one ID in AR order. Between IDs the order of
  responses is free, and a posted surface B can overtake the B of an older pass-through write of another ID.
* The beats of one R burst are never interleaved with beats of another burst.
* An ID does not have surface and pass-through transactions of the same direction in flight together. A request of
  the other class waits, without being issued to the master or to the surface path, until all earlier requests of
  that ID in the same direction have completed (B or last R beat handshaken). Requests of other IDs that
  follow it may wait as well, because the block handles bursts of one direction in arrival order.
* W beats are taken in AW order, as AXI4 requires. This W order fixes the order of all writes to one SB.
* At most 16 write bursts, surface and pass-through together, are accepted and still without their B. AWREADY is low
  while 16 are outstanding.

Texture port
------------

The texture port (``tex_req_i``, ``tex_rsp_o``) serves the GPU's texture units. It takes the same AXI4 structs as
the slave port and reads the same surfaces under the same active descriptors, through a read path of its own. It
shares only the master port with the slave port, so a texture read never waits behind a display read inside the
block, nor the reverse. The two ports differ in cost, not in the data they return.

Texture reads
~~~~~~~~~~~~~

A texture read of a surface follows "Surface reads": INCR and WRAP bursts of any length, size and alignment, each R
beat carrying the whole 32-byte row of the SB that holds its address, AxSIZE above 5 taken as 5, and AxCACHE,
AxPROT and AxQOS ignored. FIXED bursts and WRAP reads of a length other than 2, 4, 8 or 16 beats are refused as in
"FIXED bursts and exclusive accesses", with SLVERR, zero data and ILLEGAL. Exclusive reads are performed as normal
reads and get OKAY.

The block splits a texture burst at every 256-byte window of an SB (8 beats) and handles each window piece on its
own. It fetches and decodes only the tiles of the beats that the piece returns, so a small read costs the header,
the body beats of its tiles and their decode, not the whole SB. A burst over several windows or SBs is still
returned as one burst, beat by beat in AXI order and with RLAST on its last beat only. RRESP is given per beat,
so a burst can get SLVERR on the beats of one window and OKAY on the others. A WRAP burst that stays inside one
window is one piece. A larger one is cut at the window boundaries and at its wrap point, so when it starts inside a
window it makes two pieces of that window, the first and the last.

Texture pass-through
~~~~~~~~~~~~~~~~~~~~

A texture read outside every enabled surface passes through as in "Pass-through", with master ID ``{3, 1}`` for
every slave ID, and returns the beats and RRESP that memory gives. Texture pass-through reads have a return queue
of their own of ``tex_pt_ret_beats`` (64) beats. A part's AR is issued only when that queue has room for all its
beats, and up to three more beats wait between the queue and the R channel. They are returned on the texture port
in the order they were accepted there, with texture surface bursts of other IDs free to go between them. A texture
read of a surface's header, body or signature buffer lies outside every client range and so passes through,
returning the bytes in memory.

Texture writes
~~~~~~~~~~~~~~

The texture port is read-only. A write burst on it, to a surface or not, is accepted, its W beats are taken and
dropped, its B is SLVERR and ILLEGAL is raised once for the burst. Nothing is written to memory and no assembly
buffer is taken. One texture write burst is handled at a time: AWREADY is low from the handshake of a texture AW
until its B has been handshaken, and WREADY is high only while the accepted burst still has beats to take. The B
follows the burst's last W beat.

Ordering on the texture port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* R bursts of one ID on the texture port are returned in AR order, and the rules of "Ordering on the slave port"
  on interleaving and on surface and pass-through reads of one ID hold on the texture port by themselves.
* The two read ports are independent. A texture read and a display read are not ordered against each other,
  whatever their IDs, and a texture ID and a slave port ID of the same value have nothing to do with each other.
* The no-stale-read rule of "Requests that meet" holds on both ports. A texture read of an SB with a write in
  flight waits for that write's header commit (or its elimination) exactly as a display read does, and an open
  buffer of that SB is closed for it.
* Each window piece of a texture burst takes its own hazard check. Each can therefore see its own prefix of the
  W beats to its SB that have not had their B, as "Requests that meet" allows for the SB pieces of a display burst.

Master port
-----------

The block issues INCR bursts of 32-byte beats (AxSIZE 5) with AxLOCK 0, AxCACHE 0011 (normal, non-cacheable,
bufferable) and AxPROT 0, except for pass-through, which keeps the client's attributes. The ID is
``{class, index}``, with the class in bits 5:4. Read and write IDs are separate AXI spaces, so a read and a write
of the same value have nothing to do with each other.

.. list-table:: Master transactions
   :header-rows: 1

   * - class
     - IDs
     - transaction
     - beats
     - QoS
   * - 0
     - 0x00 to 0x07 (MSHR)
     - header fetch for a display read (the write path's reserved MSHR included)
     - 1
     - display ARQOS
   * - 0
     - 0x08 to 0x0F (MSHR + 8)
     - header fetch for a texture read
     - 1
     - texture ARQOS
   * - 1
     - 0x10
     - body read, for a display read or for a merge, from the live half, or one per run of a three-region header
     - body beats or run beats, 1 to 64
     - display ARQOS
   * - 1
     - 0x11
     - body read for a texture read, one per run of the tiles it needs
     - run beats, 1 to 9
     - texture ARQOS
   * - 1
     - 0x10 to 0x17 (commit entry)
     - commit writes of poisoned header, body or tile bursts, signatures and header
     - 1, body beats or beats of each tile, 1 or 2, 1
     - commit AWQOS, or urgent AWQOS under the write floor
   * - 1
     - 0x18
     - ring entry write of a free (compacted surfaces), and its one retry
     - 1
     - commit AWQOS, or urgent AWQOS under the write floor
   * - 2
     - 0x20 to 0x23 (assembly buffer)
     - old signature read when a buffer is allocated
     - 2
     - write-side ARQOS
   * - 2
     - 0x24 to 0x27 (assembly buffer)
     - old header read when a buffer is allocated, and its one retry
     - 1
     - write-side ARQOS
   * - 2
     - 0x28
     - ring refill read (compacted surfaces), and its one retry
     - 1
     - write-side ARQOS
   * - 3
     - 0x30
     - pass-through read of the slave port, every slave ID
     - 1 to 16
     - client ARQOS
   * - 3
     - 0x31
     - pass-through read of the texture port, every slave ID
     - 1 to 16
     - client ARQOS
   * - 3
     - 0x30 to 0x3F (slave ID)
     - pass-through write of the slave port
     - 1 to 16
     - client AWQOS

Display body reads share one ID, texture body reads another, and the pass-through reads of each port a third and a
fourth, so memory returns each of the four in the order they were requested. Ring entry writes share ID 0x18, so
their B responses return in the order of their AWs. A ring entry write is a single beat whose WSTRB is set on the
four bytes of its entry only, and it counts as a commit write for the write floor. Ring refill reads have
``rd_pool_refill`` (1) of the read credits reserved, so client reads can't hold up an allocation. The block keeps at
most ``rd_credits + tex_rd_credits`` reads (48) and ``wr_credits`` writes (16) outstanding on the master. The first
32 are split among the display path, the write path, pass-through and ring refills as before. The other 16 belong to
the texture path and are shared by its header fetches, body reads and pass-through reads with none reserved, so
texture traffic can never take a read credit of the other paths, nor the reverse. RREADY and BREADY are tied high.

Commit order
~~~~~~~~~~~~

A written SB is committed in full, or in part on a surface with tile_elim set (see "Partial commits"). A full
commit writes:

#. only when both attempts of the old header read failed, the poisoned header, one beat at ``hdr_base + 32*j``,
   and the next step waits until its B has returned OKAY;
#. the body burst. On a two-region surface it goes to the half that the old header does not name, and on a
   three-region surface to the region ``(b+2) mod 3`` for the old header's region field b. It goes to half or
   region 0 instead when the old header is corrupt (bad check code, reserved mode or region field 3) or both
   attempts of its read failed. A solid SB has no body;
#. the signature burst, two beats at ``sig_base + 64*j``, issued after the body AW;
#. the header, one beat at ``hdr_base + 32*j``, issued only after the body and signature B have both returned
   OKAY.

The region field of the new header names the half or region chosen in step 2, also for a solid SB. An old header
that is not corrupt names the live half or base region even when it is faulty for reads because of its format,
layout, lengths or masks, so its region field is used.

A partial commit writes the tile bursts, the signature burst and the header of "Compressed surface format", section
"Rewriting tiles in place", in that order. Every tile burst and the signature burst are issued whatever the
responses of the earlier ones, and the header only after all their B have returned OKAY.

The first of these writes (the poisoned header, the body, the first tile burst, or the signatures of a solid SB)
also waits until no read of the SB is registered. A read is registered for an SB once it has stopped waiting for the
earlier writes of that SB (see "Requests that meet"), and stays registered until the SB has been decoded for it.

On a compacted surface a commit also takes a block for its body and frees the old block after its header, as
"Page pool" describes. It never writes the poisoned header.

Two commits of one SB are not in flight together. The old header and signature reads of a younger write of SB X
are issued only after the older commit of X has retired (its header B returned, or its last B after an error), so
they see the older commit's result. Between different SBs, and between commits and reads, the order on the master
is free.

QoS and the write floor
~~~~~~~~~~~~~~~~~~~~~~~

The write floor counts commit W beats in windows of ``WFLOOR.window`` cycles (a window of 0 acts as 1). The windows
run back to back from reset, and a WFLOOR write does not restart them. A new length applies to the window in
progress, which ends at once when it has already lasted that long. Commit writes are urgent in a cycle when the beats
taken in the earlier cycles of the same window are fewer than ``WFLOOR.floor``, so a beat in the last cycle of a
window decides nothing, and with a window of one cycle a floor above 0 keeps commit writes urgent. Write-side reads
then win AR arbitration, commit AWs win over pass-through AWs, and commit AWs carry the urgent AWQOS. Otherwise
display header and body reads win AR arbitration and the two write sources alternate. A ring refill read wins AR
arbitration over every other read, whether the writes are urgent or not, because an allocation may wait for it. Ring
entry writes count as commit writes for the floor, so they carry the commit AWQOS or the urgent one, and their W
beats are counted. A floor of 0 (the reset value) turns the floor off. A commit AW carries the urgency of the cycle
in which it was granted. Up to two granted AWs wait in front of the master AW channel, so under AW backpressure that
cycle can lie before the AW is first offered, but never before the handshake of the AW two places ahead of it.

AR arbitration grants the first of these groups that has a request, and the requests of one group take turns:

#. a ring refill read;
#. write-side reads, while commit writes are urgent;
#. display header and body reads, joined by the texture reads once they have aged (see below);
#. the other requests of the slave port's side, that is display pass-through reads and write-side reads;
#. texture header, body and pass-through reads.

Texture reads therefore give way to every other read until they have aged. A texture AR has aged once it has been
presented for ``TEX_AR_AGE`` counted cycles without a grant. A cycle counts when the AR is presented with a texture
credit free and another source is granted or the master AR channel is busy. Each texture source counts for its own
AR only, from 0 again for its next AR, and the count saturates at 255. An aged texture AR ranks with the display
header and body reads until its grant, and the two take turns by these rules:

* Once an aged texture AR is presented with a texture credit free, at most one display header or body read is
  granted before the next texture grant. Only a texture grant takes a texture credit, so that condition holds
  until then.
* A texture AR granted while a display header or body read is presented with a credit free is an aged AR, and
  the aged texture sources take turns among themselves in the order header fetch, body read, pass-through read.
* Header fetches and body reads of the display keep taking turns with each other, whatever texture grants come
  between them.

Consider an aged texture AR, and let k texture sources, its own included, each present one AR that ages before it is
granted. The AR is then granted after at most k - 1 texture grants and k display header or body grants made while a
texture credit is free, counted from the first cycle in which it is aged, and no other source is granted twice in
that time, even one that presents a new AR and has it aged. A value of 0 ages every texture AR as soon as it is
presented, so texture and display header and body reads then take turns at every grant. The age lets a write of an SB
that a texture read has registered on go ahead within a bound while display reads wait in every cycle. Texture ARs
carry ``QOS.ar_texture`` as ARQOS, except pass-through reads, which keep the client's AxQOS.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. PADDR bits 1:0 and PPROT are not decoded. PREADY is low
while ``rst_ni`` is low and until the first rising clock edge after it rises. Otherwise it is high, and an access
takes no wait state. An access to an offset that is not listed gets PSLVERR, a write to it is ignored and a read
returns 0. A write to a read-only register is ignored without an error. PSTRB is honoured per byte on writable
registers. For CTRL and IRQ_STATUS a byte with its strobe low counts as zeros.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x534B4601
     - block identifier
   * - 0x004
     - CTRL
     - WO
     - 0
     - bit 0 FRAME, bit 1 INVALIDATE (write 1 to start, reads 0)
   * - 0x008
     - INVAL_MASK
     - RW
     - 0
     - [15:0] surfaces that INVALIDATE drops
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - bit 0 IDLE, bit 1 HOLD (FRAME or INVALIDATE draining)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 RD_HDR_ERR, bit 1 MERGE_HDR_ERR, bit 2 MST_WR_ERR, bit 3 MST_RD_ERR, bit 4 ILLEGAL, bit 5
       FRAME_DONE, bit 6 POOL_EMPTY, bit 7 POOL_ERR
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - ERR_LOG
     - RO
     - 0
     - [19:0] header index j of the SB, [27:24] surface, bit 28 port (0 slave port, 1 texture port), bit 31 valid
   * - 0x01C
     - QOS
     - RW
     - 0x00004C08
     - [3:0] display ARQOS, [7:4] commit AWQOS, [11:8] urgent AWQOS, [15:12] write-side ARQOS, [19:16] texture
       ARQOS
   * - 0x020
     - WFLOOR
     - RW
     - 0x00000400
     - [15:0] window in cycles, [31:16] commit write beats per window below which writes are urgent
   * - 0x024
     - FETCH_LEAD
     - RW
     - 0x40
     - [7:0] body round trip in cycles
   * - 0x028
     - POOL_BASE
     - RW shadow
     - 0
     - [27:0] pool base, address bits 39:12
   * - 0x02C
     - POOL_PAGES
     - RW shadow
     - 0
     - [21:0] pool size in 4 KB pages (at most 2^21)
   * - 0x030
     - POOL_LEAK
     - RO
     - 0
     - blocks leaked
   * - 0x034
     - POOL_LOG
     - RO
     - 0
     - [19:0] header index j of the SB, [27:24] surface, [29:28] cause, bit 31 valid
   * - 0x038
     - TEX_FETCH_LEAD
     - RW
     - 0x40
     - [7:0] texture decoder cycles of queued work within which a texture body AR may be issued
   * - 0x03C
     - TEX_AR_AGE
     - RW
     - 0x10
     - [7:0] cycles a texture AR waits before it ranks with display reads
   * - 0x100 + 0x20*s
     - SURF_CFG(s)
     - RW shadow
     - 0
     - bit 0 enable, bits 3:1 format, bit 4 elim_en, bit 5 tile_elim, bit 6 compact
   * - 0x104 + 0x20*s
     - SURF_BASE(s)
     - RW shadow
     - 0
     - [27:0] client base, address bits 39:12
   * - 0x108 + 0x20*s
     - SURF_SIZE(s)
     - RW shadow
     - 0
     - [15:0] size in 4 KB pages
   * - 0x10C + 0x20*s
     - SURF_HDR(s)
     - RW shadow
     - 0
     - [27:0] header base, address bits 39:12
   * - 0x110 + 0x20*s
     - SURF_BODY(s)
     - RW shadow
     - 0
     - [27:0] body base, address bits 39:12
   * - 0x114 + 0x20*s
     - SURF_SIG(s)
     - RW shadow
     - 0
     - [27:0] signature base, address bits 39:12
   * - 0x118 + 0x20*s
     - SURF_EPOCH(s)
     - RO
     - 0
     - [7:0] active epoch
   * - 0x11C + 0x20*s
     - SURF_PLANE(s)
     - RW shadow
     - 0
     - [15:0] start of the UV plane in 4 KB pages from the client base
   * - 0x400 + 0x10*s
     - SAVED_LO(s)
     - RO
     - 0
     - body bytes saved, bits 31:0 (a read snapshots bits 47:32)
   * - 0x404 + 0x10*s
     - SAVED_HI(s)
     - RO
     - 0
     - [15:0] snapshot of bits 47:32
   * - 0x408 + 0x10*s
     - ELIM(s)
     - RO
     - 0
     - SBs eliminated
   * - 0x40C + 0x10*s
     - TILE_ELIM(s)
     - RO
     - 0
     - tiles that partial commits left unwritten
   * - 0x600 + 0x20*c
     - RING_BASE_LO(c)
     - RW shadow
     - 0
     - [31:5] ring base, address bits 31:5
   * - 0x604 + 0x20*c
     - RING_BASE_HI(c)
     - RW shadow
     - 0
     - [7:0] ring base, address bits 39:32
   * - 0x608 + 0x20*c
     - RING_SIZE(c)
     - RW shadow
     - 0
     - [4:0] n, for a ring of 2^n entries
   * - 0x60C + 0x20*c
     - RING_HEAD(c)
     - RW shadow, reads live
     - 0
     - [20:0] head pointer
   * - 0x610 + 0x20*c
     - RING_TAIL(c)
     - RW shadow, reads live
     - 0
     - [20:0] tail pointer

The surface index s runs from 0 to ``num_surf - 1`` (15 by default). The offsets of surfaces ``num_surf`` to 15 are
not mapped. The class index c runs from 0 to 9, and offsets 0x614 to 0x61C of each class are not mapped. Unlisted
bits read as 0 and ignore writes.

Descriptors
~~~~~~~~~~~

Each surface has a shadow descriptor, which software writes and reads back, and an active descriptor, which the
block uses. Shadow writes take effect only through FRAME (see "Frame and invalidate"). SURF_EPOCH(s) reads the
active epoch, which is 0 after reset and increments, wrapping at 8 bits, each time a FRAME changes the surface's
active descriptor. The format codes are those of "Compressed surface format" (R8 0, RG8 1, RGB565 2, RGBA8 3,
RGB10A2 4, RGBA16F 5, YUV420_8 6, YUV420_10 7).

``SURF_CFG(s).tile_elim`` selects the three-region body layout of "Compressed surface format", section "Body slot",
and with elim_en it allows partial commits. A surface with tile_elim clear uses the two-region layout and never
commits in part. The bit is part of the descriptor, so a FRAME that changes it drains the block, increments the
epoch and drops the surface's cached headers and decoded SBs.

``SURF_CFG(s).compact`` selects the compacted layout of "Compressed surface format", section "Compacted layout".
It makes tile_elim ineffective: the active descriptor holds ``tile_elim && !compact``, which the header builder,
the header checks and elimination use, while SURF_CFG reads back the bits that software wrote. A FRAME that
changes compact or tile_elim is a descriptor change. SURF_BODY is not used while compact is set.

SURF_PLANE(s) is used by the two video formats only. For the six single-plane formats it is stored and read back
but has no effect, and a change of it alone is no descriptor change (see "Frame and invalidate").

The QOS reset value gives display ARQOS 8, commit AWQOS 0, urgent AWQOS 12, write-side ARQOS 4 and texture ARQOS
0. FETCH_LEAD paces body fetches so that bodies arrive just before the decoder needs them. A body AR is issued once
the decoder is due to be free within FETCH_LEAD plus the body's beats. TEX_FETCH_LEAD does the same for the texture
decoder. Both affect only timing, and so does TEX_AR_AGE (see "QoS and the write floor").

Page pool registers
~~~~~~~~~~~~~~~~~~~

POOL_BASE, POOL_PAGES and the five ring registers of each class are shadowed like the descriptors, but a FRAME
applies only those written since the last FRAME. A write access counts whatever its value and strobes. The
registers are applied during the drain, in the cycle in which the descriptors are copied. Reads of POOL_BASE,
POOL_PAGES, RING_BASE_LO, RING_BASE_HI and RING_SIZE return the shadow, that is what software wrote. RING_HEAD and
RING_TAIL return the live head and tail pointers of the ring, and a value written to them takes effect at the next
FRAME. A write to them with some strobes low merges into the value last written, not into the live pointer.

A class is reprogrammed by a FRAME when any of its five ring registers was written since the last FRAME.
Reprogramming drops the class's prefetched entries and releases a held tail (see "Page pool errors"). If RING_HEAD
was written, the head takes its value. If RING_TAIL was written, the tail takes its value. The issue pointer then
equals the tail, so entries past a held tail, whose frees were counted as leaked, are written again by later frees.
Head and tail pointers that were not written keep their live values. A class whose RING_SIZE is outside 3 to 20 is
off, the reset value included. It has an empty ring, is never read, and a free to it is dropped.

A FRAME that applies a written POOL_BASE or POOL_PAGES drops the prefetched entries of every class and is a
descriptor change of every surface whose active compact bit is set. Their epochs increment and their cached
headers and decoded SBs are dropped, because those headers were checked against the old pool.

Interrupts
~~~~~~~~~~

A cause sets its IRQ_STATUS bit, and the bit stays set until software writes 1 to it. A cause in the same cycle as
the clear wins. ``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and is registered, so it follows the status one
cycle later.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - RD_HDR_ERR
     - the header check of a client read on either read port finds a faulty header
   * - 1
     - MERGE_HDR_ERR
     - the old header read for a merge is faulty
   * - 2
     - MST_WR_ERR
     - a commit write (poisoned header, body, tile burst, signatures or header) gets SLVERR or DECERR, or a ring
       entry write of a free fails on its retry as well
   * - 3
     - MST_RD_ERR
     - a header, body, old header, old signature or ring refill read gets SLVERR or DECERR, the texture path's
       header and body reads included
   * - 4
     - ILLEGAL
     - a FIXED burst, or a WRAP read of illegal length, addresses a surface on either port, or a write burst is
       accepted on the texture port
   * - 5
     - FRAME_DONE
     - a FRAME or INVALIDATE drain completes
   * - 6
     - POOL_EMPTY
     - an allocation finds no class that can serve it
   * - 7
     - POOL_ERR
     - a bad ring entry is discarded, a free is dropped because its ring is full or its class is off, a ring
       entry write fails on its retry as well, or an old block is not freed because its header is faulty or
       could not be read

ERR_LOG holds the surface and header index of the first RD_HDR_ERR since RD_HDR_ERR was last cleared, with bit 31
set. Bit 28 gives the port whose read found the faulty header. When both read paths find one in the same cycle, the
slave port's is logged. Clearing RD_HDR_ERR clears ERR_LOG. A read header error in the same cycle as that clear sets
RD_HDR_ERR again but is not logged.

POOL_LOG holds the surface, header index and cause of the first logged pool event since it was last cleared, with
bit 31 set. Cause 0 is an allocation that failed (POOL_EMPTY), and cause 1 an old block that was not freed because
its header was faulty or could not be read (POOL_ERR). Writing 1 to POOL_EMPTY or to POOL_ERR clears POOL_LOG. An
event in the same cycle as that clear sets its bit again but is not logged. The other causes of POOL_ERR are not
logged.

Counters
~~~~~~~~

Per surface, SAVED counts body bytes saved (48 bits), ELIM counts eliminated SBs (32 bits) and TILE_ELIM counts the
tiles that partial commits left unwritten (32 bits). All three wrap and are cleared only by reset. An eliminated SB
adds S to SAVED and 1 to ELIM. A written SB adds ``S - 32 * body beats`` to SAVED (S for a solid SB) when its header
B returns OKAY, where the body beats of a partial commit are the beats of all its tile bursts. A partial commit adds
16 less the number of its changed tiles to TILE_ELIM at the same time. S is the SB size of the SB's plane, so on a
YUV420_8 surface a Y SB counts from 256 bytes and a UV SB from 512. Both planes of a video surface count into the
same counters. A commit that ends in a master error counts nothing. A read of SAVED_LO(s) copies bits 47:32
into the register that SAVED_HI(s) reads, so software reads SAVED_LO first.

On a compacted surface the body beats are those written, not those of the block, and pool traffic (ring entry
writes and refill reads) is not counted in SAVED.

POOL_LEAK counts the blocks that the block neither keeps named by a header, nor returns or frees to a ring. It is
32 bits wide, wraps and is cleared only by reset. Each leaked block is counted exactly once:

* an old header that is faulty or could not be read counts one when the new header's B returns OKAY;
* a header write error counts one when the commit took a new block or its old header named one or was faulty
  or unreadable. The next commit of the SB frees the block that memory names, and the count stands for the other.
  A commit with only one block counts it even when memory still names it (the header did not land), so POOL_LEAK
  can then count one block that is later freed;
* a free that is dropped because its ring is full or its class is off counts one;
* a free whose ring entry write fails on its retry as well counts one, and so does every free of that class in
  flight at that time and every later one, until the class is reprogrammed.

Blocks held by commits that a reset cuts are not counted (see "Idle and reset").

Frame and invalidate
--------------------

Writing 1 to CTRL.FRAME or CTRL.INVALIDATE starts a global drain. INVAL_MASK is sampled in the same access.

#. HOLD is set from the cycle after the APB access. While HOLD is set, AWREADY and ARREADY are low on both slave
   ports. Bursts already accepted go on. Their W beats are taken, and their R and B are returned.
#. All open assembly buffers are closed, including buffers that the accepted bursts go on to fill, and partial
   ones are merged and committed.
#. The drain completes when no transaction is in flight on any port and no assembly buffer, commit entry, read
   piece, decoder job or busy decompressed SB buffer or texture slot remains on either read path, and every free
   has its B. A FRAME copies each shadow
   descriptor that differs from its active descriptor into the active set and increments that surface's epoch, and
   in the same cycle applies the pool registers written since the last FRAME (see "Page pool registers"). SURF_PLANE
   takes part in the comparison for video surfaces only. INVALIDATE copies no descriptor and changes no epoch. The
   cached headers, decoded SBs and texture slots of the changed surfaces (FRAME) or of the masked surfaces
   (INVALIDATE) are dropped in both read paths. HOLD then drops and FRAME_DONE is set in the same cycle.

Each request is therefore served under one active descriptor from acceptance to completion. This matters because
after a change of format, base or plane split the same header index can name another SB, and a request of the old
descriptor must never meet one of the new. Requests accepted before HOLD rose use the old one, and requests accepted
after HOLD drops use the new one and see every write accepted before the drain. A FRAME that changes no descriptor
still drains, closes the open buffers and sets FRAME_DONE. The shadow values copied are those held when the drain
completes. A command written while HOLD is set is kept and starts another drain once the current one has completed,
and FRAME and INVALIDATE pending together run as one drain. Between two drains HOLD drops for one cycle, and
requests accepted then are served under the new descriptors and waited for by the next drain. INVALIDATEs written
during one HOLD drop the union of their sampled masks. The drain cannot complete while a client withholds the W
beats of an accepted burst or the memory withholds a response. While HOLD is set, no ring refill read is issued
except one that an allocation waits for and the retry of one that failed.

Page pool
---------

A compacted surface keeps each SB body in a block of the page pool, whose layout, block classes and free rings are
given in "Compressed surface format", section "Compacted layout". The block takes a block for every compressed
commit from the free ring of its class and writes the old block back to its ring once the new header has landed.
Software carves the pool and fills the rings (see "Software rules").

Every block of the pool is in exactly one of these places: a ring between head and tail, named by one good
compacted compressed header in memory, held by a commit or a free in flight, counted in POOL_LEAK, or in software's
hands.

Commits on a compacted surface
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every commit on a compacted surface is full, because the effective tile_elim is clear. An eliminated SB takes and
frees no block. A solid SB takes no block, and a compressed SB of B body beats takes one. A compressed commit
goes through these steps:

#. At the commit decision the SB takes a block of its class, the smallest of at least B beats, or of a larger
   class as "Allocation" describes. When no class can serve, nothing is written (see "Page pool errors").
#. The body is written as one burst of exactly B beats at ``POOL_BASE + 32*offset`` of the new block, and the
   signatures follow, in the order and with the waits of "Commit order".
#. The header names the new block and is issued after the body and signature B have both returned OKAY.
#. After the header B has returned OKAY and the commit has retired, the old block is freed when the old header
   was a good compacted compressed header under the active pool registers. Its offset is written to the ring of
   its class (see "Frees").

The old header decides what happens to the old block when the new header lands:

.. list-table:: Old block of a compacted commit
   :header-rows: 1

   * - old header
     - old block
   * - good compacted compressed header
     - freed to the ring of its class
   * - good solid header, the all-zero header included
     - none, nothing is freed
   * - faulty by any rule, or both attempts of its read failed
     - not freed, one leak counted, logged in POOL_LOG with cause 1, POOL_ERR raised

A block is therefore reused only after the header that named it is gone from memory and from the header cache,
and after every read registered on its SB has fetched its body, because the body write of the new commit, and so
its header and the free, wait for those reads.

Allocation
~~~~~~~~~~

The block prefetches up to ``pool_queue`` (16) entries of each ring, reading one beat of eight entries at a time
with ID 0x28. It reads only entries below the tail. The head pointer advances when an entry leaves the front of
the prefetch queue, handed to a commit or discarded, so head and tail always describe memory. An entry whose block
is not good under the active ``POOL_PAGES`` is a bad entry. It is discarded when it reaches the front of its
queue, head advances over it and POOL_ERR is raised, so a ring whose remaining entries are all bad reads as empty.

An allocation for a body of class c is served by the first of the classes c, c+1 and so on up to 9 that can
serve it. A class can serve when it is on, its ring is not empty, and its refill read has not failed twice for this
allocation. The allocation takes the entry at the front of that class's queue. When the first class that can serve
has an empty queue, the allocation waits for its refill read, which is issued at once if none is in flight, and
does not skip to a larger class meanwhile. The allocation fails when no class from c up can serve.

Frees
~~~~~

A free writes the block's offset into the entry at the issue pointer of its class ring, with ID 0x18. The issue
pointer is taken and advanced when the free is issued, so frees of one class in flight write distinct entries. At
most ``pool_frees`` (8) frees are in flight. B responses of ID 0x18 return in order, and the tail advances in
that order over every entry whose B returned OKAY. A free whose B is SLVERR or DECERR is written again once to the
same entry, and the tail waits for it. The tail never moves over an entry that memory may not hold, so a refill
never hands out a block from a stale entry.

A block is returned to its ring in the same way, with the same ID, when a body or signature write error skips the
header of the commit that took it.

Requests that meet
------------------

The block keeps AXI order per ID, and the outcomes below hold whatever the IDs of the requests. "Accepted" means
the AW or AR handshake, and the W order is the order in which the slave took the W beats.

.. list-table:: Requests on one SB or resource
   :header-rows: 1

   * - case
     - outcome
   * - read of SB X after the B of a write of X was given
     - The read returns the data of that write or newer. It waits until every write of X already in an assembly
       buffer or commit entry has reached memory or been eliminated, and an open buffer holding X is closed for
       it. The read never returns data older than the last B given for its bytes.
   * - read of SB X accepted while a write of X has not yet had its B
     - Free whether the read sees that write. The read of X returns the image left by a prefix of the W beats to
       X in W order. The prefix holds every beat of the writes whose B was given before the read was accepted.
       A read accepted after another read of X has returned data sees at least that read's prefix. Each SB piece
       of a burst may see a different prefix. A WRAP burst that starts inside an SB and wraps back to it (a
       512-byte window over the 256-byte SBs of R8 or of a YUV420_8 Y plane) makes two pieces of that SB, the
       first and the last, and the two may see different prefixes.
   * - write of SB X accepted while an earlier read of X is fetching
     - A read of X waits for every write of X that is in an assembly buffer or commit entry when it is checked.
       The write's first memory write waits for the reads of X registered by then (see "Commit order"), so these
       return the image from before the write. A read that waits for the write is not registered and cannot hold it
       up.
   * - two writes to SB X
     - Each byte ends with the value of the later write in W order, and a read accepted after both B returns it.
       Free whether the earlier write reaches memory on its own or only together with the later one.
   * - partial write of SB X
     - Merged with the old image in memory. The bytes written take the new values, and the other bytes keep the
       values decoded from the old header and body. A solid old SB fills them with its colour. A faulty old header
       fills them with zeros and raises MERGE_HDR_ERR. An old header read that fails on its retry as well fills
       them with zeros, and a master error on the old body read fills the holes from the first tile that reads a
       failed beat onwards with zeros (from the first tile pair in R8). Both raise MST_RD_ERR. A merged SB is
       always written, in part when "Partial commits" allows it.
   * - full write of SB X equal to what memory holds
     - Eliminated when all conditions in "Elimination" hold, otherwise written.
   * - read or merge of SB X around a partial commit of X
     - As for any write of X. A read returns X wholly as the old header or wholly as the new header describes it,
       never old tiles beside new ones, because the tile bursts write no byte that the old header makes live and
       the header is written last. A merge reads the old image the same way, and its own commit can be partial.
   * - reset or master write error during a partial commit of X
     - X keeps its old image until the header is written. A reset at any point, or SLVERR or DECERR on a tile
       burst or on the signature burst, leaves the old header in memory. Signature words that reached memory
       no longer match the old header's digest, so the next write of X is then not eliminated and is committed
       in full.
   * - reads of SB X by several IDs
     - Each returns what it would return alone. Free whether they share one header fetch and one decode.
   * - read of SB X whose header is cached
     - Free whether the header is taken from the cache or fetched again. The data is the same.
   * - FRAME or INVALIDATE during traffic
     - As in "Frame and invalidate". New requests wait for HOLD to drop.
   * - surface and pass-through requests on one ID
     - The later one waits until the ID has drained in that direction.
   * - two frees of one class in flight
     - They write distinct entries, the first at the issue pointer and the second at the next one. The tail
       advances over both, in that order, as their B responses return OKAY. An error on the first holds the tail
       at its entry until its retry returns OKAY, even when the second has returned.
   * - allocation of class c while a refill read of c is in flight
     - When c is the first class that can serve and its queue is empty, the allocation waits for the refill and
       takes its first good entry. It does not take a block of a larger class meanwhile. When the refill fails
       twice, it takes the next class that can serve, or fails.
   * - free of class c while a refill read of c is in flight
     - The refill reads only entries below the tail, and the free's entry lies at or past the tail until its B has
       returned OKAY, so the refill never hands out that entry. A later refill reads it.
   * - FRAME or INVALIDATE while frees or refills are in flight
     - The drain waits for every free's B, its retry included. No refill read is issued during HOLD except one that
       an allocation waits for and the retry of one that failed. Written pool registers apply at the end of the
       drain, and a reprogrammed class drops its prefetched entries.
   * - read of SB X on either port after a part of a split write of X was lost to a failed allocation
     - Not bound to a prefix of that write's W beats. The lost part keeps its old beats while a later part can
       commit new ones, so the read can return new beats beside old beats that come earlier in W order (see
       "Page pool errors").
   * - commit of SB X on a compacted surface while a read of X holds the old header
     - The body write waits for the registered reads of X as on other surfaces, so the old block is freed only
       after those reads have fetched it. A read of X that waited for the commit returns the new image.
   * - texture read of SB X after the B of a write of X was given
     - As for a display read. The texture read waits until every write of X in an assembly buffer or commit entry
       has reached memory or been eliminated, an open buffer of X is closed for it, and it returns the data of
       that write or newer.
   * - texture read of SB X accepted while a write of X has not yet had its B
     - As for a display read, per window piece. Each window piece of the burst returns the image left by a prefix
       of the W beats to X, and two pieces of one burst may see different prefixes.
   * - write of SB X accepted while an earlier texture read of X is fetching
     - The write's first memory write waits for the texture reads of X registered by then, as for display reads,
       so they return the image from before the write. A texture read that waits for the write is not registered.
   * - texture read and display read of SB X
     - Each returns what it would return alone. They share no header fetch, decode or buffer, and either may
       complete first.
   * - texture read of SB X while a partial write of X merges
     - The merge is part of the write, so the texture read waits for the commit that follows the merge as in the
       first row. The merge takes its old header from memory and its old body through the display path, and no
       texture read changes what it sees.
   * - texture read of SB X whose header is in the texture header cache
     - Free whether the header is taken from the cache or fetched again. Every change that a commit makes to the
       cached header of X (the update at retirement, and the drop when a commit ends without its header or with a
       header error) reaches both header caches, so the data is the same.
   * - texture reads of one window by several IDs, or of one window with different tiles
     - Each returns what it would return alone. Free whether they share a slot, a header fetch and a decode.
   * - texture read of SB X on a compacted surface while a commit of X frees its old block
     - The commit's body write waits for the registered texture reads of X, so the old block is freed only after
       they have fetched it, and retirement updates the texture cache before the free is issued. No texture read
       follows a header to a block that has been freed.
   * - FRAME or INVALIDATE while texture reads are in flight
     - As in "Frame and invalidate". The drain holds texture AR and AW as well and waits for the texture path to
       empty. New texture requests wait for HOLD to drop.
   * - reset while texture reads are in flight
     - The texture reads are abandoned with everything else (see "Idle and reset"). No texture read changes
       memory, so a reset during one leaves every SB as "Idle and reset" describes.

Elimination
~~~~~~~~~~~

A written SB is eliminated, with no master write at all, exactly when all of these hold:

* every byte of the SB was written into one assembly buffer, with no merge;
* ``SURF_CFG.elim_en`` of the surface is set;
* the old header and old signature reads returned OKAY;
* the old header is not faulty (see "Compressed surface format", section "Header faults");
* the old header has sig_valid set, its format and plane bit equal the active descriptor's format and the SB's
  plane, its layout bit equals the effective tile_elim, its compacted bit equals SURF_CFG.compact, its epoch
  equals SURF_EPOCH, and its body_page equals SURF_BODY (for a UV SB, SURF_BODY less twice SURF_PLANE, or three
  times with tile_elim, modulo 2^28), or on a compacted surface the page of the active POOL_BASE;
* the CRC-32 of the 64 old signature bytes equals the digest field of the old header;
* the sixteen tile CRC-32 values of the new data equal the sixteen old signatures.

The body_page rule keeps an SB from being eliminated after its body slot has moved, even when the epoch repeats
after a reset or wraps. The slot of a UV SB moves with the plane offset as well as with the body base, which is why
its header keeps the difference. The digest rule catches signatures that were written without their header.

Partial commits
~~~~~~~~~~~~~~~

On a surface with tile_elim set and compact clear, a written SB that is not eliminated is committed in part,
rewriting only its changed tiles, exactly when all of these hold:

* ``SURF_CFG.elim_en`` of the surface is set;
* the old header and old signature reads returned OKAY, and the old header is not faulty and meets the header and
  digest conditions of "Elimination";
* the old header is compressed, and the new SB is not solid;
* at least one tile changed, a changed tile being one whose new CRC-32 differs from its old signature;
* every changed tile fits its reservation, that is a coded record of ``L_t <= R_t`` bytes, or a raw record with
  ``R_t = T`` (see "Compressed surface format", section "Rewriting tiles in place");
* the new delta mask, the old one XOR the changed tiles, has at most ``max_runs`` (4) runs of equal bits over tiles
  0 to 15;
* the tile bursts together have fewer beats than the full commit's body of ``ceil(sum(L) / 32)`` beats, L being
  the new record lengths.

Otherwise the SB is written in full, or as a solid SB. A merged SB, which is never eliminated, takes the same
decision, so a small client write rewrites only the tiles that it changed. The beat rule keeps a partial commit
from writing more body beats than a full one, so SAVED never decreases, and the run limit bounds the body reads of
the SB to ``max_runs`` bursts after partial commits. For example, when every tile of an R8 SB of flat tiles changes
to another flat value, its sixteen two-byte records would take sixteen one-beat tile bursts against one beat for
the full commit, so it is written in full.

Errors
~~~~~~

* A faulty header on a client read (see "Compressed surface format", section "Header faults") gives SLVERR with
  zero data on the beats of that SB in the burst and raises RD_HDR_ERR. ERR_LOG records it if it is the first.
  RD_HDR_ERR is raised by the header check, once per lookup in the header cache.
* A master SLVERR or DECERR on the header read for a client read gives the same SLVERR with zero data and raises
  MST_RD_ERR. It is not logged in ERR_LOG.
* A master SLVERR or DECERR on a body beat raises MST_RD_ERR and zeroes the decode of that SB from the first tile
  that reads the failed beat. Once the decoder has written the first zeroed beat, every beat of the SB that leaves
  the decompressed SB buffer after that gets SLVERR with zero data, whatever its tile. Beats that left before, up
  to three of them still waiting for RREADY, stay OKAY. In the three-region layout a tile reads the bytes of its
  whole reservation, padding included, and when neighbouring runs fetch the same beat index, each fetch is a beat
  of its own, so an error on one of them reaches only the tiles whose reservations hold bytes that this fetch
  supplies.
* A decompressed SB buffer takes no further hits once its decode has written a zeroed beat for a header fault or a
  master error. A read that hits the buffer before then, while its header is checked or its body fetched, attaches
  and gets the responses above for its beats. A read that arrives later looks the header up again, so a faulty
  header gives SLVERR and raises RD_HDR_ERR again from its own check, and a master error that memory no longer
  gives is not repeated.
* A master error on the old signature read prevents elimination and raises MST_RD_ERR.
* A master error on the old header read raises MST_RD_ERR, and the read is issued once more. When the retry
  returns OKAY, the write goes on as if the first attempt had succeeded and can still be eliminated. A failed retry
  raises MST_RD_ERR again and is handled as described in "Old header read failed twice" below.
* A master error on a body, tile or signature write skips the header write, drops the cached header of the SB and
  raises MST_WR_ERR. The signature write is issued even after a body or tile write error. The SB keeps its old image
  (or reads as an error after a poisoned header, see below), so that write is lost although its client got OKAY.
* A master error on the header write retires the commit, drops the cached header and raises MST_WR_ERR. The SB then
  holds whichever header memory has.
* A good header over a body that does not match it decodes to unspecified bytes with OKAY, as "Compressed surface
  format" states. No header or body content can hang the block.
* Texture reads follow the first four rules above, with the window piece in place of the SB, a slot of the texture
  return buffer in place of the decompressed SB buffer and the texture header cache in place of the header cache.
  ERR_LOG records a texture header fault with bit 28 set. A body error zeroes the texture decode from the first
  masked tile that reads the failed beat.

Old header read failed twice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When both attempts of the old header read of SB X get SLVERR or DECERR, the write is never eliminated and a
partial SB fills its holes with zeros as in the table above. The new body goes to half or region 0, which can be
live, so the commit first writes the poisoned header of "Compressed surface format" over the old header, as listed
in "Commit order". If the B of the poisoned header is SLVERR or DECERR, the commit ends there. Nothing more is
written, the cached header of X is dropped, MST_WR_ERR is raised and the write is lost.

A read of X on either read port accepted after the commit has ended, or after a reset that cut it, returns either
OKAY with the data of one image or SLVERR with zero data on every beat of X, never OKAY with other bytes. This holds
for a texture read even when only the texture header cache held X before the write, because the drop at the end of
the commit reaches both caches. SLVERR here is the faulty header
response: it raises RD_HDR_ERR and is logged in ERR_LOG if it is the first. The possible results are:

.. list-table:: Reads of X after the old header read failed twice
   :header-rows: 1

   * - how the commit ended
     - a later read of X returns
   * - header B returned OKAY
     - the new image
   * - reset before the poisoned header's B returned
     - the old image, or SLVERR when memory had already stored the poisoned header
   * - SLVERR or DECERR on the poisoned header write
     - the old image, or SLVERR when memory stored the poisoned header in spite of the error
   * - reset after the poisoned header's B returned OKAY and before the header's B returned
     - SLVERR, or the new image when memory had already stored the header
   * - SLVERR or DECERR on the body or signature write
     - SLVERR
   * - SLVERR or DECERR on the header write
     - SLVERR, or the new image when memory stored the header in spite of the error

SLVERR lasts until a later write of X commits a good header. Such a write reads the poisoned header as corrupt, so
it writes its body into half or region 0, is never eliminated, and a partial one fills its holes with zeros and
raises MERGE_HDR_ERR.

On a compacted surface this section holds too, except that the new body goes into a new block, so no poisoned
header is written and a later read of X returns the old or the new image (see "Page pool errors").

Page pool errors
~~~~~~~~~~~~~~~~

* An allocation that no class can serve fails. Nothing is written, the assembly buffer is freed, no counter
  changes, POOL_EMPTY is raised and the SB is logged in POOL_LOG with cause 0 if it is the first event. The SB
  keeps its old image, so the write is lost although its client got OKAY. No block is freed.
* Each part of a split write (see "Surface writes") takes an allocation of its own, so one part can be lost this
  way while another commits. The bytes of the lost part then keep their old values and those of the other parts
  take the new ones, so the SB can end with some beats old and others new.
* A master error on the body or signature write of a compacted commit skips the header and raises MST_WR_ERR as
  on other surfaces, and the new block is returned to its ring. No leak is counted.
* A master error on the header write frees neither block, because either may be named in memory, and counts one
  leak as "Counters" gives.
* An old header that is faulty, or whose read failed twice, is not freed. When the new header's B returns OKAY,
  one leak is counted, POOL_ERR is raised and the SB is logged with cause 1. No poisoned header is written,
  because the new block is named by no header. A merge over such a header fills its holes as in "Requests that
  meet".
* A ring refill read that gets SLVERR or DECERR raises MST_RD_ERR and is issued once more. When the retry fails
  too, MST_RD_ERR is raised again, and the class counts as empty for the allocation waiting on it. No pointer
  moves, and a later allocation reads the class again.
* A ring entry write of a free that gets SLVERR or DECERR is written again once to the same entry, with no
  interrupt. When the retry fails too, MST_WR_ERR and POOL_ERR are raised and the class's tail is held at that
  entry. That free, every free of the class in flight and every later one count one leak each until a FRAME
  reprograms the class. Whether a free counted this way still writes its entry is free, because the entry lies
  at or past the held tail, where no refill reads.
* A bad ring entry is discarded with POOL_ERR, and the head advances over it. It counts no leak.
* A free to a full ring, where the issue pointer is ``2^n`` entries ahead of the head, or to a class that is off,
  is dropped. It raises POOL_ERR and counts one leak.

Idle and reset
--------------

STATUS.IDLE is set when no transaction is in flight on any of the three AXI ports and both read paths are empty,
every assembly buffer and commit entry is free, no free or ring refill read is in flight or queued, no ring refill is
wanted outside HOLD and no bad ring entry waits at the front of its prefetch queue, so no ring head moves after IDLE
is set. A partial write keeps IDLE low for as long as it stays in its buffer, that is until FRAME or INVALIDATE, a
read of that SB or buffer pressure closes it. IDLE is taken from registered flags in the units and follows the ports
by a few cycles, so a testbench polls it.

While ``rst_ni`` is low, no port accepts a transfer. AWREADY, WREADY, ARREADY and PREADY are low on every port, all
VALID outputs are low and ``irq_o`` is low. Master RREADY and BREADY stay tied high, and the memory side holds RVALID
and BVALID low during reset as AXI requires. The ready outputs rise at the first rising clock edge after ``rst_ni``
rises, so a request presented in the first cycle after reset is accepted at most one cycle later and handled
normally, on the texture port as on the others. ``rst_ni`` may fall at any time but must rise synchronously with
``clk_i``, as it does when a reset synchronizer on that clock drives it, because the block has no synchronizer of its
own.

Reset returns the registers to their reset values, which disables all surfaces, and empties all buffers, queues and
caches of both read paths. Texture reads in flight and their slots and decoder jobs are lost, and texture writes in
flight get no B. The block's reset is also a reset of its AXI and APB links. The clients and the interconnect abandon
what they had in flight with the block, and memory keeps every write it has completed. Because the header is the last
write of a commit, is a single beat, and no other write of a commit touches a byte that the old header makes live,
each SB keeps either its old or its new image, whichever header memory holds. A commit whose old header read failed
twice writes the poisoned header before it overwrites half or region 0, so a reset in the middle of it leaves the SB
old, new or reading as SLVERR, as listed in "Old header read failed twice". Writes whose B was given but that were
still in an assembly buffer or commit entry are lost, which is why software writes FRAME and waits for IDLE before a
controlled reset.

Reset clears the pool registers, so every class is off and every pointer is 0, and it clears POOL_LEAK and POOL_LOG.
Ring memory keeps the entries that were written to it. A compacted SB keeps the image that its header in memory
names, as on other surfaces. The blocks that commits cut by the reset had taken, and the blocks of frees that had
not yet moved a tail, are in no ring, and POOL_LEAK does not count them. Software rebuilds the rings before it uses
compacted surfaces again (see "Software rules"), and the block invariant of "Page pool" holds again from then on.

Software rules
--------------

* Every client, header, body and signature base is 4 KB aligned, and surface sizes are given in 4 KB pages.
* The client ranges of the enabled surfaces and all their header, body and signature buffers must not overlap each
  other.
* Shadow descriptors take effect only at FRAME. After reset all surfaces are disabled, so software programs the
  descriptors and writes FRAME before the first surface access.
* After a surface's header, body or signature memory has been changed by any other path (for example by
  zero-filling the header buffer through pass-through to clear the surface), software writes INVALIDATE with that
  surface in INVAL_MASK before the next access to the surface. The change is made while no request to the surface
  is in flight.
* Software writes FRAME and waits for IDLE before a controlled reset.
* A FRAME that changes the format of a surface, or moves the plane split of a video surface, while its body
  buffer stays where it was gives up the surface's image under the old descriptor. The SB with header index j
  under the new descriptor can overlap the body slots of other SBs of the old one, so an old SB is then neither old
  nor new after a reset that cuts a new commit. Software that must keep the old image moves the surface to new
  buffers when it makes such a change.
* A FRAME that changes ``SURF_CFG.tile_elim`` while the body buffer stays where it was gives up the image in the
  same way, because the body slots move from two to three times the client offset or back. Compressed headers of
  the other layout are faulty, but a header of the same layout from before an earlier change can pass every check
  over a body that SBs of the other layout have overwritten, so reads of the given-up image are not sure to fail.
  Software that wants a clean surface after the change zero-fills the header buffer and writes INVALIDATE, or moves
  the surface to new buffers. A surface with tile_elim set needs the larger body buffer of "Surfaces".
* Clients do not use FIXED bursts or exclusive accesses on surfaces.

The page pool adds these rules:

* Software carves the pool before it sets compact on any surface. ``POOL_BASE`` is 4 KB aligned and
  ``POOL_PAGES`` is at most 2^21. Every page is cut into blocks of one class, none across the end of the page
  (a page of class 2, 4 or 8, for example, holds 21, 10 or 2 blocks and leaves the rest unused). For each class,
  software writes the offsets of its blocks into a ring of 2^n entries with n from 3 to 20, large enough to hold
  every block of the class, at a 32-byte aligned base. It programs RING_BASE_LO, RING_BASE_HI and RING_SIZE,
  RING_HEAD with 0 and RING_TAIL with the number of blocks, and writes FRAME. Pointer values are below
  ``2^(n+1)``.
* The pool and the rings do not overlap each other or any surface's client range or buffers. Every block is
  named by at most one ring entry between head and tail, and a block named by a good compacted header is in no
  ring.
* Software writes no entry between head and tail while the class is on, because the block may have prefetched
  it.
* To grow a ring, software waits until no compacted write is in flight (for example after FRAME and IDLE), reads
  RING_TAIL, writes the new entries from the tail on, writes RING_TAIL with the tail plus the number of new
  entries, and writes FRAME. The ring must still hold at most 2^n free entries. A larger POOL_PAGES or a
  reprogrammed ring keeps every compacted image.
* A held tail (MST_WR_ERR with POOL_ERR on a free) stays until software reprograms the class. Software waits
  until no compacted write is in flight, reads RING_HEAD and RING_TAIL, appends the blocks of the class that no
  good compacted header names and no ring holds, as after a reset, and writes RING_TAIL and FRAME.
* A FRAME that changes POOL_BASE gives up every compacted image, because their headers then fault on body_page
  (rule 8).
* The blocks of a compacted image that software gives up (surface disabled, format or compact changed, header
  buffer reused, POOL_BASE changed) are in software's hands. Before any of them returns to a ring, and before
  that header buffer is used with compact set again, software zero-fills the image's headers and writes
  INVALIDATE. Otherwise a stale good header can free a block that another SB has taken since, and two SBs then
  share it.
* After a reset, software that keeps compacted images rebuilds each ring from their headers before it enables
  the surfaces again. Every block named by a good compacted compressed header is live, and every other block of
  the pool is free. Software that does not keep them zero-fills their headers and carves the pool afresh.
* POOL_EMPTY means that a write was lost. Software adds blocks to the rings (see above) and rewrites the SB that
  POOL_LOG names, or the whole surface when later events were not logged.
