Compressed surface format
=========================

A surface is compressed in superblocks (SBs) of 16 tiles of 4x4 pixels. Each SB is stored as a 32-byte header, a
body slot and 64 bytes of signatures, in three separate buffers. A video surface holds two planes, luma (Y) and
interleaved chroma (UV), and each plane is cut into SBs of its own. A compacted surface has no body buffer. Its
bodies lie in blocks of a page pool that all compacted surfaces share. This document fixes every bit of those
buffers, of the pool's blocks and of its free rings. Byte order is little-endian throughout, and bit 0 is the
least significant bit of a byte or field.

Pixel formats
-------------

.. list-table::
   :header-rows: 1

   * - code
     - format
     - bytes per pixel
     - SB size S
     - tile size T
     - coded channels (bits)
   * - 0
     - R8
     - 1
     - 256
     - 16
     - R (8)
   * - 1
     - RG8
     - 2
     - 512
     - 32
     - R (8), G (8)
   * - 2
     - RGB565
     - 2
     - 512
     - 32
     - Y (6), Co (7), Cg (7)
   * - 3
     - RGBA8
     - 4
     - 1024
     - 64
     - Y (8), Co (9), Cg (9), A (8)
   * - 4
     - RGB10A2
     - 4
     - 1024
     - 64
     - Y (10), Co (11), Cg (11), A (2)
   * - 5
     - RGBA16F
     - 8
     - 2048
     - 128
     - Y (16), Co (17), Cg (17), A (16)
   * - 6
     - YUV420_8
     - 1 (Y), 2 (UV)
     - per plane
     - per plane
     - per plane
   * - 7
     - YUV420_10
     - 2 (Y), 4 (UV)
     - per plane
     - per plane
     - per plane

Every SB is coded in one coding format. For codes 0 to 5 it is the surface format itself. The two video formats
hold 4:2:0 frames with the samples of NV12 (YUV420_8, 8 bits) and of P010 (YUV420_10, each sample in a 16-bit
word), and each of their planes is block-linear on its own. The planes are coded as follows:

.. list-table:: Video planes
   :header-rows: 1

   * - surface format
     - plane
     - SB size S
     - tile size T
     - coding format
     - coded channels (bits)
     - solid pixel bytes
   * - YUV420_8
     - 0 (Y)
     - 256
     - 16
     - R8 (code 0)
     - Y (8)
     - 1
   * - YUV420_8
     - 1 (UV)
     - 512
     - 32
     - RG8 (code 1)
     - U (8), V (8)
     - 2
   * - YUV420_10
     - 0 (Y)
     - 512
     - 32
     - Y10 (code 6)
     - Y (10)
     - 2
   * - YUV420_10
     - 1 (UV)
     - 1024
     - 64
     - UV10 (code 7)
     - U (10), V (10)
     - 4

Y10 and UV10 are coding formats only. Their codes are never written to a header or a register. The UV plane
interleaves the samples with U (Cb) first, so a UV pixel is U then V. The channel number c used below is the
position in the coded channel list, starting at 0.

Client layout
-------------

SB k of a surface covers the client bytes ``[base + k*S, base + (k+1)*S)``. Tile t of the SB (t = 0 to 15, raster
order over the 4x4 tiles of the SB) covers SB bytes ``[t*T, (t+1)*T)``. Pixel p of a tile (p = 4*y + x, raster
order) covers tile bytes ``[p*B, (p+1)*B)`` for B bytes per pixel. The SB's header index j, which places its
header, body slot and signatures, is k.

A video surface of ``pages`` 4 KB pages with a plane offset of ``plane`` pages (SURF_PLANE) is split at
``P = min(plane, pages)``. The Y plane is the client range ``[base, base + 4096*P)`` and the UV plane the range
``[base + 4096*P, base + 4096*pages)``. Each plane is laid out in SBs of its own S as above, counted from the start
of the plane. With ``N0 = 4096*P / S_Y`` Y SBs and ``N1 = 4096*(pages - P) / S_UV`` UV SBs, Y SB k has header
index ``j = k`` and UV SB k has ``j = N0 + k``. A plane offset of 0 leaves no Y plane, and an offset of ``pages``
or more leaves no UV plane. Both are legal.

The client offset of an SB is the offset of its first byte from ``base``. It is ``k*S`` for a single-plane surface
and for the Y plane, and ``4096*P + k*S_UV`` for UV SB k.

Pixel unpacking:

* R8: R is byte 0.
* RG8: R is byte 0, G is byte 1.
* RGB565: the 16-bit word holds B in bits 4:0, G in bits 10:5 and R in bits 15:11. R and B are widened to 6 bits
  with a zero least significant bit (``R6 = R5 << 1``), G stays 6 bits.
* RGBA8: R, G, B and A are bytes 0 to 3.
* RGB10A2: the 32-bit word holds R in bits 9:0, G in bits 19:10, B in bits 29:20 and A in bits 31:30.
* RGBA16F: R, G, B and A are the 16-bit words at bytes 0, 2, 4 and 6. Each half-float h is first mapped to the
  order-preserving integer ``m = h[15] ? ~h : (h | 0x8000)`` (16 bits). The map is a bijection on all 65,536
  codes, so NaN payloads, both zeros and subnormals are kept exactly.
* Y10: Y is bits 15:6 of the 16-bit word.
* UV10: U is bits 15:6 of the word at byte 0, V is bits 15:6 of the word at byte 2.

The YUV420_8 planes are unpacked as R8 (Y is byte 0) and RG8 (U is byte 0, V is byte 1). When a coded Y10 or UV10
tile is decoded, each value is packed back into bits 15:6 of its word with bits 5:0 zero. The raw rule below keeps
every tile whose bits 5:0 are not all zero out of the coded path.

Colour transform
----------------

RGB565, RGBA8, RGB10A2 and RGBA16F pass R, G and B (N bits each, after widening or mapping) through the reversible
YCoCg-R transform. Shifts are arithmetic on signed values::

    Co = R - B                 (N+1 bits, two's complement)
    t  = B + (Co >> 1)
    Cg = G - t                 (N+1 bits, two's complement)
    Y  = t + (Cg >> 1)         (N bits, unsigned)

The inverse is ``t = Y - (Cg >> 1)``, ``G = Cg + t``, ``B = t - (Co >> 1)``, ``R = B + Co``. Co and Cg are coded
as unsigned (N+1)-bit patterns. A is coded as it is. R8, RG8, Y10 and UV10 are not transformed, so no plane of a
video surface is.

Prediction and residuals
------------------------

Every channel of a tile is coded separately as an unsigned n-bit value v(x, y), where n is the channel's width
from the table. Pixel (0, 0) is the base. Every other pixel has a prediction:

* first row (y = 0, x > 0): ``P = v(x-1, 0)``;
* first column (x = 0, y > 0): ``P = v(0, y-1)``;
* elsewhere: ``P = floor((v(x-1, y) + v(x, y-1)) / 2)``, computed without overflow.

The residual is ``r = (v - P) mod 2^n`` and is zigzagged as a signed n-bit number s (``s = r - 2^n`` when
``r >= 2^(n-1)``): ``z = 2s`` for ``s >= 0`` and ``z = -2s - 1`` otherwise, so z also fits in n bits. In hardware
this is ``z = {r[n-2:0], 1'b0} ^ {n{r[n-1]}}``.

The decoder undoes the zigzag with ``r = (z >> 1) ^ -(z & 1)`` modulo 2^n and rebuilds an interior pixel as
``v = ((L + A + 2r) >> 1) mod 2^n``, which equals ``(P + r) mod 2^n``. Edge pixels are ``(P + r) mod 2^n``.

The width w of a channel in a tile is the smallest w (0 to n) with ``z < 2^w`` for all fifteen residuals of that
channel. It is coded in a width code of 4 bits, or 5 bits in RGBA16F. A width code greater than n never occurs in
a record that the encoder writes.

Tile records
------------

A tile record is a bit stream. Bit i of the stream is bit (i mod 8) of record byte (i div 8), and every field is
written least significant bit first. With C coded channels, the stream holds, in this order:

#. the C width codes, channel 0 first;
#. the C bases, channel 0 first, each n bits wide;
#. for channel 0, then channel 1 and so on, the fifteen zigzagged residuals of pixels 1 to 15 in raster order,
   each w bits of that channel wide;
#. zero bits up to the next byte boundary.

The coded length L is the number of bytes of this stream. When L is T or more, the tile is stored raw. Its record
is then the T client bytes of the tile, unchanged, and its length L is T. A Y10 or UV10 tile is also stored raw
when any of its 16-bit words has a nonzero bit in 5:0, whatever its coded length, because the coded record carries
bits 15:6 only. A coded record is therefore never longer than T - 1 bytes, and a record of T bytes is always raw.

.. list-table:: Record length limits in bytes
   :header-rows: 1

   * - coding format
     - shortest coded record
     - longest coded record
     - T (raw)
   * - R8
     - 2
     - 15
     - 16
   * - RG8
     - 3
     - 30
     - 32
   * - RGB565
     - 4
     - 31
     - 32
   * - RGBA8
     - 7
     - 63
     - 64
   * - RGB10A2
     - 7
     - 63
     - 64
   * - RGBA16F
     - 11
     - 127
     - 128
   * - Y10
     - 2
     - 21
     - 32
   * - UV10
     - 4
     - 41
     - 64

Y10 and UV10 never reach T by their coded length, so their raw records come from the low-bit rule alone.

Body slot
---------

The body slot of an SB is made of two or three regions of S bytes, as ``SURF_CFG.tile_elim`` of the surface
selects. A header names the regions that hold the SB's live records. Every commit writes its records into bytes
that the header in memory does not make live, and the header is written last, so the old image stays whole until
the new header lands. With c the client offset of the SB:

.. list-table:: Body slot layouts
   :header-rows: 1

   * - tile_elim
     - layout
     - slot address
     - region r
     - body buffer
   * - 0
     - two-region
     - ``body_base + 2*c``
     - ``slot + r*S``, r = 0 or 1 (half 0 and half 1)
     - ``2*4096*pages``
   * - 1
     - three-region
     - ``body_base + 3*c``
     - ``slot + r*S``, r = 0 to 2
     - ``3*4096*pages``

For a single-plane surface the slot is at ``body_base + 2*S*k`` or ``body_base + 3*S*k``.

A surface with ``SURF_CFG.compact`` set has no body slot and keeps its bodies in the page pool (see "Compacted
layout"). On such a surface tile_elim has no effect. Wherever this document speaks of the surface's tile_elim, it
means the effective bit ``tile_elim && !compact``, so a compacted surface behaves as if tile_elim were clear.

Two-region layout
~~~~~~~~~~~~~~~~~

The header names the live half. Tile records are packed back to back in tile order from byte 0 of the live half,
with no gap, and the length field of tile t is its record length. A length of exactly T means raw. The body is
``ceil(sum(len) / 32)`` beats of 32 bytes, written and fetched as one burst, and the bytes after the last record up
to the end of the last beat are zero. A solid SB has no body.

Three-region layout
~~~~~~~~~~~~~~~~~~~

Every tile has a fixed reservation while the layout lasts. The length field of tile t is its reservation R_t (1
to T), and tile t owns the bytes ``[O_t, O_t + R_t)`` of every region, where ``O_t`` is the sum of ``R_u`` for
``u < t``. The header names a base region b (0 to 2) and holds a 16-bit delta mask. Tile t is live in b when its
delta bit is 0 and in the next region ``(b+1) mod 3`` when it is 1. The third region ``(b+2) mod 3`` holds no live
byte.

The record of tile t starts at ``O_t`` of the region that holds it. When its bit in the header's raw mask is set,
the record is the T client bytes of the tile and R_t is T. Otherwise it is a coded record of L_t bytes with
``L_t <= R_t``, and the bytes from ``O_t + L_t`` to ``O_t + R_t`` are padding. The block writes the padding as
zero, and a decoder ignores it. A coded record can lie in a reservation of T bytes, so in this layout only the raw
bit marks a raw tile.

A full commit writes the records packed in the two-region way into the free region ``(b+2) mod 3``, with
``R_t = L_t``, a zero delta mask and the written region as the new base. Such a body is one burst of
``ceil(sum(R) / 32)`` beats. A partial commit rewrites only the tiles whose signature changed (see "Rewriting tiles
in place" below), so the body can be spread over the base and the next region.

The body of a three-region header is read in runs, a run being a maximal group of consecutive tiles with equal delta
bits. Each run is one burst from its region, over the beats ``floor(O_first / 32)`` to ``ceil(O_end / 32) - 1``,
where ``O_first`` is the offset of its first tile and ``O_end`` the offset of the tile after its last (``sum(R)``
after tile 15). Runs are read in tile order and run k supplies the bytes ``[O_first, O_end)`` only. Neighbouring runs
can read the same beat, each keeping its own bytes, so the runs of an SB can read more than ``S/32`` beats in all,
although each run reads at most ``S/32``. For example, an RGBA16F SB whose tile 0 is coded in 101 bytes and whose
other tiles are raw reads 67 beats with the delta mask 0xF0F0 (four runs) and 79 beats with the mask 0x5555
(sixteen runs).

Rewriting tiles in place
~~~~~~~~~~~~~~~~~~~~~~~~

A partial commit keeps every reservation and writes, in this order:

#. one burst per changed tile, in increasing tile order, into the region of {b, (b+1) mod 3} that does not hold
   the tile (the next region when its delta bit is 0, the base when it is 1). The burst starts at
   ``region + 32*floor(O_t / 32)`` and is ``ceil((O_t + R_t) / 32) - floor(O_t / 32)`` beats long. It carries the
   new record at ``O_t`` and zeros up to ``O_t + R_t``, and its byte strobes are set on ``[O_t, O_t + R_t)`` and
   on no other byte. Two tiles never share a burst;
#. one signature burst that covers the signature beats holding a changed word (beat 0 holds tiles 0 to 7, beat 1
   tiles 8 to 15), with byte strobes on the words of the changed tiles only. It is two beats at the signature
   slot when both beats hold a changed word, otherwise the one beat that does;
#. the header, which keeps the lengths, the base region and the unchanged tiles' raw bits, toggles the delta bit
   of every changed tile, sets the raw bit of a changed tile when its new record is raw and clears it otherwise,
   and carries the digest of the sixteen new signatures.

No other tile owns a byte in ``[O_t, O_t + R_t)``, so the bursts touch no live byte of the old header. The new
record of a changed tile must fit, that is ``L_t <= R_t`` for a coded record and ``R_t = T`` for a raw one. A coded
record written into a reservation of T bytes is padded and has its raw bit clear.

Compacted layout
----------------

A compacted surface stores the body of each SB in a block taken from one pool of 4 KB pages. The pool starts at
the 4 KB aligned address ``POOL_BASE`` and holds ``POOL_PAGES`` pages. Software carves every page into blocks of
one class and hands them to the block through one free ring per class. The surface's footprint is then its
headers, its signatures and the blocks its live headers name.

.. list-table:: Block classes
   :header-rows: 1

   * - class
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - beats
     - 2
     - 4
     - 6
     - 8
     - 12
     - 16
     - 24
     - 32
     - 48
     - 64
   * - bytes
     - 64
     - 128
     - 192
     - 256
     - 384
     - 512
     - 768
     - 1024
     - 1536
     - 2048

A block is named by its class c and its offset o from ``POOL_BASE`` in 32-byte units. It covers the bytes from
``POOL_BASE + 32*o`` up to ``POOL_BASE + 32*(o + beats(c))``. A block is good when all of these hold:

* c is at most 9;
* it lies inside one 4 KB page, that is ``(o mod 128) + beats(c) <= 128``;
* it ends inside the pool, that is ``o + beats(c) <= 128 * POOL_PAGES``.

Blocks
~~~~~~

A compressed SB of ``B = ceil(sum(L) / 32)`` body beats belongs to the smallest class of at least B beats. Each
commit of a compressed SB takes a new block of that class, or of the smallest larger class that has a free block
when that class has none. The records are packed as in the two-region layout, back to back in tile order from byte
0 of the block, and a length of exactly T means raw. The body is one burst of exactly B beats at the block's
address, and the bytes after the last record up to the end of beat B are zero. The bytes of the block after beat B
are neither written nor read. Because no block crosses a 4 KB boundary, the burst never does either. A solid SB
has no body and takes no block.

A commit never writes into the block that the header in memory names. The old block returns to its ring only after
the new header has landed, so the old image stays whole until then, as in the other layouts.

Free rings
~~~~~~~~~~

Class c has a free ring of 2^n entries of 4 bytes at a 32-byte aligned ring base, with n from 3 to 20
(``RING_SIZE``). Entry i lies at ``ring base + 4*i``. An entry is a little-endian word whose bits 27:0 hold a block
offset in 32-byte units. Bits 31:28 are written as zero by the block and ignored when read. The class of the
block is the class of the ring.

.. list-table:: Ring entry
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 27:0
     - offset
     - block offset from ``POOL_BASE`` in 32-byte units
   * - 31:28
     - zero
     - written as zero, ignored

The head and tail pointers count modulo ``2^(n+1)``. A pointer p addresses entry ``p mod 2^n``. The entries from
head up to, but not including, tail hold the free blocks of the class, ``(tail - head) mod 2^(n+1)`` of them and at
most 2^n. The ring is empty when head equals tail. The block takes free blocks at head and writes freed blocks from
tail on. A new ring that holds 2^n blocks is programmed with head 0 and tail 2^n. An entry whose block is not good
under the active ``POOL_PAGES`` is a bad entry. The block discards it as described in "Interface specification",
section "Page pool".

Signatures
----------

The signature slot of the SB with header index j is the 64 bytes at ``sig_base + 64*j``. Word t (bytes 4t to 4t+3)
is the CRC-32 of the T client bytes of tile t, in address order. CRC-32 is the one of zlib: reflected polynomial
0xEDB88320, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF. The signature digest is the CRC-32 of the 64 signature
bytes.

Header
------

The header of the SB with header index j is the 32 bytes at ``hdr_base + 32*j``.

.. list-table:: Header fields
   :header-rows: 1

   * - bits
     - bytes
     - field
     - meaning
   * - 1:0
     - 0
     - mode
     - 0 solid, 1 compressed, 2 and 3 reserved
   * - 4:2
     - 0
     - format
     - surface format code of the surface that wrote it (6 or 7 for both planes of a video surface)
   * - 5
     - 0
     - sig_valid
     - signatures were written with this header
   * - 6
     - 0
     - region[0]
     - bit 0 of the region field: the live half (two-region layout) or the base region (three-region layout)
   * - 7
     - 0
     - plane
     - 1 for an SB of the UV plane, 0 for the Y plane and for single-plane surfaces
   * - 15:8
     - 1
     - epoch
     - descriptor epoch of the surface that wrote it
   * - 143:16
     - 2 to 17
     - len
     - compressed: length (two-region) or reservation (three-region) in bytes of tile t in byte 2 + t; solid:
       digest in bytes 2 to 5, bytes 6 to 17 zero
   * - 207:144
     - 18 to 25
     - colour
     - solid: the bytes of the SB's pixel, zero above the pixel size; compressed: digest in bytes 18 to 21,
       delta mask in bytes 22 and 23, raw mask in bytes 24 and 25 (bit t for tile t); compacted compressed:
       digest in bytes 18 to 21, block in bytes 22 to 25
   * - 235:208
     - 26 to 29
     - body_page
     - bits 39:12 of the body base of the surface that wrote it, less twice (two-region) or three times
       (three-region) the plane offset in pages, modulo 2^28, for an SB of the UV plane; bits 39:12 of
       ``POOL_BASE`` in a compacted header
   * - 236
     - 29
     - region[1]
     - bit 1 of the region field
   * - 237
     - 29
     - layout
     - 1 for the three-region layout, the surface's tile_elim when written
   * - 238
     - 29
     - compacted
     - 1 for the compacted layout, the surface's compact when written
   * - 239
     - 29
     - reserved
     - written as zero, ignored
   * - 255:240
     - 30 to 31
     - check
     - check code

The check code is the CRC-16 with polynomial 0x1021, initial value 0 and no reflection or final XOR, over header
bytes 0 to 29 in order, each byte most significant bit first (the XMODEM variant, as Python's
``binascii.crc_hqx(data, 0)`` computes it). An all-zero header is therefore valid. It reads as a solid SB of zero
bytes in every format, so a zero-filled header buffer is a cleared surface.

The region field is bits {236, 6}. A two-region header has the layout bit clear, region 0 or 1, and a delta and a
raw mask of zero. Its raw mask is never read, so length T keeps meaning raw and every header of the two-region
layout reads the same whatever bytes 24 and 25 hold. A three-region header has the layout bit set, region 0 to 2,
and the masks of "Three-region layout" above.

A compacted header has the compacted bit set, the layout bit clear, region 0 and the page of ``POOL_BASE`` in
body_page. A compacted compressed header has no delta or raw mask. Its bytes 22 to 25 hold the little-endian word
of its block, and length T means raw as in the two-region layout.

.. list-table:: Block word, bytes 22 to 25 of a compacted compressed header
   :header-rows: 1

   * - bits
     - field
   * - 27:0
     - block offset from ``POOL_BASE`` in 32-byte units
   * - 31:28
     - block class

A compacted solid header is a solid header with the compacted bit set. It names no block.

A solid SB is one whose 256 pixels have identical bytes, the low bits of Y10 and UV10 words included. Its header
has mode solid and the pixel in colour (as many bytes as the solid pixel bytes of its plane), and no body is
written. The region field of a solid header is the half or region that a full commit would have written, and its
layout bit is the surface's tile_elim. On a compacted surface the region field of a solid header is 0 and its
compacted bit is set.

Poisoned header
~~~~~~~~~~~~~~~

The poisoned header is 30 zero bytes followed by 0xFF in bytes 30 and 31, that is the all-zero header with its
check code inverted (0xFFFF instead of 0x0000). The block writes it in place of the old header before it overwrites
a body half or region that may be live, when it could not read the old header (see "Interface specification",
section "Errors"). It fails its check code, so it is fault 1 of the list below, and it names no live byte. An SB
whose header is poisoned reads as an error until a later commit of the SB writes a good header, and that commit
puts its body into half or region 0 and is never eliminated. The poisoned header is never written on a compacted
surface, because a new body goes into a block that no header in memory names.

Header faults
-------------

A header read for a display read or for a merge is faulty when any of the following holds, and only then:

#. the check code differs from the CRC-16 of bytes 0 to 29;
#. mode is 2 or 3;
#. mode is compressed, and format differs from the format of the surface's active descriptor, the plane bit
   differs from the plane of the SB, the layout bit differs from the surface's tile_elim, or the compacted bit
   differs from the surface's compact;
#. mode is compressed and a tile length is 0 or greater than T of the SB's plane;
#. the region field is 3, or it is 2 and the surface's tile_elim is clear (in either mode);
#. mode is compressed, tile_elim is clear, the compacted bit is clear and the delta mask is not zero;
#. mode is compressed, tile_elim is set and a tile whose length is not T has its raw bit set;
#. mode is compressed, the compacted bit is set, and the block is not good under the active ``POOL_PAGES`` (class
   above 9, across a 4 KB boundary or past the end of the pool, see "Compacted layout"), its class has fewer beats
   than ``ceil(sum(L) / 32)``, body_page is not the page of the active ``POOL_BASE``, or the region field is not 0.

The poisoned header is faulty by rule 1 only. Rules 3 to 8 use the effective tile_elim of "Body slot", and rule 8
uses the active pool registers.

Reserved bit 239, sig_valid and epoch never make a header faulty, and body_page does so only in a compacted
compressed header (rule 8). Neither do the plane, layout or compacted bit of a solid header, or the raw mask of a
two-region one. Headers of single-plane surfaces carry a zero plane bit, so a compressed header with bit 7 set is
faulty for them by rule 3. Any delta mask is legal in the three-region layout, sixteen runs included.

Every header that release 1.2 wrote has bit 238 clear, so on a surface with compact clear it is good or faulty
exactly as before. A solid header of release 1.2 whose region field is 0 or 1 is good on a compacted surface as
well, and names no block. A body that disagrees with a good header (a width code above n, or records that do not
fill their lengths) decodes to unspecified bytes with an OKAY response, and never hangs the block.
