import binascii
import zlib
from dataclasses import dataclass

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
)
BY_NAME = {f.name: f for f in FORMATS}

MODE_SOLID = 0
MODE_COMPRESSED = 1

IRQ_RD_HDR_ERR = 0x01
IRQ_MERGE_HDR_ERR = 0x02
IRQ_MST_WR_ERR = 0x04
IRQ_MST_RD_ERR = 0x08

BEAT = 32
SAVED_MASK = (1 << 48) - 1
ELIM_MASK = (1 << 32) - 1
HEADER_BYTES = 32
POISONED_HEADER = bytes(30) + b"\xff\xff"  # the all-zero header with its check code inverted
SIG_BYTES = 64


def fmt_of(value):
    if isinstance(value, Format):
        return value
    if isinstance(value, str):
        return BY_NAME[value]
    return FORMATS[value]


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


def coded_length(fmt, tiles):
    """Coded record length L in bytes, before the raw escape."""
    fmt = fmt_of(fmt)
    widths = tile_codes(fmt, tiles)[2]
    return (fmt.fixed_bits + 15 * widths.sum(-1) + 7) // 8


def encode_tiles(fmt, tiles):
    """Tile records of (N, T) client bytes, raw where L >= T."""
    fmt = fmt_of(fmt)
    tiles = np.asarray(tiles, np.uint8).reshape(-1, fmt.tile_bytes)
    values, z, widths = tile_codes(fmt, tiles)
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
        if length >= fmt.tile_bytes:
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


def decode_body(fmt, lens, body):
    fmt = fmt_of(fmt)
    size = fmt.tile_bytes
    body = bytes(body) + bytes(max(0, sum(lens) - len(body)))
    out = np.zeros((16, size), np.uint8)
    coded = []
    offset = 0
    for t, length in enumerate(lens):
        record = body[offset:offset + length]
        offset += length
        if length == size:
            out[t] = np.frombuffer(record, np.uint8)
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
    half: int = 0
    epoch: int = 0
    lens: tuple = (0,) * 16
    colour: int = 0
    digest: int = 0
    body_page: int = 0
    reserved: int = 0  # byte 0 bit 7 and byte 29 bits 7:4, placed as given
    check: int = 0


def check_code(raw):
    return binascii.crc_hqx(bytes(raw[:30]), 0)


def build_header(header):
    raw = bytearray(32)
    raw[0] = header.mode | header.format << 2 | header.sig_valid << 5 | header.half << 6 | (header.reserved & 1) << 7
    raw[1] = header.epoch & 0xFF
    if header.mode == MODE_SOLID:
        raw[2:6] = header.digest.to_bytes(4, "little")
        raw[18:26] = header.colour.to_bytes(8, "little")
    else:
        raw[2:18] = bytes(header.lens)
        raw[18:22] = header.digest.to_bytes(4, "little")
    page = (header.body_page & 0xFFFFFFF) | (header.reserved >> 1 & 0xF) << 28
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
        reserved=(raw[0] >> 7) | (page >> 28) << 1,
        check=int.from_bytes(raw[30:32], "little"),
    )
    if header.mode == MODE_SOLID:
        header.digest = int.from_bytes(raw[2:6], "little")
        header.colour = int.from_bytes(raw[18:26], "little")
    else:
        header.lens = tuple(raw[2:18])
        header.digest = int.from_bytes(raw[18:22], "little")
    return header


def header_faults(raw, fmt):
    """Fault numbers of a header read for a display read or a merge, [] when valid."""
    fmt = fmt_of(fmt)
    header = parse_header(raw)
    faults = []
    if header.check != check_code(raw):
        faults.append(1)
    if header.mode >= 2:
        faults.append(2)
    if header.mode == MODE_COMPRESSED:
        if header.format != fmt.code:
            faults.append(3)
        if any(length == 0 or length > fmt.tile_bytes for length in header.lens):
            faults.append(4)
    return faults


# MEMORY MAP


@dataclass(frozen=True)
class Descriptor:
    fmt: int
    elim: int
    base: int
    pages: int
    hdr: int
    body: int
    sig: int
    enable: int = 1

    @property
    def format(self):
        return FORMATS[self.fmt]

    @property
    def sb_count(self):
        return self.pages * 4096 // self.format.sb_bytes

    @property
    def body_page(self):
        return self.body >> 12 & 0xFFFFFFF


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

    def write(self, addr, data, poke=False):
        assert addr % BEAT == 0 and len(data) % BEAT == 0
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


class Fbc:
    def __init__(self):
        self.shadow = [None] * 16
        self.active = [None] * 16
        self.epoch = [0] * 16
        self.dram = Dram()
        self.irq = 0
        self.eliminated = [0] * 16
        self.saved = [0] * 16
        self.write_errors = []  # [lo, hi, bursts left] of master writes answered with SLVERR
        self.read_errors = []  # [lo, hi, bursts left] of master reads answered with SLVERR
        self.cut_before_header = False  # a reset ends the next commit before its header

    # CONTROL

    def reset(self):
        """Block reset: registers, epochs and interrupts restart, memory stays."""
        self.shadow = [None] * 16
        self.active = [None] * 16
        self.epoch = [0] * 16
        self.irq = 0
        self.eliminated = [0] * 16
        self.saved = [0] * 16

    def program(self, surface, descriptor):
        self.shadow[surface] = descriptor

    def frame(self):
        for s in range(16):
            if self.shadow[s] != self.active[s]:
                self.active[s] = self.shadow[s]
                self.epoch[s] = (self.epoch[s] + 1) & 0xFF

    def counters(self, s):
        """SAVED and ELIM of a surface as the registers hold them, wrapped to 48 and 32 bits."""
        return self.saved[s] & SAVED_MASK, self.eliminated[s] & ELIM_MASK

    def invalidate(self, mask):
        # Only cached copies are dropped, and the model holds none.
        return mask

    def locate(self, addr):
        for s, d in enumerate(self.active):
            if d is not None and d.enable and d.base <= addr < d.base + d.pages * 4096:
                return s, d
        raise ValueError(f"address {addr:#x} is outside every surface")

    # SB ACCESS

    def master_write(self, addr, data):
        """One commit burst, False when an injected error drops it."""
        for fault in self.write_errors:
            lo, hi, left = fault
            if left and addr < hi and addr + len(data) > lo:
                fault[2] -= 1
                self.irq |= IRQ_MST_WR_ERR
                return False
        self.dram.write(addr, data)
        return True

    def master_read(self, addr, size):
        """One master read burst, None when an injected error answers it."""
        for fault in self.read_errors:
            lo, hi, left = fault
            if left and addr < hi and addr + size > lo:
                fault[2] -= 1
                self.irq |= IRQ_MST_RD_ERR
                return None
        return self.dram.read(addr, size)

    def old_header(self, s, k):
        """The old header of a commit, read once more after an error. None when both reads fail."""
        for _ in range(2):
            raw = self.master_read(self.header_addr(s, k), HEADER_BYTES)
            if raw is not None:
                return raw
        return None

    def header_addr(self, s, k):
        return self.active[s].hdr + HEADER_BYTES * k

    def sig_addr(self, s, k):
        return self.active[s].sig + SIG_BYTES * k

    def body_addr(self, s, k, half):
        size = self.active[s].format.sb_bytes
        return self.active[s].body + 2 * size * k + half * size

    def load_sb(self, s, k):
        """Decoded SB bytes from memory, or None when its header is faulty."""
        fmt = self.active[s].format
        raw = self.dram.read(self.header_addr(s, k), HEADER_BYTES)
        if header_faults(raw, fmt):
            return None
        header = parse_header(raw)
        if header.mode == MODE_SOLID:
            return decode_solid(fmt, header.colour)
        size = sum(header.lens)
        body = self.dram.read(self.body_addr(s, k, header.half), (size + BEAT - 1) // BEAT * BEAT)
        return decode_body(fmt, header.lens, body)

    def write_sb(self, s, k, data, mask=None):
        """Commit one SB. mask is a per-byte valid array for a partial write. Returns the outcome."""
        d = self.active[s]
        fmt = d.format
        data = np.frombuffer(bytes(data), np.uint8).copy()
        raw = self.old_header(s, k)
        lost = raw is None
        if lost:
            # Both reads failed, so the live half is unknown. The poisoned header goes out first and leaves the
            # SB faulty until the new header lands. An error on it ends the commit.
            raw = bytes(HEADER_BYTES)
            if not self.master_write(self.header_addr(s, k), POISONED_HEADER):
                return "error"
        faulty = lost or bool(header_faults(raw, fmt))
        old = parse_header(raw)
        full = mask is None or bool(np.all(mask))

        # elimination
        crcs = tile_crcs(fmt, data)
        if full and d.elim and not faulty and old.sig_valid:
            old_sig = self.dram.read(self.sig_addr(s, k), SIG_BYTES)
            if (
                crcs == [int.from_bytes(old_sig[4 * t:4 * t + 4], "little") for t in range(16)]
                and digest(old_sig) == old.digest
                and old.format == fmt.code
                and old.epoch == self.epoch[s]
                and old.body_page == d.body_page
            ):
                self.eliminated[s] += 1
                self.saved[s] += fmt.sb_bytes
                return "eliminated"

        # merge
        outcome = "written"
        if not full:
            outcome = "merged"
            old_data = None if lost else self.load_sb(s, k)
            if old_data is None:
                self.irq |= 0 if lost else IRQ_MERGE_HDR_ERR
                old_data = bytes(fmt.sb_bytes)
            mask = np.asarray(mask, bool)
            data = np.where(mask, data, np.frombuffer(old_data, np.uint8)).astype(np.uint8)
            crcs = tile_crcs(fmt, data)

        # body, signatures, header
        code = encode_sb(fmt, data)
        # Only a corrupt header (faults 1 and 2) loses its live half; a format or length fault
        # still names the half that may hold the only good body.
        corrupt = lost or bool({1, 2} & set(header_faults(raw, fmt)))
        half = 0 if corrupt else 1 - old.half
        body_ok = True
        if code.mode == MODE_COMPRESSED:
            body_ok = self.master_write(self.body_addr(s, k, half), code.body)
        sigs = sig_block(crcs)
        # The signatures go out after the body AW, not after its B, so they land even when the body fails.
        sig_ok = self.master_write(self.sig_addr(s, k), sigs)
        if not (body_ok and sig_ok):
            return "error"
        if self.cut_before_header:
            self.cut_before_header = False
            return "cut"
        header = Header(
            mode=code.mode,
            format=fmt.code,
            sig_valid=1,
            half=half,
            epoch=self.epoch[s],
            lens=code.lens,
            colour=code.colour,
            digest=digest(sigs),
            body_page=d.body_page,
        )
        self.dram.write(self.header_addr(s, k), build_header(header))
        self.saved[s] += fmt.sb_bytes - code.body_beats * BEAT

        if self.load_sb(s, k) != data.tobytes():
            raise AssertionError(f"surface {s} SB {k}: decode of the committed SB differs")
        return outcome

    # CLIENT ACCESS

    def pieces(self, addr, size):
        s, d = self.locate(addr)
        sb = d.format.sb_bytes
        end = addr + size
        if end > d.base + d.pages * 4096:
            raise ValueError("access runs past the surface end")
        while addr < end:
            k = (addr - d.base) // sb
            lo = d.base + k * sb
            stop = min(end, lo + sb)
            yield s, k, addr - lo, stop - addr
            addr = stop

    def write(self, addr, data):
        outcomes = []
        done = 0
        for s, k, offset, length in self.pieces(addr, len(data)):
            size = self.active[s].format.sb_bytes
            chunk = bytes(data[done:done + length])
            done += length
            if length == size:
                outcomes.append(self.write_sb(s, k, chunk))
            else:
                sb = bytearray(size)
                sb[offset:offset + length] = chunk
                mask = np.zeros(size, bool)
                mask[offset:offset + length] = True
                outcomes.append(self.write_sb(s, k, sb, mask))
        return outcomes

    def read(self, addr, size):
        """Client bytes and the response (0 OKAY, 2 SLVERR) of a read."""
        out = bytearray()
        resp = 0
        for s, k, offset, length in self.pieces(addr, size):
            data = self.load_sb(s, k)
            if data is None:
                self.irq |= IRQ_RD_HDR_ERR
                resp = 2
                out += bytes(length)
            else:
                out += data[offset:offset + length]
        return bytes(out), resp
