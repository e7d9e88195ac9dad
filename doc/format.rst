Compressed surface format
=========================

A surface is compressed in superblocks (SBs) of 16 tiles of 4x4 pixels. Each SB is stored as a 32-byte header, a
body slot and 64 bytes of signatures, in three separate buffers. A video surface holds two planes, luma (Y) and
interleaved chroma (UV), and each plane is cut into SBs of its own. This document fixes every bit of those three
buffers. Byte order is little-endian throughout, and bit 0 is the least significant bit of a byte or field.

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
is then the T client bytes of the tile, unchanged, and its length field is T. A Y10 or UV10 tile is also stored raw
when any of its 16-bit words has a nonzero bit in 5:0, whatever its L, because the coded record carries bits 15:6
only. A length field of exactly T therefore always means raw, and a coded record is never longer than T - 1 bytes.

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

Each SB owns a body slot of 2S bytes at ``body_base + 2*c`` for the client offset c of the SB, which is
``body_base + 2*S*k`` for a single-plane surface. The slot is made of half 0 and half 1 of S bytes each, and the
header names the live half. The body buffer of any surface is therefore ``2*4096*pages`` bytes. Tile records are
packed back to back in tile order from byte 0 of the live half, with no gap. The body is ``ceil(sum(len) / 32)``
beats of 32 bytes, written and fetched as one burst, and the bytes after the last record up to the end of the last
beat are zero. A solid SB has no body.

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
     - half
     - live body half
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
     - compressed: length in bytes of tile t in byte 2 + t; solid: digest in bytes 2 to 5, bytes 6 to 17 zero
   * - 207:144
     - 18 to 25
     - colour
     - solid: the bytes of the SB's pixel, zero above the pixel size; compressed: digest in bytes 18 to 21,
       bytes 22 to 25 zero
   * - 235:208
     - 26 to 29
     - body_page
     - bits 39:12 of the body base of the surface that wrote it, less twice the plane offset in pages (modulo
       2^28) for an SB of the UV plane
   * - 239:236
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

A solid SB is one whose 256 pixels have identical bytes, the low bits of Y10 and UV10 words included. Its header
has mode solid and the pixel in colour (as many bytes as the solid pixel bytes of its plane), and no body is
written. The half field of a solid header is the half that the commit would have written.

Poisoned header
~~~~~~~~~~~~~~~

The poisoned header is 30 zero bytes followed by 0xFF in bytes 30 and 31, that is the all-zero header with its
check code inverted (0xFFFF instead of 0x0000). The block writes it in place of the old header before it overwrites
a body half that may be live, when it could not read the old header (see "Interface specification", section
"Errors"). It fails its check code, so it is fault 1 of the list below, and it names no live half. An SB whose
header is poisoned reads as an error until a later commit of the SB writes a good header, and that commit puts its
body into half 0 and is never eliminated.

Header faults
-------------

A header read for a display read or for a merge is faulty when any of the following holds, and only then:

#. the check code differs from the CRC-16 of bytes 0 to 29;
#. mode is 2 or 3;
#. mode is compressed, and format differs from the format of the surface's active descriptor or the plane bit
   differs from the plane of the SB;
#. mode is compressed and a tile length is 0 or greater than T of the SB's plane.

The poisoned header is faulty by rule 1 only.

Reserved bits, sig_valid, epoch and body_page never make a header faulty, and neither does the plane bit of a solid
header. Headers of single-plane surfaces carry a zero plane bit, so a compressed header with bit 7 set is faulty for
them by rule 3. A body that disagrees with a good header (a width code above n, or records that do not fill their
lengths) decodes to unspecified bytes with an OKAY response, and never hangs the block.
