import binascii
import shutil
import subprocess
import zlib
from dataclasses import dataclass, field, replace

import numpy as np

# FORMATS


@dataclass(frozen=True)
class Format:
    code: int
    name: str
    bpp: int
    widths: tuple  # coded channel widths n
    rgb_bits: int  # N of YCoCg-R, 0 when not transformed
    code_bits: int  # width code size

    @property
    def sb_bytes(self):
        return 256 * self.bpp

    @property
    def tile_bytes(self):
        return 16 * self.bpp

    @property
    def fixed_bits(self):
        return len(self.widths) * self.code_bits + sum(self.widths)


FORMATS = (
    Format(0, "R8", 1, (8,), 0, 4),
    Format(1, "RG8", 2, (8, 8), 0, 4),
    Format(2, "RGB565", 2, (6, 7, 7), 6, 4),
    Format(3, "RGBA8", 4, (8, 9, 9, 8), 8, 4),
    Format(4, "RGB10A2", 4, (10, 11, 11, 2), 10, 4),
    Format(5, "RGBA16F", 8, (16, 17, 17, 16), 16, 5),
    Format(6, "Y10", 2, (10,), 0, 4),
    Format(7, "UV10", 4, (10, 10), 0, 4),
)
BY_NAME = {f.name: f for f in FORMATS}
CODE_Y10 = 6
CODE_UV10 = 7

# Surface formats share codes 0 to 5 with the coding formats. Codes 6 and 7 are video surfaces, whose Y and UV
# planes are coded in the formats that sb_code() picks.
FMT_YUV420_8 = 6
FMT_YUV420_10 = 7
SURFACE_NAMES = ("R8", "RG8", "RGB565", "RGBA8", "RGB10A2", "RGBA16F", "YUV420_8", "YUV420_10")
PLANE_CODES = {FMT_YUV420_8: (0, 1), FMT_YUV420_10: (CODE_Y10, CODE_UV10)}
LOW_BITS = 0x3F

MODE_SOLID = 0
MODE_COMPRESSED = 1

IRQ_RD_HDR_ERR = 0x01
IRQ_MERGE_HDR_ERR = 0x02
IRQ_MST_WR_ERR = 0x04
IRQ_MST_RD_ERR = 0x08
IRQ_ILLEGAL = 0x10
IRQ_FRAME_DONE = 0x20
IRQ_POOL_EMPTY = 0x40
IRQ_POOL_ERR = 0x80

BEAT = 32
SAVED_MASK = (1 << 48) - 1
ELIM_MASK = (1 << 32) - 1
HEADER_BYTES = 32
POISONED_HEADER = bytes(30) + b"\xff\xff"  # the all-zero header with its check code inverted
SIG_BYTES = 64


def fmt_of(value):
    """Coding format from a code, a name or a Format."""
    if isinstance(value, Format):
        return value
    if isinstance(value, str):
        return BY_NAME[value]
    return FORMATS[value]


def surface_code(value):
    """Surface format code from a code, a surface name or a single-plane coding Format."""
    if isinstance(value, Format):
        if value.code in PLANE_CODES:
            raise ValueError(f"{value.name} is a coding format, not a surface format")
        return value.code
    if isinstance(value, str):
        return SURFACE_NAMES.index(value)
    if not 0 <= value < len(SURFACE_NAMES):
        raise ValueError(f"surface format {value} is out of range")
    return int(value)


def is_video(fmt):
    return surface_code(fmt) in PLANE_CODES


def sb_code(fmt, plane=0):
    """Coding format of one plane of a surface format."""
    fmt = surface_code(fmt)
    if fmt in PLANE_CODES:
        return FORMATS[PLANE_CODES[fmt][plane]]
    if plane:
        raise ValueError(f"{SURFACE_NAMES[fmt]} has no plane {plane}")
    return FORMATS[fmt]


def raster_to_block_linear(frame):
    """(H, W, bpp) raster pixels to the client layout of SBs, tiles and pixels."""
    height, width, bpp = frame.shape
    blocks = frame.reshape(height // 16, 4, 4, width // 16, 4, 4, bpp)
    return np.ascontiguousarray(blocks.transpose(0, 3, 1, 4, 2, 5, 6)).reshape(-1)


def block_linear_to_raster(data, height, width, bpp):
    blocks = np.frombuffer(bytes(data), np.uint8).reshape(height // 16, width // 16, 4, 4, 4, 4, bpp)
    return np.ascontiguousarray(blocks.transpose(0, 2, 4, 1, 3, 5, 6)).reshape(height, width, bpp)


# ENCODER


def fp16_to_ordered(half):
    half = np.asarray(half, np.int64)
    return np.where(half & 0x8000, ~half & 0xFFFF, half | 0x8000)


def ycocg_forward(red, green, blue, n):
    co = red - blue
    t = blue + (co >> 1)
    cg = green - t
    y = t + (cg >> 1)
    mask = (1 << (n + 1)) - 1
    return y, co & mask, cg & mask


def unpack_channels(fmt, tiles):
    """Client bytes (..., T) to coded channel values (..., 16, C)."""
    fmt = fmt_of(fmt)
    tiles = np.asarray(tiles, np.uint8)
    px = tiles.reshape(*tiles.shape[:-1], 16, fmt.bpp).astype(np.int64)
    if fmt.code == 0:
        channels = [px[..., 0]]
    elif fmt.code == 1:
        channels = [px[..., 0], px[..., 1]]
    elif fmt.code == 2:
        word = px[..., 0] | px[..., 1] << 8
        red, green, blue = (word >> 11) << 1, (word >> 5) & 0x3F, (word & 0x1F) << 1
        channels = list(ycocg_forward(red, green, blue, 6))
    elif fmt.code == 3:
        channels = list(ycocg_forward(px[..., 0], px[..., 1], px[..., 2], 8)) + [px[..., 3]]
    elif fmt.code == 4:
        word = px[..., 0] | px[..., 1] << 8 | px[..., 2] << 16 | px[..., 3] << 24
        red, green, blue = word & 0x3FF, (word >> 10) & 0x3FF, (word >> 20) & 0x3FF
        channels = list(ycocg_forward(red, green, blue, 10)) + [word >> 30]
    elif fmt.code in (CODE_Y10, CODE_UV10):
        channels = [(px[..., 2 * c] | px[..., 2 * c + 1] << 8) >> 6 for c in range(len(fmt.widths))]
    else:
        mapped = fp16_to_ordered(px[..., 0::2] | px[..., 1::2] << 8)
        channels = list(ycocg_forward(mapped[..., 0], mapped[..., 1], mapped[..., 2], 16)) + [mapped[..., 3]]
    return np.stack(channels, axis=-1)


def zigzag(r, n):
    signed = np.where(r >= 1 << (n - 1), r - (1 << n), r)
    return np.where(signed >= 0, 2 * signed, -2 * signed - 1)


def residuals(values, n):
    """One channel (..., 16) to the fifteen zigzagged residuals (..., 15)."""
    v = values.reshape(*values.shape[:-1], 4, 4)
    prediction = np.zeros_like(v)
    prediction[..., 0, 1:] = v[..., 0, :-1]
    prediction[..., 1:, 0] = v[..., :-1, 0]
    prediction[..., 1:, 1:] = (v[..., 1:, :-1] + v[..., :-1, 1:]) >> 1
    r = (v - prediction) & ((1 << n) - 1)
    return zigzag(r, n).reshape(*values.shape[:-1], 16)[..., 1:]


def bit_length(values):
    values = np.asarray(values, np.int64)
    return (values[..., None] >= (1 << np.arange(20, dtype=np.int64))).sum(-1)


def tile_codes(fmt, tiles):
    """Per tile: channel values, zigzagged residuals and widths, each with a channel axis last."""
    fmt = fmt_of(fmt)
    values = unpack_channels(fmt, tiles)
    z = np.stack([residuals(values[..., c], n) for c, n in enumerate(fmt.widths)], axis=-1)
    return values, z, bit_length(z.max(axis=-2))


def low_bits(fmt, tiles):
    """Per tile, whether a Y10 or UV10 word has a nonzero bit in 5:0, which forces the raw escape."""
    fmt = fmt_of(fmt)
    tiles = np.asarray(tiles, np.uint8)
    if fmt.code not in (CODE_Y10, CODE_UV10):
        return np.zeros(tiles.shape[:-1], bool)
    return (tiles[..., 0::2] & LOW_BITS).any(axis=-1)


def coded_length(fmt, tiles):
    """Coded record length L in bytes, before the raw escape."""
    fmt = fmt_of(fmt)
    widths = tile_codes(fmt, tiles)[2]
    return (fmt.fixed_bits + 15 * widths.sum(-1) + 7) // 8


def encode_tiles(fmt, tiles):
    """Tile records of (N, T) client bytes, raw where L >= T or where a low bit is set."""
    fmt = fmt_of(fmt)
    tiles = np.asarray(tiles, np.uint8).reshape(-1, fmt.tile_bytes)
    values, z, widths = tile_codes(fmt, tiles)
    forced = low_bits(fmt, tiles)
    records = []
    for i in range(len(tiles)):
        stream = 0
        pos = 0
        for w in widths[i]:
            stream |= int(w) << pos
            pos += fmt.code_bits
        for c, n in enumerate(fmt.widths):
            stream |= int(values[i, 0, c]) << pos
            pos += n
        for c in range(len(fmt.widths)):
            w = int(widths[i, c])
            for residual in z[i, :, c]:
                stream |= int(residual) << pos
                pos += w
        length = (pos + 7) // 8
        if length >= fmt.tile_bytes or forced[i]:
            records.append(tiles[i].tobytes())
        else:
            records.append(stream.to_bytes(length, "little"))
    return records


@dataclass
class SbCode:
    mode: int
    lens: tuple = (0,) * 16
    colour: int = 0
    body: bytes = b""

    @property
    def body_beats(self):
        return len(self.body) // BEAT


def encode_sb(fmt, data):
    fmt = fmt_of(fmt)
    data = np.frombuffer(bytes(data), np.uint8)
    pixels = data.reshape(256, fmt.bpp)
    if (pixels == pixels[0]).all():
        return SbCode(MODE_SOLID, colour=int.from_bytes(pixels[0].tobytes(), "little"))
    records = encode_tiles(fmt, data.reshape(16, fmt.tile_bytes))
    body = b"".join(records)
    body += bytes(-len(body) % BEAT)
    return SbCode(MODE_COMPRESSED, tuple(len(r) for r in records), 0, body)


# DECODER


def ordered_to_fp16(mapped):
    mapped = np.asarray(mapped, np.int64)
    return np.where(mapped & 0x8000, mapped & 0x7FFF, ~mapped & 0xFFFF)


def to_signed(pattern, bits):
    return np.where(pattern >= 1 << (bits - 1), pattern - (1 << bits), pattern)


def ycocg_inverse(y, co, cg, n):
    co = to_signed(co, n + 1)
    cg = to_signed(cg, n + 1)
    t = y - (cg >> 1)
    green = cg + t
    blue = t - (co >> 1)
    red = blue + co
    mask = (1 << n) - 1
    return red & mask, green & mask, blue & mask


def pack_channels(fmt, channels):
    """Coded channel values (N, 16, C) back to client bytes (N, T)."""
    fmt = fmt_of(fmt)
    ch = [channels[..., c] for c in range(len(fmt.widths))]
    if fmt.code == 0:
        parts = [ch[0]]
    elif fmt.code == 1:
        parts = ch
    elif fmt.code == 2:
        red, green, blue = ycocg_inverse(*ch, 6)
        word = (blue >> 1) | green << 5 | (red >> 1) << 11
        parts = [word & 0xFF, word >> 8]
    elif fmt.code == 3:
        parts = list(ycocg_inverse(*ch[:3], 8)) + [ch[3]]
    elif fmt.code == 4:
        red, green, blue = ycocg_inverse(*ch[:3], 10)
        word = red | green << 10 | blue << 20 | (ch[3] & 3) << 30
        parts = [(word >> shift) & 0xFF for shift in (0, 8, 16, 24)]
    elif fmt.code in (CODE_Y10, CODE_UV10):
        words = [(x & 0x3FF) << 6 for x in ch]
        parts = [p for word in words for p in (word & 0xFF, word >> 8)]
    else:
        halves = [ordered_to_fp16(x) for x in list(ycocg_inverse(*ch[:3], 16)) + [ch[3]]]
        parts = [p for h in halves for p in (h & 0xFF, h >> 8)]
    return np.stack(parts, axis=-1).astype(np.uint8).reshape(len(channels), fmt.tile_bytes)


def parse_record(fmt, record):
    """Bases (C,) and zigzagged residuals (15, C) of one coded record."""
    fmt = fmt_of(fmt)
    stream = int.from_bytes(record, "little")
    count = len(fmt.widths)
    widths = [(stream >> (c * fmt.code_bits)) & ((1 << fmt.code_bits) - 1) for c in range(count)]
    pos = count * fmt.code_bits
    bases = []
    for n in fmt.widths:
        bases.append((stream >> pos) & ((1 << n) - 1))
        pos += n
    z = np.zeros((15, count), np.int64)
    for c, w in enumerate(widths):
        field_mask = (1 << w) - 1
        for i in range(15):
            z[i, c] = (stream >> pos) & field_mask
            pos += w
    return np.array(bases, np.int64), z


def rebuild(bases, z, n):
    """Inverse prediction of one channel over N tiles, carry-save form inside the tile."""
    mask = (1 << n) - 1
    r = ((z >> 1) ^ -(z & 1)) & mask
    v = np.zeros((len(bases), 16), np.int64)
    v[:, 0] = bases & mask
    for p in range(1, 16):
        x, y = p % 4, p // 4
        if y == 0:
            v[:, p] = (v[:, p - 1] + r[:, p - 1]) & mask
        elif x == 0:
            v[:, p] = (v[:, p - 4] + r[:, p - 1]) & mask
        else:
            v[:, p] = ((v[:, p - 1] + v[:, p - 4] + 2 * r[:, p - 1]) >> 1) & mask
    return v


def decode_body(fmt, lens, body, raw=None):
    """Decode records packed at their length offsets. raw is the raw mask of a three-region header; without it a
    length of T means raw. A coded record may be shorter than its length, and the bytes after it are ignored."""
    fmt = fmt_of(fmt)
    size = fmt.tile_bytes
    body = bytes(body) + bytes(max(0, sum(lens) - len(body)))
    out = np.zeros((16, size), np.uint8)
    coded = []
    offset = 0
    for t, length in enumerate(lens):
        record = body[offset:offset + length]
        offset += length
        if (length == size) if raw is None else (raw >> t & 1):
            out[t] = np.frombuffer(record[:size].ljust(size, b"\0"), np.uint8)
        else:
            coded.append((t, *parse_record(fmt, record)))
    if coded:
        index = [t for t, _, _ in coded]
        bases = np.stack([b for _, b, _ in coded])
        z = np.stack([r for _, _, r in coded])
        channels = np.stack([rebuild(bases[:, c], z[:, :, c], n) for c, n in enumerate(fmt.widths)], axis=-1)
        out[index] = pack_channels(fmt, channels)
    return out.tobytes()


def decode_solid(fmt, colour):
    fmt = fmt_of(fmt)
    return colour.to_bytes(8, "little")[:fmt.bpp] * 256


# SIGNATURES


def tile_crcs(fmt, data):
    size = fmt_of(fmt).tile_bytes
    return [zlib.crc32(bytes(data[t * size:(t + 1) * size])) for t in range(16)]


def sig_block(crcs):
    return b"".join(c.to_bytes(4, "little") for c in crcs)


def digest(block):
    return zlib.crc32(bytes(block))


# HEADER


@dataclass
class Header:
    mode: int = MODE_SOLID
    format: int = 0
    sig_valid: int = 0
    half: int = 0  # region bit 0, the live half of a two-region header
    epoch: int = 0
    lens: tuple = (0,) * 16  # lengths, or reservations in the three-region layout
    colour: int = 0
    digest: int = 0
    body_page: int = 0
    reserved: int = 0  # bits 239:238 in bits 1:0, bit 238 being the compacted bit
    check: int = 0
    plane: int = 0  # byte 0 bit 7, set for a UV plane
    region_hi: int = 0  # bit 236, region bit 1
    layout: int = 0  # bit 237, set for the three-region layout
    delta: int = 0  # compressed: tiles live in the region after the base
    raw: int = 0  # compressed: raw tiles of a three-region header
    block: int = 0  # compacted compressed: {class, offset} in bytes 22 to 25

    @property
    def compact(self):
        return self.reserved & 1

    @compact.setter
    def compact(self, value):
        self.reserved = (self.reserved & 2) | (value & 1)

    @property
    def block_class(self):
        return self.block >> 28 & 0xF

    @property
    def block_offset(self):
        return self.block & BLOCK_OFFSET_MASK

    @property
    def region(self):
        return self.half | self.region_hi << 1

    @region.setter
    def region(self, value):
        self.half, self.region_hi = value & 1, value >> 1 & 1


def check_code(raw):
    return binascii.crc_hqx(bytes(raw[:30]), 0)


def build_header(header):
    raw = bytearray(32)
    raw[0] = header.mode | header.format << 2 | header.sig_valid << 5 | header.half << 6 | (header.plane & 1) << 7
    raw[1] = header.epoch & 0xFF
    if header.mode == MODE_SOLID:
        raw[2:6] = header.digest.to_bytes(4, "little")
        raw[18:26] = header.colour.to_bytes(8, "little")
    else:
        raw[2:18] = bytes(header.lens)
        raw[18:22] = header.digest.to_bytes(4, "little")
        if header.compact:
            raw[22:26] = (header.block & 0xFFFFFFFF).to_bytes(4, "little")
        else:
            raw[22:24] = (header.delta & 0xFFFF).to_bytes(2, "little")
            raw[24:26] = (header.raw & 0xFFFF).to_bytes(2, "little")
    page = (header.body_page & 0xFFFFFFF) | (header.region_hi & 1) << 28 | (header.layout & 1) << 29
    page |= (header.reserved & 3) << 30
    raw[26:30] = page.to_bytes(4, "little")
    raw[30:32] = check_code(raw).to_bytes(2, "little")
    return bytes(raw)


def parse_header(raw):
    raw = bytes(raw)
    page = int.from_bytes(raw[26:30], "little")
    header = Header(
        mode=raw[0] & 3,
        format=raw[0] >> 2 & 7,
        sig_valid=raw[0] >> 5 & 1,
        half=raw[0] >> 6 & 1,
        epoch=raw[1],
        body_page=page & 0xFFFFFFF,
        reserved=page >> 30,
        check=int.from_bytes(raw[30:32], "little"),
        plane=raw[0] >> 7,
        region_hi=page >> 28 & 1,
        layout=page >> 29 & 1,
    )
    if header.mode == MODE_SOLID:
        header.digest = int.from_bytes(raw[2:6], "little")
        header.colour = int.from_bytes(raw[18:26], "little")
    else:
        header.lens = tuple(raw[2:18])
        header.digest = int.from_bytes(raw[18:22], "little")
        if header.compact:
            header.block = int.from_bytes(raw[22:26], "little")
        else:
            header.delta = int.from_bytes(raw[22:24], "little")
            header.raw = int.from_bytes(raw[24:26], "little")
    return header


def header_faults(raw, fmt, plane=0, tile_elim=0, compact=0, pool=None):
    """Fault numbers of a header read for a display read or a merge of an SB of surface format fmt, [] when valid.
    tile_elim is the effective tile_elim of the surface (SURF_CFG.tile_elim and not compact), compact its
    SURF_CFG.compact, and pool the active (POOL_BASE page, POOL_PAGES) that a compacted header is checked against."""
    fmt = surface_code(fmt)
    tile = sb_code(fmt, plane).tile_bytes
    header = parse_header(raw)
    compressed = header.mode == MODE_COMPRESSED
    faults = []
    if header.check != check_code(raw):
        faults.append(1)
    if header.mode >= 2:
        faults.append(2)
    if compressed and (header.format != fmt or header.plane != plane or header.layout != tile_elim
                       or header.compact != compact):
        faults.append(3)
    if compressed and any(length == 0 or length > tile for length in header.lens):
        faults.append(4)
    if header.region == 3 or (header.region == 2 and not tile_elim):
        faults.append(5)
    if compressed and not tile_elim and not header.compact and header.delta:
        faults.append(6)
    if compressed and tile_elim and any(header.raw >> t & 1 and length != tile for t, length in enumerate(header.lens)):
        faults.append(7)
    if compressed and header.compact and compact and compacted_fault(header, pool):
        faults.append(8)
    return faults


def compacted_fault(header, pool):
    """Fault 8 of a compacted compressed header: class, block range, body page and region."""
    base_page, pages = pool
    beats = -(-sum(header.lens) // BEAT)
    return (block_fault(header.block_offset, header.block_class, pages)
            or class_beats(header.block_class) < beats
            or header.body_page != base_page
            or header.region != 0)


# BODY POOL

NUM_CLASSES = 10
CLASS_BEATS = (2, 4, 6, 8, 12, 16, 24, 32, 48, 64)
PAGE_UNITS = 4096 // BEAT
BLOCK_OFFSET_MASK = (1 << 28) - 1
RING_LOG_MIN = 3
RING_LOG_MAX = 20
RING_ENTRY_BYTES = 4
LEAK_MASK = (1 << 32) - 1
CAUSE_EMPTY = 0
CAUSE_OLD = 1

REG_IRQ_STATUS = 0x010
REG_ERR_LOG = 0x018
ERR_LOG_TEXTURE = 1 << 28
ERR_LOG_VALID = 1 << 31
REG_POOL_BASE = 0x028
REG_POOL_PAGES = 0x02C
REG_POOL_LEAK = 0x030
REG_POOL_LOG = 0x034
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL = range(5)


def ring_reg(c, field):
    return 0x600 + 0x20 * c + 4 * field


RING_FIELD_MASKS = (0xFFFFFFE0, 0xFF, 0x1F, 0x1FFFFF, 0x1FFFFF)


def pool_reg_mask(offset):
    """Writable bits of a shadowed pool register, None for any other offset."""
    if offset == REG_POOL_BASE:
        return 0x0FFFFFFF
    if offset == REG_POOL_PAGES:
        return 0x3FFFFF
    if 0x600 <= offset < 0x600 + 0x20 * NUM_CLASSES and (offset & 0x1F) < 4 * len(RING_FIELD_MASKS):
        return RING_FIELD_MASKS[(offset & 0x1F) // 4]
    return None


def class_beats(c):
    return CLASS_BEATS[c] if 0 <= c < NUM_CLASSES else 0


def beats_class(beats):
    """Smallest class of at least the given body beats (1 to 64)."""
    return next(c for c, size in enumerate(CLASS_BEATS) if beats <= size)


def block_fault(offset, c, pages):
    """Class above 9, block across 4 KB or past the end of a pool of the given pages."""
    if not 0 <= c < NUM_CLASSES:
        return True
    size = CLASS_BEATS[c]
    return offset % PAGE_UNITS + size > PAGE_UNITS or offset + size > PAGE_UNITS * pages


def pool_block_addr(base_page, offset):
    return ((base_page << 12) + BEAT * offset) & ((1 << 40) - 1)


def block_word(c, offset):
    return c << 28 | offset & BLOCK_OFFSET_MASK


# BODY REGIONS


def region_next(region):
    return (region + 1) % 3


def region_free(region):
    return (region + 2) % 3


def bits(mask):
    return [t for t in range(16) if mask >> t & 1]


def mask_runs(mask):
    """Runs of equal bits over tiles 0 to 15."""
    return 1 + sum((mask >> t & 1) != (mask >> (t - 1) & 1) for t in range(1, 16))


def tile_offsets(lens):
    """O_t of every tile and the sum of the lengths last."""
    offsets = [0]
    for length in lens:
        offsets.append(offsets[-1] + length)
    return offsets


def span_beats(lo, hi):
    """First beat and beat count of the byte range [lo, hi)."""
    return lo // BEAT, -(-hi // BEAT) - lo // BEAT


@dataclass(frozen=True)
class Run:
    first: int  # first tile
    last: int  # last tile
    delta: int  # delta mask bit of its tiles
    beat: int  # first beat in its region
    beats: int


def body_runs(lens, delta):
    """Body reads of a three-region header: one per run of tiles with equal delta bits, in tile order."""
    offsets = tile_offsets(lens)
    runs = []
    first = 0
    for t in range(1, 17):
        if t == 16 or (delta >> t & 1) != (delta >> first & 1):
            runs.append(Run(first, t - 1, delta >> first & 1, *span_beats(offsets[first], offsets[t])))
            first = t
    return runs


def gather_body(lens, delta, fetch):
    """The body as if packed in one region at offsets O_t. fetch(run) returns the beats that a run reads."""
    offsets = tile_offsets(lens)
    image = bytearray(-(-offsets[16] // BEAT) * BEAT)
    for run in body_runs(lens, delta):
        data = fetch(run)
        assert len(data) == BEAT * run.beats
        lo, hi = offsets[run.first], offsets[run.last + 1]
        image[lo:hi] = data[lo - BEAT * run.beat:hi - BEAT * run.beat]
    return bytes(image)


def tile_burst(offsets, lens, t):
    """First beat and beat count of the burst that rewrites the reservation of tile t."""
    return span_beats(offsets[t], offsets[t] + lens[t])


def partial_beats(lens, changed):
    """Body beats of a partial commit, summed over the bursts of the changed tiles."""
    offsets = tile_offsets(lens)
    return sum(tile_burst(offsets, lens, t)[1] for t in bits(changed))


def partial_refusal(old, new_lens, changed, max_runs=4):
    """Why the changed tiles of a trusted compressed three-region SB cannot be rewritten in place, None when they
    can: "unchanged", "no_fit", "runs" or "beats"."""
    if not changed:
        return "unchanged"
    if any(new_lens[t] > old.lens[t] for t in bits(changed)):
        return "no_fit"
    if mask_runs(old.delta ^ changed) > max_runs:
        return "runs"
    if partial_beats(old.lens, changed) >= -(-sum(new_lens) // BEAT):
        return "beats"
    return None


def three_region_body(fmt, data, delta=0, reserve=None, pad=0, fill=0):
    """An SB laid out by hand in a three-region slot, for crafted images.

    Tile t is placed at O_t of the base region (delta bit 0) or of the next one (bit 1). reserve gives the
    reservations R_t, by default the record lengths. A coded record shorter than R_t is padded with the byte pad,
    also when R_t is T, and keeps its raw bit clear. fill is the byte of every region byte outside a live
    reservation. Returns the reservations, the raw mask and the images of the base and next regions.
    """
    fmt = fmt_of(fmt)
    code = encode_sb(fmt, data)
    assert code.mode == MODE_COMPRESSED
    records = encode_tiles(fmt, np.frombuffer(bytes(data), np.uint8).reshape(16, fmt.tile_bytes))
    reserve = tuple(code.lens if reserve is None else reserve)
    offsets = tile_offsets(reserve)
    assert offsets[16] <= fmt.sb_bytes
    raw = 0
    images = [bytearray([fill]) * fmt.sb_bytes, bytearray([fill]) * fmt.sb_bytes]
    for t, record in enumerate(records):
        assert 0 < len(record) <= reserve[t] <= fmt.tile_bytes
        if len(record) == fmt.tile_bytes:
            raw |= 1 << t
        placed = record + bytes([pad]) * (reserve[t] - len(record))
        images[delta >> t & 1][offsets[t]:offsets[t + 1]] = placed
    return reserve, raw, bytes(images[0]), bytes(images[1])


# MEMORY MAP


@dataclass(frozen=True)
class Descriptor:
    fmt: int  # surface format code
    elim: int
    base: int
    pages: int
    hdr: int
    body: int
    sig: int
    enable: int = 1
    plane: int = 0  # SURF_PLANE, first UV page counted from base
    tile_elim: int = 0  # SURF_CFG bit 5 as written
    compact: int = 0  # SURF_CFG bit 6, bodies in pool blocks

    @property
    def three_region(self):
        """The effective tile_elim, which the header builder, the header check and elimination use."""
        return int(bool(self.tile_elim and not self.compact))

    @property
    def regions(self):
        return 3 if self.three_region else 2

    @property
    def video(self):
        return is_video(self.fmt)

    @property
    def split(self):
        """Pages of the Y plane. An offset at or past the size leaves no UV plane."""
        return min(self.plane, self.pages) if self.video else self.pages

    def coding(self, plane=0):
        return sb_code(self.fmt, plane)

    @property
    def format(self):
        if self.video:
            raise ValueError("a video surface codes each plane in its own format, use coding(plane)")
        return FORMATS[self.fmt]

    def plane_base(self, plane):
        return self.base + 4096 * (self.split if plane else 0)

    def plane_bytes(self, plane):
        return 4096 * (self.pages - self.split if plane else self.split)

    def plane_sbs(self, plane):
        size = self.plane_bytes(plane)
        return size // self.coding(plane).sb_bytes if size else 0

    def first_j(self, plane):
        return self.plane_sbs(0) if plane else 0

    @property
    def sb_count(self):
        return self.plane_sbs(0) + self.plane_sbs(1)

    def sb_plane(self, j):
        return int(j >= self.plane_sbs(0))

    def sb_format(self, j):
        return self.coding(self.sb_plane(j))

    def sb_offset(self, j):
        """Client offset of the first byte of SB j."""
        plane = self.sb_plane(j)
        size = self.coding(plane).sb_bytes
        return self.plane_base(plane) - self.base + (j - self.first_j(plane)) * size

    def resolve(self, addr):
        """Plane, header index j and offset in the SB of a client address."""
        if not self.base <= addr < self.base + 4096 * self.pages:
            raise ValueError(f"address {addr:#x} is outside the surface")
        plane = int(addr >= self.plane_base(1))
        index, offset = divmod(addr - self.plane_base(plane), self.coding(plane).sb_bytes)
        return plane, self.first_j(plane) + index, offset

    def hdr_addr(self, j):
        return self.hdr + HEADER_BYTES * j

    def sig_addr(self, j):
        return self.sig + SIG_BYTES * j

    def body_addr(self, j, region):
        """Half or region of the body slot of SB j, with the slot at two or three times the client offset."""
        return self.body + self.regions * self.sb_offset(j) + region * self.sb_format(j).sb_bytes

    def buffer_sizes(self):
        """Bytes of the header, body and signature buffers."""
        return HEADER_BYTES * self.sb_count, self.regions * 4096 * self.pages, SIG_BYTES * self.sb_count

    def key(self):
        """The fields whose change FRAME counts. SURF_PLANE counts only for video surfaces."""
        return self if self.video else replace(self, plane=0)

    @property
    def body_page(self):
        return self.body >> 12 & 0xFFFFFFF

    def plane_body_page(self, plane):
        """Body page kept in a header of a surface that is not compacted: the UV slots move with the plane offset,
        so UV keeps body - 2*P (3*P with tile_elim)."""
        if plane and self.video:
            return (self.body_page - self.regions * self.plane) & 0xFFFFFFF
        return self.body_page


@dataclass
class Ring:
    """Free ring of one class: active registers, pointers and the prefetched entries."""

    base: int = 0  # byte address, 32-byte aligned
    size_log: int = 0
    head: int = 0
    tail: int = 0
    issue: int = 0  # next entry a free takes
    refill: int = 0  # next entry a refill reads
    queue: list = field(default_factory=list)  # prefetched entry words, the one at head first
    held: bool = False  # a free failed twice, the tail stays until the ring is reprogrammed
    starved: bool = False  # the last refill failed twice, no prefetch until an allocation asks
    loose: dict = field(default_factory=dict)  # pointer: interval of the free that wrote the entry
    dropped: bool = False  # a free found the ring full since the last quiet point

    @property
    def on(self):
        return RING_LOG_MIN <= self.size_log <= RING_LOG_MAX

    @property
    def entries(self):
        return 1 << self.size_log

    @property
    def modulus(self):
        return 2 << self.size_log

    def entry_addr(self, pointer):
        return self.base + RING_ENTRY_BYTES * (pointer % self.entries)

    def count(self):
        """Free entries between head and tail."""
        return (self.tail - self.head) % self.modulus if self.on else 0

    def full(self):
        return (self.issue - self.head) % self.modulus == self.entries

    def step(self, pointer, by=1):
        return (pointer + by) % self.modulus


@dataclass
class Free:
    """Ring entry write of a free, issued and waiting for its B."""

    c: int
    pointer: int
    ok: bool  # the write or its retry returned OKAY
    interval: int


class Timing(AssertionError):
    """An outcome that depends on when a free's B returns, which the model does not know."""


@dataclass
class Pool:
    """Pool registers as software wrote them, the active pool and rings, POOL_LEAK and POOL_LOG."""

    shadow: dict = field(default_factory=dict)  # offset: value of every pool register written since reset
    written: set = field(default_factory=set)  # offsets written since the last FRAME
    base_page: int = 0
    pages: int = 0
    rings: list = field(default_factory=lambda: [Ring() for _ in range(NUM_CLASSES)])
    leak: int = 0
    log: int = 0  # POOL_LOG, bit 31 valid
    bad: list = field(default_factory=list)  # (class, pointer, word) of every discarded entry
    flight: list = field(default_factory=list)  # frees whose B has not returned, in issue order
    interval: int = 1  # quiet points passed, plus one

    @property
    def view(self):
        return self.base_page, self.pages

    def block_addr(self, offset):
        return pool_block_addr(self.base_page, offset)


def ring_blocks(read, ring):
    """(pointer, word) of every entry of a ring between head and tail."""
    out = []
    pointer = ring.head
    for _ in range(ring.count()):
        addr = ring.entry_addr(pointer)
        row = read(addr - addr % BEAT, BEAT)
        out.append((pointer, int.from_bytes(row[addr % BEAT:addr % BEAT + RING_ENTRY_BYTES], "little")))
        pointer = ring.step(pointer)
    return out


def ring_image(read, ring):
    """(pointer, word, group) of every entry between head and tail. Entries of one nonzero group sit side by
    side and were written by frees issued between two quiet points, whose order among themselves is free."""
    return [(pointer, word, ring.loose.get(pointer, 0)) for pointer, word in ring_blocks(read, ring)]


def named_block(raw, d, j, pool_view):
    """The block that header raw of SB j names when it is a good compacted compressed header, else None."""
    header = parse_header(raw)
    if header.mode != MODE_COMPRESSED or not header.compact:
        return None
    if header_faults(raw, d.fmt, d.sb_plane(j), d.three_region, d.compact, pool_view):
        return None
    return header.block_class, header.block_offset


def block_places(read, pool, surfaces):
    """Where memory puts each block: {(class, offset): [place, ...]}, and the bad ring entries.

    read(addr, size) reads memory, pool holds the active pool and the rings with their live pointers, and surfaces
    maps each compacted surface to its active descriptor."""
    places = {}
    bad = []
    for c, ring in enumerate(pool.rings):
        if not ring.on:
            continue
        for pointer, word in ring_blocks(read, ring):
            offset = word & BLOCK_OFFSET_MASK
            if block_fault(offset, c, pool.pages):
                bad.append((c, pointer, word))
            else:
                places.setdefault((c, offset), []).append(f"ring {c} entry {pointer:#x}")
    for s, d in surfaces.items():
        for j in range(d.sb_count):
            block = named_block(read(d.hdr_addr(j), HEADER_BYTES), d, j, pool.view)
            if block is not None:
                places.setdefault(block, []).append(f"surface {s} SB {j}")
    return places, bad


def block_invariant(carved, read, pool, surfaces, held=(), lost=None):
    """Problems of the block invariant, [] when it holds, and the carved blocks found nowhere.

    Every carved block must be in exactly one place: a ring between head and tail, one good compacted header,
    software's hands (held), or the leaked set (lost, when given). A ring or header must name no block outside
    carved."""
    places, _ = block_places(read, pool, surfaces)
    for block in held:
        places.setdefault(tuple(block), []).append("software")
    carved = {tuple(b) for b in carved}
    problems = []
    for block, where in sorted(places.items()):
        if block not in carved:
            problems.append(f"block {block} is not in the pool but named by {', '.join(where)}")
        elif len(where) > 1:
            problems.append(f"block {block} is in {len(where)} places: {', '.join(where)}")
    missing = sorted(carved - set(places))
    if lost is not None and set(missing) != {tuple(b) for b in lost}:
        extra = sorted(set(missing) - {tuple(b) for b in lost})
        found = sorted({tuple(b) for b in lost} - set(missing))
        problems.append(f"blocks found nowhere {extra} should be placed, and leaked blocks {found} were found")
    return problems, missing


def footprint(read, pool, surfaces):
    """Bytes of headers, signatures and live blocks of the compacted surfaces, and the class waste in them."""
    sbs = sum(d.sb_count for d in surfaces.values())
    blocks = 0
    waste = 0
    for s, d in surfaces.items():
        for j in range(d.sb_count):
            raw = read(d.hdr_addr(j), HEADER_BYTES)
            block = named_block(raw, d, j, pool.view)
            if block is not None:
                blocks += BEAT * class_beats(block[0])
                waste += BEAT * (class_beats(block[0]) - -(-sum(parse_header(raw).lens) // BEAT))
    return {"headers": HEADER_BYTES * sbs, "signatures": SIG_BYTES * sbs, "blocks": blocks, "waste": waste,
            "raw": sum(4096 * d.pages for d in surfaces.values())}


class Dram:
    """Sparse DRAM image of 32-byte beats, with a log of the master write beats."""

    def __init__(self):
        self.beats = {}
        self.written = set()
        self.log = []

    def read(self, addr, size):
        out = bytearray()
        for beat in range(addr, addr + size, BEAT):
            out += self.beats.get(beat, bytes(BEAT))
        return bytes(out)

    def write(self, addr, data, poke=False, strobe=None):
        """Whole beats, or the bytes whose strobe is set."""
        assert addr % BEAT == 0 and len(data) % BEAT == 0
        if strobe is not None:
            old = np.frombuffer(self.read(addr, len(data)), np.uint8)
            data = np.where(np.asarray(strobe, bool), np.frombuffer(bytes(data), np.uint8), old).tobytes()
        for offset in range(0, len(data), BEAT):
            self.beats[addr + offset] = bytes(data[offset:offset + BEAT])
            self.written.add(addr + offset)
            if not poke:
                self.log.append(addr + offset)

    def count(self, lo, hi, since=0):
        return sum(1 for addr in self.log[since:] if lo <= addr < hi)

    def image(self, regions):
        lines = []
        for addr in sorted(set(self.beats) | self.written):
            if any(lo <= addr < hi for lo, hi in regions):
                data = self.beats.get(addr, bytes(BEAT))
                if addr in self.written or any(data):
                    lines.append((addr, data))
        return lines


def key_of(descriptor):
    return None if descriptor is None else descriptor.key()


@dataclass
class Burst:
    kind: str  # "poison", "body", "tile", "sig" or "header"
    addr: int
    data: bytes
    strobe: object = None  # byte strobes, None when every byte is written
    ok: bool = True

    @property
    def beats(self):
        return len(self.data) // BEAT


@dataclass
class Commit:
    """One SB commit as the model made it."""

    surface: int
    j: int
    merged: bool
    kind: str = ""  # "eliminated", "partial", "full" or "solid"
    reason: str = None  # why a full commit was not partial, see refusal()
    region: int = 0  # half or region written by a full or solid commit, base region of a partial one
    changed: int = 0  # tiles whose new signature differs from the stored one
    bursts: list = field(default_factory=list)
    result: str = ""  # "ok", "error" or "cut"
    saved: int = 0  # SAVED increment
    block: tuple = None  # (class, offset) taken for the body of a compacted commit
    old_block: tuple = None  # block of the old header that retirement frees
    old_leak: bool = False  # the old header was faulty or unreadable, its block counts as leaked

    def body_bursts(self):
        """(address, beats) of the body or tile bursts in issue order."""
        return [(b.addr, b.beats) for b in self.bursts if b.kind in ("body", "tile")]


class Cut(Exception):
    """A reset that ends a commit between two of its writes."""


class Fbc:
    def __init__(self, max_runs=4):
        self.shadow = [None] * 16
        self.active = [None] * 16
        self.epoch = [0] * 16
        self.dram = Dram()
        self.irq = 0
        self.eliminated = [0] * 16
        self.saved = [0] * 16
        self.tiles_kept = [0] * 16
        self.max_runs = max_runs  # Cfg.max_runs
        self.commits = []
        self.write_errors = []  # [lo, hi, bursts left, stored] of master writes answered with SLVERR
        self.read_errors = []  # [lo, hi, bursts left] of master reads answered with SLVERR
        self.beat_errors = []  # [lo, hi] of memory whose read beats get SLVERR or DECERR, texture path only
        self.cut_before_header = False  # a reset ends the next commit before its header
        self.cut_after = None  # a reset ends the next commit after this many of its writes
        self.pool = Pool()
        self.err_log = 0
        self.tex = TexturePath()

    # CONTROL

    def reset(self):
        """Block reset: registers, epochs and interrupts restart, memory stays."""
        self.shadow = [None] * 16
        self.active = [None] * 16
        self.epoch = [0] * 16
        self.irq = 0
        self.eliminated = [0] * 16
        self.saved = [0] * 16
        self.tiles_kept = [0] * 16
        self.pool = Pool()
        self.err_log = 0
        self.tex = TexturePath()

    def program(self, surface, descriptor):
        self.shadow[surface] = descriptor

    def frame(self):
        # The drain waits for the B of every free.
        self.pool_quiet()
        moved = self.pool_apply()
        for s in range(16):
            changed = key_of(self.shadow[s]) != key_of(self.active[s])
            # A new pool changes every compacted descriptor, because their cached headers were checked against
            # the old one.
            changed |= moved and self.shadow[s] is not None and bool(self.shadow[s].compact)
            self.active[s] = self.shadow[s]
            if changed:
                self.epoch[s] = (self.epoch[s] + 1) & 0xFF
                self.tex.drop(s)
        self.pool_settle()

    # REGISTERS

    def write_reg(self, offset, value):
        """APB write of a register that the pool cases program. Pool registers are shadowed until FRAME."""
        value &= 0xFFFFFFFF
        if offset == REG_IRQ_STATUS:
            self.clear_irq(value)
            return
        if offset in (REG_POOL_LEAK, REG_POOL_LOG):
            return
        mask = pool_reg_mask(offset)
        if mask is None:
            raise ValueError(f"register {offset:#x} is not modelled")
        self.pool.shadow[offset] = value & mask
        self.pool.written.add(offset)

    def read_reg(self, offset):
        if offset == REG_IRQ_STATUS:
            return self.irq
        if offset == REG_ERR_LOG:
            return self.err_log
        if offset == REG_POOL_LEAK:
            return self.pool.leak & LEAK_MASK
        if offset == REG_POOL_LOG:
            return self.pool.log
        if 0x100 <= offset < 0x300 and offset % 0x20 == 0x18:
            return self.epoch[(offset - 0x100) // 0x20]
        if pool_reg_mask(offset) is None:
            raise ValueError(f"register {offset:#x} is not modelled")
        if offset >= 0x600 and (offset & 0x1F) in (4 * RING_HEAD, 4 * RING_TAIL):
            ring = self.pool.rings[(offset - 0x600) // 0x20]
            return ring.head if (offset & 0x1F) == 4 * RING_HEAD else ring.tail
        return self.pool.shadow.get(offset, 0)

    def clear_irq(self, mask):
        """Write 1 to clear. Clearing POOL_EMPTY or POOL_ERR also clears POOL_LOG."""
        self.irq &= ~mask
        if mask & IRQ_RD_HDR_ERR:
            self.err_log = 0
        if mask & (IRQ_POOL_EMPTY | IRQ_POOL_ERR):
            self.pool.log = 0

    # POOL

    def pool_apply(self):
        """FRAME: apply the pool registers written since the last FRAME. True when POOL_BASE or POOL_PAGES applied."""
        pool = self.pool
        written = pool.written
        moved = bool({REG_POOL_BASE, REG_POOL_PAGES} & written)
        if REG_POOL_BASE in written:
            pool.base_page = pool.shadow[REG_POOL_BASE]
        if REG_POOL_PAGES in written:
            pool.pages = pool.shadow[REG_POOL_PAGES]
        for c, ring in enumerate(pool.rings):
            offsets = {ring_reg(c, f) for f in range(5)}
            if offsets & written:
                lo = pool.shadow.get(ring_reg(c, RING_BASE_LO), 0)
                hi = pool.shadow.get(ring_reg(c, RING_BASE_HI), 0)
                ring.base = hi << 32 | lo
                ring.size_log = pool.shadow.get(ring_reg(c, RING_SIZE), 0)
                if ring_reg(c, RING_HEAD) in written:
                    ring.head = pool.shadow[ring_reg(c, RING_HEAD)]
                if ring_reg(c, RING_TAIL) in written:
                    ring.tail = pool.shadow[ring_reg(c, RING_TAIL)]
                # The issue pointer returns to the tail, because the model writes no entry for a free counted
                # as a leak while the tail was held.
                ring.issue = ring.tail
                ring.held = False
                if {ring_reg(c, RING_HEAD), ring_reg(c, RING_SIZE)} & written:
                    ring.loose = {}
            if offsets & written or moved:
                ring.queue = []
                ring.refill = ring.head
                ring.starved = False
        written.clear()
        return moved

    def refill(self, c):
        """One refill read of class c at its refill pointer, retried once after an error. False when both fail."""
        ring = self.pool.rings[c]
        addr = ring.entry_addr(ring.refill)
        for _ in range(2):
            data = self.master_read(addr & ~(BEAT - 1), BEAT)
            if data is not None:
                break
        else:
            return False
        lane = (addr % BEAT) // RING_ENTRY_BYTES
        take = min(BEAT // RING_ENTRY_BYTES - lane, (ring.tail - ring.refill) % ring.modulus)
        for k in range(lane, lane + take):
            ring.queue.append(int.from_bytes(data[4 * k:4 * k + 4], "little"))
        ring.refill = ring.step(ring.refill, take)
        return True

    def pool_discard(self, c):
        ring = self.pool.rings[c]
        word = ring.queue.pop(0)
        self.pool.bad.append((c, ring.head, word))
        ring.loose.pop(ring.head, None)
        ring.head = ring.step(ring.head)
        self.irq |= IRQ_POOL_ERR

    def pool_settle(self, classes=range(NUM_CLASSES)):
        """Prefetch at rest: a bad entry at the front of a queue is discarded and the head passes it."""
        for c in classes:
            ring = self.pool.rings[c]
            while ring.on and ring.count():
                if not ring.queue:
                    if ring.starved:
                        break
                    if not self.refill(c):
                        ring.starved = True
                        break
                if not block_fault(ring.queue[0] & BLOCK_OFFSET_MASK, c, self.pool.pages):
                    break
                self.pool_discard(c)

    def allocate(self, min_class):
        """Block for a body of min_class or, when that ring is empty, of the smallest larger class with a free block.
        None when no class can serve."""
        for c in range(min_class, NUM_CLASSES):
            ring = self.pool.rings[c]
            while ring.on and ring.count():
                if not ring.queue:
                    # A refill that fails twice counts the class as empty for this allocation.
                    if not self.refill(c):
                        ring.starved = True
                        break
                    ring.starved = False
                offset = ring.queue[0] & BLOCK_OFFSET_MASK
                if block_fault(offset, c, self.pool.pages):
                    self.pool_discard(c)
                    continue
                if ring.dropped:
                    raise Timing(f"class {c} hands out a block after a free found its ring full, which the design "
                                 "may have seen with this head already moved")
                ring.queue.pop(0)
                ring.loose.pop(ring.head, None)
                ring.head = ring.step(ring.head)
                self.pool_settle([c])
                return c, offset
            if ring.on and not ring.count() and self.pool_landing(c):
                raise Timing(f"class {c} is empty for an allocation while a free of it waits for its B, so the "
                             "design may or may not take that block")
        return None

    def compacted(self):
        return {s: d for s, d in enumerate(self.active) if d is not None and d.enable and d.compact}

    def block_invariant(self, carved, held=(), lost=None):
        if self.pool.flight:
            return [f"{len(self.pool.flight)} frees still wait for their B"], []
        return block_invariant(carved, self.dram.read, self.pool, self.compacted(), held, lost)

    def pool_leak(self):
        self.pool.leak = (self.pool.leak + 1) & LEAK_MASK

    def pool_log(self, s, j, cause):
        self.irq |= IRQ_POOL_EMPTY if cause == CAUSE_EMPTY else IRQ_POOL_ERR
        if not self.pool.log >> 31:
            self.pool.log = 1 << 31 | cause << 28 | s << 24 | j

    def pool_free(self, commit, block):
        """Free a block into its class ring: one entry write at the issue pointer, retried once at the same entry.
        The free then waits for its B, and pool_retire() moves the tail over it. A ring that is off or full
        drops it, and a held tail counts it, as one leak."""
        c, offset = block
        ring = self.pool.rings[c]
        if not ring.on or ring.full():
            self.irq |= IRQ_POOL_ERR
            self.pool_leak()
            ring.dropped = ring.on
            return
        if ring.held:
            self.pool_leak()
            return
        pointer = ring.issue
        ring.issue = ring.step(pointer)
        addr = ring.entry_addr(pointer)
        lane = addr % BEAT
        data = bytearray(BEAT)
        data[lane:lane + 4] = (offset & BLOCK_OFFSET_MASK).to_bytes(4, "little")
        strobe = np.zeros(BEAT, bool)
        strobe[lane:lane + 4] = True
        for _ in range(2):
            self.cut_point(commit)
            ok = self.try_write(addr - lane, bytes(data), strobe)
            commit.bursts.append(Burst("free", addr - lane, bytes(data), strobe, ok))
            if ok:
                break
        self.pool.flight.append(Free(c, pointer, ok, self.pool.interval))

    def pool_landing(self, c):
        """A free of class c waits for its B and will move the tail."""
        return not self.pool.rings[c].held and any(f.c == c and f.ok for f in self.pool.flight)

    def pool_retire(self):
        """The B of every free in flight returns, in issue order. The tail moves over each entry written, up to
        the first whose retry failed too, where it is held. That free and every later one of its class leak."""
        classes = set()
        for free in self.pool.flight:
            ring = self.pool.rings[free.c]
            classes.add(free.c)
            if ring.held:
                self.pool_leak()
            elif free.ok:
                assert free.pointer == ring.tail
                ring.loose[free.pointer] = free.interval
                ring.tail = ring.step(ring.tail)
            else:
                self.irq |= IRQ_MST_WR_ERR | IRQ_POOL_ERR
                ring.held = True
                self.pool_leak()
        self.pool.flight = []
        self.pool_settle(sorted(classes))

    def pool_quiet(self):
        """A quiet point (IDLE or a drain): every free has landed and the prefetch is at rest."""
        self.pool_retire()
        for ring in self.pool.rings:
            ring.dropped = False
        self.pool.interval += 1

    def counters(self, s):
        """SAVED and ELIM of a surface as the registers hold them, wrapped to 48 and 32 bits."""
        return self.saved[s] & SAVED_MASK, self.eliminated[s] & ELIM_MASK

    def tile_elim_count(self, s):
        """TILE_ELIM of a surface, wrapped to 32 bits."""
        return self.tiles_kept[s] & ELIM_MASK

    @property
    def last_commit(self):
        return self.commits[-1] if self.commits else None

    def invalidate(self, mask):
        # Only cached copies are dropped: the texture path's headers and slots of the masked surfaces.
        for surface in bits(mask):
            self.tex.drop(surface)
        return mask

    def locate(self, addr):
        for s, d in enumerate(self.active):
            if d is not None and d.enable and d.base <= addr < d.base + d.pages * 4096:
                return s, d
        raise ValueError(f"address {addr:#x} is outside every surface")

    def resolve(self, addr):
        """Surface, plane, header index j and offset in the SB of a client address."""
        s, d = self.locate(addr)
        return (s, *d.resolve(addr))

    # SB ACCESS

    def try_write(self, addr, data, strobe=None):
        """One master write burst, False when an injected error answers it."""
        for fault in self.write_errors:
            lo, hi, left = fault[:3]
            if left and addr < hi and addr + len(data) > lo:
                fault[2] -= 1
                if fault[3:] == [True]:
                    # memory keeps the beats although the B is SLVERR
                    self.dram.write(addr, data, strobe=strobe)
                return False
        self.dram.write(addr, data, strobe=strobe)
        return True

    def master_write(self, addr, data, strobe=None):
        """One commit burst, False when an injected error drops it."""
        ok = self.try_write(addr, data, strobe)
        if not ok:
            self.irq |= IRQ_MST_WR_ERR
        return ok

    def master_read(self, addr, size):
        """One master read burst, None when an injected error answers it."""
        for fault in self.read_errors:
            lo, hi, left = fault
            if left and addr < hi and addr + size > lo:
                fault[2] -= 1
                self.irq |= IRQ_MST_RD_ERR
                return None
        return self.dram.read(addr, size)

    def old_header(self, s, j):
        """The old header of a commit, read once more after an error. None when both reads fail."""
        for _ in range(2):
            raw = self.master_read(self.header_addr(s, j), HEADER_BYTES)
            if raw is not None:
                return raw
        return None

    def header_addr(self, s, j):
        return self.active[s].hdr_addr(j)

    def faults(self, s, j, raw):
        """Header faults of SB j of surface s under its active descriptor and the active pool."""
        d = self.active[s]
        return header_faults(raw, d.fmt, d.sb_plane(j), d.three_region, d.compact, self.pool.view)

    def trusted_page(self, d, plane):
        """Body page that elimination's trust check expects in an old header."""
        return self.pool.base_page if d.compact else d.plane_body_page(plane)

    def sig_addr(self, s, j):
        return self.active[s].sig_addr(j)

    def body_addr(self, s, j, region):
        return self.active[s].body_addr(j, region)

    def run_addr(self, s, j, header, run):
        """Address of the first beat that a run of a three-region header reads."""
        region = region_next(header.region) if run.delta else header.region
        return self.body_addr(s, j, region) + BEAT * run.beat

    def body_reads(self, s, j):
        """(address, beats) of the body reads that a read of SB j makes under the header in memory."""
        d = self.active[s]
        raw = self.dram.read(self.header_addr(s, j), HEADER_BYTES)
        header = parse_header(raw)
        if self.faults(s, j, raw) or header.mode == MODE_SOLID:
            return []
        if d.compact:
            return [(self.pool.block_addr(header.block_offset), -(-sum(header.lens) // BEAT))]
        if header.layout:
            return [(self.run_addr(s, j, header, run), run.beats) for run in body_runs(header.lens, header.delta)]
        return [(self.body_addr(s, j, header.half), -(-sum(header.lens) // BEAT))]

    def load_sb(self, s, j):
        """Decoded SB bytes from memory, or None when its header is faulty."""
        d = self.active[s]
        plane = d.sb_plane(j)
        fmt = d.coding(plane)
        raw = self.dram.read(self.header_addr(s, j), HEADER_BYTES)
        if self.faults(s, j, raw):
            return None
        header = parse_header(raw)
        if header.mode == MODE_SOLID:
            return decode_solid(fmt, header.colour)
        if d.compact:
            size = sum(header.lens)
            body = self.dram.read(self.pool.block_addr(header.block_offset), -(-size // BEAT) * BEAT)
            return decode_body(fmt, header.lens, body)
        if header.layout:
            body = gather_body(header.lens, header.delta,
                               lambda run: self.dram.read(self.run_addr(s, j, header, run), BEAT * run.beats))
            return decode_body(fmt, header.lens, body, header.raw)
        size = sum(header.lens)
        body = self.dram.read(self.body_addr(s, j, header.half), (size + BEAT - 1) // BEAT * BEAT)
        return decode_body(fmt, header.lens, body)

    def craft_sb(self, s, j, data, base=0, delta=0, reserve=None, pad=0, fill=0):
        """Store SB j of a tile_elim surface behind the block in a layout of our choice, with a header that a
        later commit trusts. Returns the (address, beat) pokes in the order written."""
        d = self.active[s]
        assert d.tile_elim
        plane = d.sb_plane(j)
        fmt = d.coding(plane)
        reserve, raw, base_image, next_image = three_region_body(fmt, data, delta, reserve, pad, fill)
        sigs = sig_block(tile_crcs(fmt, data))
        header = Header(mode=MODE_COMPRESSED, format=d.fmt, sig_valid=1, epoch=self.epoch[s], lens=reserve,
                        digest=digest(sigs), body_page=d.plane_body_page(plane), plane=plane, layout=1,
                        delta=delta, raw=raw)
        header.region = base
        pokes = []
        for addr, block in ((self.body_addr(s, j, base), base_image),
                            (self.body_addr(s, j, region_next(base)), next_image),
                            (self.sig_addr(s, j), sigs), (self.header_addr(s, j), build_header(header))):
            pokes += [(addr + i, block[i:i + BEAT]) for i in range(0, len(block), BEAT)]
        for addr, beat in pokes:
            self.dram.write(addr, beat, poke=True)
        return pokes

    def write_sb(self, s, j, data, mask=None):
        """Commit one SB. mask is a per-byte valid array for a partial write. Returns the outcome: "eliminated",
        "written" (full or solid commit), "partial" (changed tiles rewritten in place), "merged" (any commit of a
        partial write), "error" or "cut". last_commit holds the details."""
        full = mask is None or bool(np.all(mask))
        commit = Commit(s, j, merged=not full)
        self.commits.append(commit)
        # The write allocation marks every texture slot of the SB stale.
        self.tex.drop_slots(s, j)
        try:
            commit.result = self.commit(commit, data, mask)
        except Cut:
            commit.result = "cut"
            self.cut_after = None
        if commit.result != "ok":
            # A commit that ends without its header, or with a header error, drops the SB from both caches.
            self.tex.headers.discard((s, j))
        if commit.result != "ok":
            return commit.result
        if commit.kind == "eliminated":
            return "eliminated"
        if commit.merged:
            return "merged"
        return "partial" if commit.kind == "partial" else "written"

    def cut_point(self, commit):
        if self.cut_after is not None and len(commit.bursts) >= self.cut_after:
            raise Cut

    def issue(self, commit, kind, addr, data, strobe=None):
        """One master write of a commit, False when it gets an error. Raises Cut where a reset is armed."""
        self.cut_point(commit)
        if kind == "header" and self.cut_before_header:
            self.cut_before_header = False
            raise Cut
        ok = self.master_write(addr, data, strobe)
        commit.bursts.append(Burst(kind, addr, bytes(data), strobe, ok))
        return ok

    def refusal(self, d, trust, old, new_lens, changed):
        """Why a compressed commit is full rather than partial: "two_region", "elim_off", "trust", "old_solid",
        "unchanged", "no_fit", "runs" or "beats". None when it is partial."""
        if not d.three_region:
            return "two_region"
        if not d.elim:
            return "elim_off"
        if not trust:
            return "trust"
        if old.mode != MODE_COMPRESSED:
            return "old_solid"
        return partial_refusal(old, new_lens, changed, self.max_runs)

    def commit(self, commit, data, mask):
        s, j = commit.surface, commit.j
        d = self.active[s]
        plane = d.sb_plane(j)
        fmt = d.coding(plane)
        size = fmt.sb_bytes
        data = np.frombuffer(bytes(data), np.uint8).copy()

        # old header and signatures
        raw = self.old_header(s, j)
        old_sig = self.master_read(self.sig_addr(s, j), SIG_BYTES)
        lost = raw is None
        if lost:
            raw = bytes(HEADER_BYTES)
            # Both reads failed, so the live half is unknown. The poisoned header goes out first and leaves the
            # SB faulty until the new header lands. An error on it ends the commit. A compacted commit writes
            # into a block that no header names and needs none.
            if not d.compact and not self.issue(commit, "poison", self.header_addr(s, j), POISONED_HEADER):
                return "error"
        faults = self.faults(s, j, raw)
        old = parse_header(raw)
        if d.compact:
            commit.old_leak = lost or bool(faults)
            if not commit.old_leak and old.mode == MODE_COMPRESSED:
                commit.old_block = (old.block_class, old.block_offset)
        stored = [None] * 16 if old_sig is None else [int.from_bytes(old_sig[4 * t:4 * t + 4], "little")
                                                      for t in range(16)]
        trust = (
            not lost
            and not faults
            and old_sig is not None
            and old.sig_valid
            and old.format == d.fmt
            and old.plane == plane
            and old.epoch == self.epoch[s]
            and old.body_page == self.trusted_page(d, plane)
            and old.layout == d.three_region
            and old.compact == d.compact
            and digest(old_sig) == old.digest
        )

        # elimination
        crcs = tile_crcs(fmt, data)
        if not commit.merged and d.elim and trust and crcs == stored:
            commit.kind = "eliminated"
            commit.saved = size
            self.eliminated[s] += 1
            self.saved[s] += size
            return "ok"

        # merge
        if commit.merged:
            old_data = None if lost else self.load_sb(s, j)
            if old_data is None:
                self.irq |= 0 if lost else IRQ_MERGE_HDR_ERR
                old_data = bytes(size)
            data = np.where(np.asarray(mask, bool), data, np.frombuffer(old_data, np.uint8)).astype(np.uint8)
            crcs = tile_crcs(fmt, data)

        # decision
        code = encode_sb(fmt, data)
        commit.changed = sum(1 << t for t in range(16) if crcs[t] != stored[t])
        if code.mode == MODE_SOLID:
            commit.kind = "solid"
        else:
            commit.reason = self.refusal(d, trust, old, code.lens, commit.changed)
            commit.kind = "full" if commit.reason else "partial"

        if commit.kind == "partial":
            header, beats = self.partial_writes(commit, d, fmt, old, code, crcs)
        else:
            header, beats = self.full_writes(commit, d, fmt, old, code, crcs, lost or bool({1, 2} & set(faults)))
        if header is None:
            return commit.result or "error"
        if not self.issue(commit, "header", self.header_addr(s, j), build_header(header)):
            if d.compact and (commit.block or commit.old_block or commit.old_leak):
                # Either block may be the one memory names, and the next commit of the SB frees that one.
                self.pool_leak()
            return "error"
        if commit.old_leak:
            self.pool_leak()
            self.pool_log(s, j, CAUSE_OLD)
        elif commit.old_block is not None:
            self.pool_free(commit, commit.old_block)
        commit.saved = size - BEAT * beats
        self.saved[s] += commit.saved
        if commit.kind == "partial":
            self.tiles_kept[s] += 16 - len(bits(commit.changed))

        if self.load_sb(s, j) != data.tobytes():
            raise AssertionError(f"surface {s} SB {j}: decode of the committed SB differs")
        return "ok"

    def new_header(self, d, commit, **fields):
        plane = d.sb_plane(commit.j)
        header = Header(format=d.fmt, sig_valid=1, epoch=self.epoch[commit.surface],
                        body_page=self.trusted_page(d, plane), plane=plane, layout=d.three_region, **fields)
        header.region = commit.region
        header.compact = d.compact
        if commit.block is not None:
            header.block = block_word(*commit.block)
        return header

    def full_writes(self, commit, d, fmt, old, code, crcs, corrupt):
        """Body and signatures of a full or solid commit. Returns the new header, None after an error."""
        # Only a corrupt header (faults 1 and 2, region 3) loses its live region; a format or length fault still
        # names the region that may hold the only good body.
        if corrupt or old.region == 3 or d.compact:
            commit.region = 0
        else:
            commit.region = region_free(old.region) if d.three_region else 1 - old.half
        body_ok = True
        if code.mode == MODE_COMPRESSED and d.compact:
            commit.block = self.allocate(beats_class(code.body_beats))
            if commit.block is None:
                # Nothing is written and the SB keeps its old image.
                self.pool_log(commit.surface, commit.j, CAUSE_EMPTY)
                commit.result = "pool_empty"
                return None, 0
            body_ok = self.issue(commit, "body", self.pool.block_addr(commit.block[1]), code.body)
        elif code.mode == MODE_COMPRESSED:
            body_ok = self.issue(commit, "body", d.body_addr(commit.j, commit.region), code.body)
        sigs = sig_block(crcs)
        # The signatures go out after the body AW, not after its B, so they land even when the body fails.
        sig_ok = self.issue(commit, "sig", d.sig_addr(commit.j), sigs)
        if not (body_ok and sig_ok):
            if commit.block is not None:
                self.pool_free(commit, commit.block)
            return None, 0
        raw = 0
        if d.three_region and code.mode == MODE_COMPRESSED:
            raw = sum(1 << t for t, length in enumerate(code.lens) if length == fmt.tile_bytes)
        header = self.new_header(d, commit, mode=code.mode, lens=code.lens, colour=code.colour,
                                 digest=digest(sigs), raw=raw)
        return header, code.body_beats

    def partial_writes(self, commit, d, fmt, old, code, crcs):
        """Tile bursts and signature words of a partial commit. Returns the new header, None after an error."""
        offsets = tile_offsets(old.lens)
        packed = tile_offsets(code.lens)
        commit.region = old.region
        ok = True
        beats = 0
        raw = old.raw & ~commit.changed

        # tile bursts into the region that does not hold the tile
        for t in bits(commit.changed):
            target = old.region if old.delta >> t & 1 else region_next(old.region)
            first, count = tile_burst(offsets, old.lens, t)
            start = offsets[t] - BEAT * first
            burst = bytearray(BEAT * count)
            burst[start:start + code.lens[t]] = code.body[packed[t]:packed[t + 1]]
            strobe = np.zeros(BEAT * count, bool)
            strobe[start:start + old.lens[t]] = True
            ok = self.issue(commit, "tile", d.body_addr(commit.j, target) + BEAT * first, burst, strobe) and ok
            beats += count
            if code.lens[t] == fmt.tile_bytes:
                raw |= 1 << t

        # signature words of the changed tiles
        sigs = sig_block(crcs)
        words = np.repeat(np.array([commit.changed >> t & 1 for t in range(16)], bool), 4)
        lo = 0 if commit.changed & 0xFF else 1
        hi = 2 if commit.changed >> 8 else 1
        ok = self.issue(commit, "sig", d.sig_addr(commit.j) + BEAT * lo, sigs[BEAT * lo:BEAT * hi],
                        words[BEAT * lo:BEAT * hi]) and ok
        if not ok:
            return None, 0
        header = self.new_header(d, commit, mode=MODE_COMPRESSED, lens=old.lens, digest=digest(sigs),
                                 delta=old.delta ^ commit.changed, raw=raw)
        return header, beats

    # CLIENT ACCESS

    def pieces(self, addr, size):
        """(surface, j, offset, length) per SB that a client access touches."""
        s, d = self.locate(addr)
        end = addr + size
        if end > d.base + d.pages * 4096:
            raise ValueError("access runs past the surface end")
        while addr < end:
            plane, j, offset = d.resolve(addr)
            stop = min(end, addr - offset + d.coding(plane).sb_bytes)
            yield s, j, offset, stop - addr
            addr = stop

    def write(self, addr, data):
        outcomes = []
        done = 0
        for s, j, offset, length in self.pieces(addr, len(data)):
            size = self.active[s].sb_format(j).sb_bytes
            chunk = bytes(data[done:done + length])
            done += length
            if length == size:
                outcomes.append(self.write_sb(s, j, chunk))
            else:
                sb = bytearray(size)
                sb[offset:offset + length] = chunk
                mask = np.zeros(size, bool)
                mask[offset:offset + length] = True
                outcomes.append(self.write_sb(s, j, sb, mask))
        return outcomes

    def read(self, addr, size):
        """Client bytes and the response (0 OKAY, 2 SLVERR) of a read."""
        out = bytearray()
        resp = 0
        for s, j, offset, length in self.pieces(addr, size):
            data = self.load_sb(s, j)
            if data is None:
                self.header_error(s, j, texture=False)
                resp = 2
                out += bytes(length)
            else:
                out += data[offset:offset + length]
        return bytes(out), resp

    def header_error(self, s, j, texture):
        """RD_HDR_ERR, and ERR_LOG when it is the first since RD_HDR_ERR was cleared."""
        self.irq |= IRQ_RD_HDR_ERR
        if not self.err_log & ERR_LOG_VALID:
            self.err_log = ERR_LOG_VALID | (ERR_LOG_TEXTURE if texture else 0) | s << 24 | j

    # TEXTURE PORT

    def tex_write(self):
        """A write burst on the texture port: B SLVERR and ILLEGAL, nothing written."""
        self.irq |= IRQ_ILLEGAL
        return RESP_SLVERR

    def tex_read(self, addr, length, size, burst):
        """Rows and responses of a texture read burst, one (32-byte row, RRESP) per beat.

        Surface beats return the decoded row of their SB, as a display read does, window piece by window piece.
        A piece with a faulty header, or whose header fetch fails, gets SLVERR with zero data on every beat. A
        failed body run zeroes the piece from the first masked tile that reads one of its beats. Pass-through
        beats return memory. FIXED bursts and WRAP reads of other lengths than 2, 4, 8 or 16 beats to a surface
        get SLVERR with zero data and raise ILLEGAL."""
        addrs = axi_beat_addrs(addr, length, size, burst)
        inside = self.surface_at(addr) is not None
        if inside and (burst == BURST_FIXED or (burst == BURST_WRAP and length not in (2, 4, 8, 16))):
            self.irq |= IRQ_ILLEGAL
            return [(bytes(BEAT), RESP_SLVERR) for _ in addrs]
        out = []
        for piece in self.tex.pieces(self, addrs, size, burst):
            out += self.tex_piece(piece)
        return out

    def surface_at(self, addr):
        try:
            return self.locate(addr)
        except ValueError:
            return None

    def tex_piece(self, piece):
        if piece.surface is None:
            return [(self.dram.read(row, BEAT), RESP_OKAY) for row in piece.addrs]
        s, j = piece.surface, piece.j
        fmt = self.active[s].sb_format(j)
        rows = piece.rows
        error = bytes(BEAT), RESP_SLVERR
        hit = self.tex.hit(piece)
        if not hit and (s, j) not in self.tex.headers:
            hdr = self.header_addr(s, j)
            beat_error = any(lo < hdr + HEADER_BYTES and hdr < hi for lo, hi in self.beat_errors)
            if self.master_read(hdr, HEADER_BYTES) is None or beat_error:
                self.irq |= IRQ_MST_RD_ERR
                self.tex.stats["header_errors"] += 1
                return [error] * len(rows)
            self.tex.headers.add((s, j))
            self.tex.stats["header_fetches"] += 1
        data = self.load_sb(s, j)
        if data is None:
            self.header_error(s, j, texture=True)
            self.tex.headers.discard((s, j))
            return [error] * len(rows)
        failed = 16
        if not hit:
            runs = self.tex_runs(s, j, piece.mask)
            self.tex.stats["body_runs"] += len(runs)
            faults = {}
            for run_addr, beats, lo, hi in runs:
                self.tex.stats["body_beats"] += beats
                whole = self.master_read(run_addr, BEAT * beats) is None
                for k in range(beats):
                    at = run_addr + BEAT * k
                    if whole or any(e_lo < at + BEAT and at < e_hi for e_lo, e_hi in self.beat_errors):
                        self.irq |= IRQ_MST_RD_ERR
                        beat = lo // BEAT + k
                        faults[beat] = min(faults.get(beat, BEAT * beat + BEAT), max(lo, BEAT * beat))
            failed = self.tex_failed_group(s, j, piece.mask, faults)
            if failed == 16:
                self.tex.allocate(piece)
        out = []
        for row in rows:
            if row_tiles(fmt, row)[1] >= failed:
                out.append(error)
            else:
                out.append((bytes(data[BEAT * row:BEAT * (row + 1)]), RESP_OKAY))
        return out

    def tex_failed_group(self, s, j, mask, faults):
        """First tile of the first masked group that reads a failed byte, 16 for none. faults maps a body beat
        to the lowest byte that a failed copy of it supplied. A group reads every byte of its beats but the last,
        and of the last one the bytes below its end. Beats are numbered in the body, per region."""
        if not faults:
            return 16
        fmt = self.active[s].sb_format(j)
        header = parse_header(self.dram.read(self.header_addr(s, j), HEADER_BYTES))
        offsets = tile_offsets(header.lens)
        size = 2 if fmt.tile_bytes < BEAT else 1
        for first in range(0, 16, size):
            if not mask >> first & 1:
                continue
            start, end = offsets[first], offsets[first + size]
            last = -(-end // BEAT) - 1
            for beat in range(start // BEAT, last + 1):
                if beat in faults and (beat < last or faults[beat] < end):
                    return first
        return 16

    def tex_runs(self, s, j, mask):
        """(address, beats, first byte, end byte) of the body runs that a texture job of mask issues, in tile
        order. Solid, faulty and zero-length jobs have none."""
        d = self.active[s]
        fmt = d.sb_format(j)
        raw = self.dram.read(self.header_addr(s, j), HEADER_BYTES)
        header = parse_header(raw)
        if self.faults(s, j, raw) or header.mode == MODE_SOLID:
            return []
        offsets = tile_offsets(header.lens)
        tiles = bits(mask)
        if d.compact:
            spans = [(tiles[0], tiles[-1], self.pool.block_addr(header.block_offset))]
        elif header.layout:
            spans = []
            for t in tiles:
                bit = header.delta >> t & 1
                if spans and spans[-1][1] == t - 1 and spans[-1][3] == bit:
                    spans[-1] = (spans[-1][0], t, spans[-1][2], bit)
                else:
                    region = region_next(header.region) if bit else header.region
                    spans.append((t, t, self.body_addr(s, j, region), bit))
            spans = [span[:3] for span in spans]
        else:
            spans = [(tiles[0], tiles[-1], self.body_addr(s, j, header.half))]
        runs = []
        for first, last, base in spans:
            lo, hi = offsets[first], offsets[last + 1]
            if hi <= lo:
                continue
            beat_lo, beat_hi = lo // BEAT, -(-hi // BEAT)
            runs.append((base + BEAT * beat_lo, beat_hi - beat_lo, lo, hi))
        return runs


# TEXTURE PATH

RESP_OKAY = 0
RESP_SLVERR = 2
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
WINDOW_BYTES = 256
TEX_SLOTS = 32


def axi_beat_addrs(addr, length, size, burst):
    """Address of every beat of an AXI burst."""
    step = 1 << size
    if burst == BURST_FIXED:
        return [addr] * length
    if burst == BURST_WRAP:
        total = step * length
        low = addr & ~(total - 1)
        return [low + ((addr - low + i * step) & (total - 1)) for i in range(length)]
    return [addr] + [(addr & ~(step - 1)) + i * step for i in range(1, length)]


def row_tiles(fmt, row):
    """First and last tile of SB row (beat) row."""
    return BEAT * row // fmt.tile_bytes, (BEAT * row + BEAT - 1) // fmt.tile_bytes


def rows_mask(fmt, rows):
    """Tile mask of a set of SB rows, whole beats."""
    mask = 0
    for row in rows:
        first, last = row_tiles(fmt, row)
        mask |= ((1 << (last + 1)) - 1) & ~((1 << first) - 1)
    return mask


class TexPiece:
    def __init__(self, surface, j, window, addrs, rows, fmt=None):
        self.surface = surface
        self.j = j
        self.window = window
        self.addrs = addrs  # row address of every beat, in burst order
        self.rows = rows  # row of every beat in its SB
        self.mask = rows_mask(fmt, set(rows)) if fmt is not None else 0


class TexturePath:
    """What the model knows of the texture path's caches: the headers it holds and its window slots, least
    recently used first. Slots are only modelled for traffic that leaves every slot free between batches."""

    def __init__(self):
        self.headers = set()
        self.slots = []  # (surface, j, window, mask)
        self.stats = {"header_fetches": 0, "header_errors": 0, "body_runs": 0, "body_beats": 0, "hits": 0,
                      "pieces": 0}

    def drop(self, surface):
        self.headers = {h for h in self.headers if h[0] != surface}
        self.slots = [slot for slot in self.slots if slot[0] != surface]

    def drop_slots(self, surface, j):
        self.slots = [slot for slot in self.slots if slot[:2] != (surface, j)]

    def hit(self, piece):
        self.stats["pieces"] += 1
        for slot in self.slots:
            if slot[:3] == (piece.surface, piece.j, piece.window) and slot[3] & piece.mask == piece.mask:
                self.slots.remove(slot)
                self.slots.append(slot)
                self.stats["hits"] += 1
                return True
        return False

    def allocate(self, piece):
        if len(self.slots) == TEX_SLOTS:
            self.slots.pop(0)
        self.slots.append((piece.surface, piece.j, piece.window, piece.mask))

    def pieces(self, fbc, addrs, size, burst):
        """Window pieces of a burst: cut at SB and window boundaries, and at the wrap point of a WRAP burst
        larger than a window. Pass-through beats form pieces of their own, surface None."""
        total = len(addrs) << size
        wraps_in_window = burst == BURST_WRAP and total <= WINDOW_BYTES
        out = []
        previous = None
        for a in addrs:
            found = fbc.surface_at(a)
            row = None
            this = (None, None, None)
            if found is not None:
                s, d = found
                _, j, offset = d.resolve(a)
                this = (s, j, offset // WINDOW_BYTES)
                row = offset // BEAT
            if not out or this != out[-1][0] or (burst == BURST_WRAP and not wraps_in_window and a < previous):
                out.append((this, [], []))
            out[-1][1].append(a & ~(BEAT - 1))
            out[-1][2].append(row)
            previous = a
        pieces = []
        for (s, j, window), row_addrs, rows in out:
            fmt = fbc.active[s].sb_format(j) if s is not None else None
            pieces.append(TexPiece(s, j, window, row_addrs, rows, fmt))
        return pieces


def frame_image(descriptor, client, surface=0):
    """A block with one surface programmed, applied by FRAME and written in full, for its memory image."""
    fbc = Fbc()
    fbc.program(surface, descriptor)
    fbc.frame()
    fbc.write(descriptor.base, client)
    return fbc


# VIDEO FRAMES

PIX_FMT = {FMT_YUV420_8: "nv12", FMT_YUV420_10: "p010le"}


def lavfi_video(source, size, fmt, zero_low_bits=False):
    """One size x size frame of an ffmpeg lavfi source, as raw NV12 or P010 bytes.

    A direct conversion of an 8-bit source to p010le copies the top bits of each sample into bits 5:0, so every
    such tile is raw. zero_low_bits goes through yuv420p10le first, which leaves bits 5:0 clear as a video
    decoder does.
    """
    fmt = surface_code(fmt)
    if shutil.which("ffmpeg") is None:
        raise RuntimeError("ffmpeg is not installed, and the video test frames need it")
    command = ["ffmpeg", "-v", "error", "-f", "lavfi", "-i", f"{source}=size={size}x{size}:rate=1", "-frames:v", "1"]
    if zero_low_bits:
        command += ["-vf", "format=yuv420p10le"]
    command += ["-pix_fmt", PIX_FMT[fmt], "-f", "rawvideo", "-"]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    expected = size * size * 3 // 2 * sb_code(fmt, 0).bpp
    if len(raw) != expected:
        raise RuntimeError(f"ffmpeg returned {len(raw)} bytes for {source}, not {expected}")
    return raw


def split_video(raw, width, height, fmt):
    """Raw NV12 or P010 bytes to the Y raster (H, W, bpp) and the UV raster (H/2, W/2, 2 bpp)."""
    sample = sb_code(fmt, 0).bpp
    data = np.frombuffer(bytes(raw), np.uint8)
    luma = width * height * sample
    y = data[:luma].reshape(height, width, sample)
    uv = data[luma:luma + luma // 2].reshape(height // 2, width // 2, 2 * sample)
    return y, uv


def video_client(fmt, y, uv, plane=None):
    """Client bytes of a video surface, its SURF_PLANE and its size in pages.

    The Y plane is zero padded up to plane pages (by default the fewest that hold it) and the UV plane up to the
    next 4 KB boundary.
    """
    luma = raster_to_block_linear(y).tobytes()
    chroma = raster_to_block_linear(uv).tobytes()
    least = -(-len(luma) // 4096)
    plane = least if plane is None else plane
    if plane < least:
        raise ValueError(f"the Y plane needs {least} pages")
    luma += bytes(4096 * plane - len(luma))
    chroma += bytes(-len(chroma) % 4096)
    return luma + chroma, plane, plane + len(chroma) // 4096
