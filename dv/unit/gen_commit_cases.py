#!/usr/bin/env python3
import argparse
import copy
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "ref"))
import skf_model as model  # noqa: E402

BEAT = 32
MAX_BODY_BEATS = 64

# surface -> (surface format code, elimination enabled, chroma plane offset in pages)
SURFACES = [(0, 1, 0), (1, 1, 0), (2, 1, 0), (3, 1, 0), (4, 1, 0), (5, 1, 0), (3, 0, 0),
            (6, 1, 2), (7, 1, 2), (6, 1, 0)]
YUV8, YUV10, YUV8_NO_Y = 7, 8, 9

WR_NONE, WR_BODY, WR_SIG, WR_HDR, WR_POISON = 0, 1, 2, 3, 4

# Three-region surfaces whose commits the testbench drives straight into the engine:
# testbench surface -> surface format code
TILE_SURFACES = {10: 3, 11: 0, 12: 5}
BURST_KINDS = {"poison": 0, "body": 1, "tile": 1, "sig": 2, "header": 3}

PAGE_MASK = (1 << 28) - 1


class Desc:
    def __init__(self, surf, code, elim, plane):
        self.surf = surf
        self.code = code
        self.elim = elim
        self.hdr_page = 0x10 + surf
        self.sig_page = 0x20 + surf
        self.body_page = 0x40 + 0x10 * surf
        self.base_page = 0x1000 + 0x100 * surf
        self.size_pages = 0x10
        self.plane_pages = plane
        self.epoch = (0x31 + 7 * surf) & 0xFF
        self.model = model.Descriptor(fmt=code, elim=elim, base=self.base_page << 12, pages=self.size_pages,
                                      hdr=self.hdr_page << 12, body=self.body_page << 12,
                                      sig=self.sig_page << 12, plane=plane)

    def plane(self, sb):
        return self.model.sb_plane(sb)

    def header_body_page(self, sb):
        return self.model.plane_body_page(self.plane(sb))

    def fmt(self, sb):
        return self.model.sb_format(sb)

    def hdr_addr(self, sb):
        return self.model.hdr_addr(sb)

    def sig_addr(self, sb):
        return self.model.sig_addr(sb)

    def body_addr(self, sb, half):
        return self.model.body_addr(sb, half)

    def packed(self):
        # the fields that the registers derive when FRAME applies a descriptor
        video = model.is_video(self.code)
        offset = self.plane_pages if video else 0
        split_page = self.base_page + (offset if video else self.size_pages)
        uv_base_page = (self.base_page - offset) & PAGE_MASK
        uv_body_page = (self.body_page - 2 * offset) & PAGE_MASK
        fields = [(1, 1), (self.elim, 1), (0, 1), (0, 1), (self.code, 3), (self.base_page, 28), (self.size_pages, 16),
                  (self.hdr_page, 28), (self.body_page, 28), (self.sig_page, 28), (self.plane_pages, 16),
                  (self.epoch, 8), (split_page, 29), (uv_base_page, 28), (uv_body_page, 28)]
        value = 0
        for field, width in fields:
            value = value << width | (field & ((1 << width) - 1))
        return value


class Memory:
    def __init__(self):
        self.beats = {}

    def read(self, addr, size):
        return b"".join(self.beats.get(a, bytes(BEAT)) for a in range(addr, addr + size, BEAT))

    def write(self, addr, data):
        for offset in range(0, len(data), BEAT):
            self.beats[addr + offset] = bytes(data[offset:offset + BEAT])


def crc_words(block):
    return [int.from_bytes(block[4 * t:4 * t + 4], "little") for t in range(16)]


class FaultFbc(model.Fbc):
    """The reference model with a write error on one burst, counted from the next master write."""

    def __init__(self):
        super().__init__()
        self.fail_after = None

    def master_write(self, addr, data, strobe=None):
        if self.fail_after == 0:
            self.fail_after = None
            self.irq |= model.IRQ_MST_WR_ERR
            return False
        if self.fail_after is not None:
            self.fail_after -= 1
        return super().master_write(addr, data, strobe)


class TilePool:
    """Client tiles of one format sorted by the length of their coded record."""

    def __init__(self, rng, code):
        self.fmt = model.fmt_of(code)
        self.rng = rng
        self.by_len = {}
        size = self.fmt.tile_bytes
        for amp in (0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 20, 24, 32, 48, 64, 96, 128, 256):
            for _ in range(24):
                base = rng.integers(0, 256, size=self.fmt.bpp)
                pixels = np.tile(base, (16, 1)) + (rng.integers(0, amp + 1, size=(16, self.fmt.bpp)) if amp else 0)
                tile = (pixels & 0xFF).astype(np.uint8).tobytes()
                if amp == 256:
                    tile = rng.integers(0, 256, size=size, dtype=np.uint8).tobytes()
                length = len(model.encode_tiles(code, np.frombuffer(tile, np.uint8))[0])
                self.by_len.setdefault(length, []).append(tile)
        self.lengths = sorted(self.by_len)

    def tile(self, lo, hi=None):
        """A tile whose record length is in [lo, hi]."""
        hi = lo if hi is None else hi
        choices = [n for n in self.lengths if lo <= n <= hi]
        if not choices:
            raise AssertionError(f"{self.fmt.name}: no record length in [{lo}, {hi}]")
        tiles = self.by_len[choices[self.rng.integers(len(choices))]]
        return tiles[self.rng.integers(len(tiles))]


class Unexpected(Exception):
    """The model chose another kind of commit than the case is built for."""


class TileCommits:
    """Old images laid out in three regions and commits on them, all from the reference model."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.fbc = FaultFbc()
        self.pools = {}
        self.desc = {}
        for surf, code in TILE_SURFACES.items():
            k = surf - min(TILE_SURFACES)
            self.desc[surf] = model.Descriptor(fmt=code, elim=1, base=(0x2000 + 0x100 * k) << 12, pages=0x10,
                                               hdr=(0x30 + k) << 12, body=(0x100 + 0x40 * k) << 12,
                                               sig=(0x38 + k) << 12, tile_elim=1)
            self.fbc.program(surf, self.desc[surf])
            self.pools[surf] = TilePool(self.np_rng, code)
        self.fbc.frame()
        self.crafted = {}
        self.initial = {}
        self.cases = []

    def fmt(self, surf):
        return model.fmt_of(TILE_SURFACES[surf])

    # OLD IMAGES

    def craft(self, surf, j, lens, slack, base, delta=0):
        """Old SB j with the given record lengths, each reservation longer by its slack."""
        pool = self.pools[surf]
        size = self.fmt(surf).tile_bytes
        data = b"".join(pool.tile(n) for n in lens)
        records = model.encode_tiles(TILE_SURFACES[surf], np.frombuffer(data, np.uint8))
        reserve = tuple(min(size, len(r) + x) for r, x in zip(records, slack))
        self.fbc.craft_sb(surf, j, data, base=base, delta=delta, reserve=reserve, fill=0xA5)
        self.crafted[(surf, j)] = bytearray(data)

    def random_lens(self, surf, lo, hi, raw=()):
        size = self.fmt(surf).tile_bytes
        return [size if t in raw else self.rng.choice([n for n in self.pools[surf].lengths if lo <= n <= hi])
                for t in range(16)]

    # COMMITS

    def change(self, surf, j, tiles, fit=True, raw=False):
        """New data of SB j with the given tiles replaced. A fitting tile codes into its reservation."""
        data = bytearray(self.crafted[(surf, j)])
        header = model.parse_header(self.fbc.dram.read(self.fbc.header_addr(surf, j), 32))
        size = self.fmt(surf).tile_bytes
        pool = self.pools[surf]
        for t in tiles:
            reserve = header.lens[t] if header.layout else size
            if raw:
                tile = pool.tile(size)
            elif fit:
                tile = pool.tile(min(pool.lengths), min(reserve, size - 1))
            else:
                tile = pool.tile(min(size, reserve + 1), size)
            data[t * size:(t + 1) * size] = tile
        return bytes(data)

    def start(self):
        """Memory as crafted, before the first commit."""
        self.initial = dict(self.fbc.dram.beats)
        self.cases = []

    def commit(self, surf, j, tiles=(), expect=None, data=None, fail=None, cut=None, war=0, **change):
        """Commit new data of SB j, with the given tiles changed. fail: a write error on that burst of the commit.
        cut: a reset after that many of its writes. expect: the commit kind the model must choose."""
        if data is None:
            data = self.change(surf, j, tiles, **change)
        d = self.desc[surf]
        fmt = self.fmt(surf)
        old_raw = self.fbc.dram.read(d.hdr_addr(j), 32)
        old = model.parse_header(old_raw)
        old_data = self.fbc.load_sb(surf, j)
        clean = copy.deepcopy(self.fbc)
        clean.write_sb(surf, j, data)
        ref = clean.last_commit
        if expect is not None and ref.kind != expect:
            raise Unexpected(f"surface {surf} SB {j}: {ref.kind} commit ({ref.reason}), expected {expect}")
        if fail is None and cut is None:
            self.fbc = clean
            done = ref
            self.crafted[(surf, j)] = bytearray(data)
        else:
            self.fbc.fail_after = fail
            self.fbc.cut_after = cut
            self.fbc.write_sb(surf, j, data)
            self.fbc.fail_after = None
            done = self.fbc.last_commit
            if done.result == "ok" or self.fbc.load_sb(surf, j) != old_data:
                raise AssertionError(f"surface {surf} SB {j}: an interrupted commit left a new image")
        code = model.encode_sb(fmt, data)
        partial = ref.kind == "partial"
        solid = ref.kind == "solid"
        eliminate = ref.kind == "eliminated"
        header = [b for b in ref.bursts if b.kind == "header"]
        new_hdr = header[0].data if header else bytes(32)
        crcs = model.tile_crcs(fmt, data)
        if partial:
            body_beats = model.partial_beats(old.lens, ref.changed)
            body_addr = d.body_addr(j, 0)
            changed = ref.changed
            lens = code.lens
        elif solid or eliminate:
            body_beats = 0
            body_addr = d.body_addr(j, ref.region)
            changed = 0 if eliminate else 0xFFFF
            lens = code.lens
        else:
            body_beats = code.body_beats
            body_addr = d.body_addr(j, ref.region)
            changed = 0xFFFF
            lens = code.lens
        ok = done.result == "ok"
        bursts = [] if eliminate else done.bursts
        case = dict(
            surf=surf, sb=j, plane=0, partial=0, solid=int(solid), body_beats=body_beats, hdr_rd_err=0,
            sig_rd_err=0, wr_err=WR_NONE, eliminate=int(eliminate), drop=int(done.result == "error"), war=war,
            lens=lens, colour=code.colour, saved=done.saved, sb_bytes=fmt.sb_bytes, counted=int(ok),
            hdr_addr=d.hdr_addr(j), sig_addr=d.sig_addr(j), body_addr=body_addr, merge_body_addr=0,
            old_hdr=old_raw, crcs=crcs, new_hdr=new_hdr,
            body=[int.from_bytes(code.body[i:i + BEAT], "little") for i in range(0, len(code.body), BEAT)],
            direct=1, commit_partial=int(partial), cut=int(cut is not None), changed=changed,
            tile_offset=model.tile_offsets(old.lens)[:16] if partial else model.tile_offsets(lens)[:16],
            packed_offset=model.tile_offsets(lens)[:16], buf_beats=code.body_beats,
            kept=16 - len(model.bits(changed)) if partial and ok else 0,
            errors=sum(not b.ok for b in bursts), bursts=bursts, kind=ref.kind, data=data)
        self.cases.append(case)
        return case

    def retry(self, surf, j, tiles, expect, tries=40, **options):
        """Commit new random tiles until the model takes the commit kind that the case is built for."""
        for _ in range(tries):
            try:
                return self.commit(surf, j, tiles, expect=expect, **options)
            except Unexpected:
                continue
        raise AssertionError(f"surface {surf} SB {j}: no {expect} commit for tiles {tiles}")

    # CASE LIST

    def build(self):
        for surf in TILE_SURFACES:
            size = self.fmt(surf).tile_bytes
            lo, hi = {1: (8, 13), 4: (20, 50), 8: (84, 118)}[self.fmt(surf).bpp]

            def slack():
                return [self.rng.randrange(0, size // 4 + 1) for _ in range(16)]

            self.craft(surf, 0, self.random_lens(surf, lo, hi), slack(), base=1)
            self.craft(surf, 1, self.random_lens(surf, lo, hi), slack(), base=2, delta=0x0F00)
            self.craft(surf, 2, self.random_lens(surf, lo, hi, raw=(10, 11)), slack(), base=0, delta=0xFFFF)
            for j in (3, 4, 5):
                self.craft(surf, j, self.random_lens(surf, lo, hi), slack(), base=j % 3)
        self.start()

        for surf in TILE_SURFACES:
            size = self.fmt(surf).tile_bytes
            # the last two changes span both signature beats, with four bursts where the beats allow
            spread = (0, 15) if size == 16 else (0, 1, 14, 15)

            # first tile alone and back, tiles on both sides of the signature beat, a full rewrite that
            # fits nowhere, a partial commit on its layout, then the same data again
            self.retry(surf, 0, (0,), "partial")
            self.retry(surf, 0, (0,), "partial")
            self.retry(surf, 0, (7, 8), "partial", war=20)
            self.commit(surf, 0, range(16), expect="full", fit=False)
            self.retry(surf, 0, (3,), "partial")
            self.commit(surf, 0, data=bytes(self.crafted[(surf, 0)]), expect="eliminated")

            # last tile alone, then a middle one, over a spread delta mask
            self.retry(surf, 1, (15,), "partial")
            self.retry(surf, 1, (7,), "partial")

            # a coded record into a raw reservation, then raw into raw
            self.retry(surf, 2, (10,), "partial")
            self.commit(surf, 2, (11,), expect="partial", raw=True)

            # a write error on the second tile burst, then the same data again
            failed = self.retry(surf, 3, spread, "partial", fail=1)
            self.commit(surf, 3, data=failed["data"])

            # a reset after two tile bursts, then another commit of the SB
            cut = self.retry(surf, 4, spread, "partial", cut=2)
            self.commit(surf, 4, data=cut["data"])

            # random tiles, whatever the model decides
            for _ in range(6):
                tiles = self.rng.sample(range(16), self.rng.randint(1, 3))
                self.commit(surf, 5, tiles, war=self.rng.choice([0, 0, 0, 9]))

        # Through the signature cache: one changed tile outgrows its reservation, so the commit is
        # full. SB 6 is crafted last, so the draws of the cases above stay as they were.
        self.cached = []
        for k, surf in enumerate(TILE_SURFACES):
            lo, hi = {1: (8, 13), 4: (20, 50), 8: (84, 118)}[self.fmt(surf).bpp]
            before = dict(self.fbc.dram.beats)
            self.craft(surf, 6, self.random_lens(surf, lo, hi), [0] * 16, base=k)
            self.initial.update({a: v for a, v in self.fbc.dram.beats.items() if before.get(a) != v})
            case = self.commit(surf, 6, (5,), expect="full", fit=False)
            case["direct"] = 0
            self.cached.append(self.cases.pop())
        self.check_reach()

    def check_reach(self):
        """Every format must see the geometry corners of a tile burst."""
        for surf in TILE_SURFACES:
            size = self.fmt(surf).tile_bytes
            seen = set()
            for c in self.cases:
                if c["surf"] != surf or not c["commit_partial"]:
                    continue
                reserve = model.parse_header(c["new_hdr"]).lens
                for t in model.bits(c["changed"]):
                    o, p = c["tile_offset"][t] % BEAT, c["packed_offset"][t] % BEAT
                    n, r = c["lens"][t], reserve[t]
                    seen.add("wrap" if o < p else "shift" if o > p else "aligned")
                    if p + n > BEAT:
                        seen.add("record across beats")
                    if o + r > BEAT:
                        seen.add("reservation across beats")
                    if n < r:
                        seen.add("padding")
                    if r == size and n < size:
                        seen.add("coded in raw reservation")
            missing = {"wrap", "shift", "record across beats", "reservation across beats", "padding",
                       "coded in raw reservation"} - seen
            if missing:
                raise AssertionError(f"surface {surf}: no partial tile burst with {sorted(missing)}")


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.desc = [Desc(s, f, e, p) for s, (f, e, p) in enumerate(SURFACES)]
        self.mem = Memory()
        self.initial = {}
        self.cases = []
        self.last_crcs = {}
        self.tiles = TileCommits(seed)

    # MEMORY PRELOAD

    def preload(self, addr, data):
        self.mem.write(addr, data)
        for offset in range(0, len(data), BEAT):
            self.initial[addr + offset] = bytes(data[offset:offset + BEAT])

    def random_lens(self, fmt):
        return tuple(self.rng.randint(2, fmt.tile_bytes) for _ in range(16))

    def old_image(self, surf, sb, crcs, **change):
        """Old signatures and a good old header that eliminate crcs, then apply the changes."""
        d = self.desc[surf]
        fmt = d.fmt(sb)
        sigs = model.sig_block(crcs)
        header = model.Header(mode=model.MODE_COMPRESSED, format=d.code, plane=d.plane(sb), sig_valid=1,
                              half=self.rng.randint(0, 1), epoch=d.epoch, lens=self.random_lens(fmt),
                              digest=model.digest(sigs), body_page=d.header_body_page(sb))
        if change.get("solid"):
            header.mode = model.MODE_SOLID
            header.lens = (0,) * 16
            header.colour = self.rng.getrandbits(8 * fmt.bpp)
        for name in ("format", "plane", "epoch", "body_page", "sig_valid", "digest", "lens"):
            if name in change:
                setattr(header, name, change[name])
        raw = bytearray(model.build_header(header))
        if change.get("bad_check"):
            raw[30] ^= 0x5A
        self.preload(d.sig_addr(sb), sigs)
        self.preload(d.hdr_addr(sb), bytes(raw))

    # ONE COMMIT

    def commit(self, surf, sb, crcs=None, solid=False, partial=False, hdr_rd_err=0, sig_rd_err=0,
               wr_err=WR_NONE, war=0):
        """hdr_rd_err: failed old header reads, 1 retried with success, 2 both failed."""
        d = self.desc[surf]
        fmt = d.fmt(sb)
        plane = d.plane(sb)
        if crcs is None:
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
        if solid:
            lens = (0,) * 16
            colour = self.rng.getrandbits(8 * fmt.bpp)
            body_beats = 0
        else:
            lens = self.random_lens(fmt)
            colour = 0
            body_beats = (sum(lens) + BEAT - 1) // BEAT
        body = [self.rng.getrandbits(256) for _ in range(body_beats)]

        old_raw = self.mem.read(d.hdr_addr(sb), 32)
        old_sig = self.mem.read(d.sig_addr(sb), 64)
        old = model.parse_header(old_raw)
        faults = set(model.header_faults(old_raw, d.code, plane))
        faulty = bool(faults)
        poison = hdr_rd_err >= 2

        eliminate = (not partial and d.elim and not poison and not sig_rd_err and not faulty
                     and old.sig_valid and old.format == d.code and old.plane == plane and old.epoch == d.epoch
                     and old.body_page == d.header_body_page(sb) and crc_words(old_sig) == crcs
                     and model.digest(old_sig) == old.digest)
        # only a corrupt header (faults 1 and 2) loses its live half
        half = 0 if ({1, 2} & faults or poison) else 1 - old.half
        sigs = model.sig_block(crcs)
        new = model.Header(mode=model.MODE_SOLID if solid else model.MODE_COMPRESSED, format=d.code,
                           plane=plane, sig_valid=1, half=half, epoch=d.epoch, lens=lens, colour=colour,
                           digest=model.digest(sigs), body_page=d.header_body_page(sb))
        new_raw = model.build_header(new)
        if new_raw[30:32] != model.check_code(new_raw).to_bytes(2, "little"):
            raise AssertionError("header check code")

        if eliminate or (wr_err == WR_POISON and not poison):
            wr_err = WR_NONE
        if not eliminate and poison and wr_err != WR_POISON:
            self.mem.write(d.hdr_addr(sb), model.POISONED_HEADER)
        if not eliminate and wr_err != WR_POISON:
            if body_beats and wr_err != WR_BODY:
                data = b"".join(beat.to_bytes(32, "little") for beat in body)
                self.mem.write(d.body_addr(sb, half), data)
            if wr_err != WR_SIG:
                self.mem.write(d.sig_addr(sb), sigs)
            if wr_err == WR_NONE:
                self.mem.write(d.hdr_addr(sb), new_raw)

        self.cases.append(dict(
            surf=surf, sb=sb, plane=plane, partial=int(partial), solid=int(solid), body_beats=body_beats,
            hdr_rd_err=hdr_rd_err, sig_rd_err=sig_rd_err, wr_err=wr_err, eliminate=int(eliminate),
            drop=int(not eliminate and wr_err != WR_NONE), war=war, lens=lens, colour=colour,
            saved=fmt.sb_bytes if eliminate else fmt.sb_bytes - BEAT * body_beats, sb_bytes=fmt.sb_bytes,
            counted=int(eliminate or wr_err == WR_NONE),
            hdr_addr=d.hdr_addr(sb), sig_addr=d.sig_addr(sb), body_addr=d.body_addr(sb, half),
            merge_body_addr=d.body_addr(sb, old.half), old_hdr=old_raw, crcs=crcs, new_hdr=new_raw,
            body=body))
        self.last_crcs[(surf, sb)] = crcs
        return eliminate

    # CASE LIST

    def build(self, random_count):
        rgba8 = 3

        def other(crcs):
            return [c ^ (1 << 7) if t == 5 else c for t, c in enumerate(crcs)]

        # rewrite of a fresh SB, then the same data, then one tile changed
        crcs = [self.rng.getrandbits(32) for _ in range(16)]
        self.commit(rgba8, 0, crcs)
        self.commit(rgba8, 0, crcs)
        self.commit(rgba8, 0, other(crcs))

        # old images built against the elimination rules
        rules = [
            (1, {}, True),
            (2, {}, False),  # one CRC differs, below
            (3, {"format": 5, "solid": True}, False),
            (4, {"epoch": (self.desc[rgba8].epoch + 1) & 0xFF}, False),
            (5, {"body_page": self.desc[rgba8].body_page + 1}, False),
            (6, {"digest": 0x1234_5678}, False),
            (7, {"bad_check": True}, False),
            (13, {"sig_valid": 0}, False),
            (16, {"lens": (0,) + (9,) * 15}, False),
            (17, {"lens": (65,) + (9,) * 15}, False),
            (18, {"lens": (64,) + (2,) * 15}, True),
        ]
        for sb, change, expect in rules:
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(rgba8, sb, crcs, **change)
            new = other(crcs) if sb == 2 else crcs
            if self.commit(rgba8, sb, new) != expect:
                raise AssertionError(f"rule case on SB {sb}")

        # elimination disabled
        crcs = [self.rng.getrandbits(32) for _ in range(16)]
        self.old_image(6, 0, crcs)
        self.commit(6, 0, crcs)

        # prefetch read errors; a header read that fails once is retried and can still eliminate
        for sb, flags, expect in ((8, dict(sig_rd_err=1), False), (9, dict(hdr_rd_err=2), False),
                                  (19, dict(hdr_rd_err=1), True)):
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(rgba8, sb, crcs)
            if self.commit(rgba8, sb, crcs, **flags) != expect:
                raise AssertionError(f"prefetch error case on SB {sb}")

        # partial buffers merge and are never eliminated
        for sb, flags in ((10, {}), (11, dict(hdr_rd_err=2)), (20, dict(hdr_rd_err=1))):
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(rgba8, sb, crcs)
            self.commit(rgba8, sb, crcs, partial=True, **flags)

        # poisoned header after two failed reads, then each write failing in turn
        for sb, flags in ((21, dict(wr_err=WR_BODY)), (22, dict(wr_err=WR_POISON)), (23, dict(wr_err=WR_SIG)),
                          (24, dict(wr_err=WR_HDR)), (25, dict(solid=True)), (26, dict(war=30)),
                          (27, dict(solid=True, wr_err=WR_POISON))):
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(rgba8, sb, crcs)
            self.commit(rgba8, sb, [c ^ 1 for c in crcs], hdr_rd_err=2, **flags)

        # signatures written without their header must not eliminate a rewrite
        first = [self.rng.getrandbits(32) for _ in range(16)]
        second = [self.rng.getrandbits(32) for _ in range(16)]
        self.commit(4, 0, first)
        self.commit(4, 0, second, wr_err=WR_BODY)
        if self.commit(4, 0, second):
            raise AssertionError("rewrite after a lost header")

        # write errors on the signatures and on the header
        self.commit(2, 0, wr_err=WR_SIG)
        self.commit(1, 0, wr_err=WR_HDR)
        self.commit(0, 1, solid=True, wr_err=WR_SIG)

        # solid SBs, and a solid rewrite that is eliminated
        crcs = [self.rng.getrandbits(32) for _ in range(16)]
        self.commit(0, 0, crcs, solid=True)
        if not self.commit(0, 0, crcs, solid=True):
            raise AssertionError("solid rewrite")

        # first writes held by a registered reader
        self.commit(rgba8, 12, war=40)
        self.commit(0, 2, solid=True, war=25)

        # random mix over every format
        for _ in range(random_count):
            surf = self.rng.randrange(6)
            sb = self.rng.randrange(14, 16) if surf == rgba8 else self.rng.randrange(3, 16)
            key = (surf, sb)
            crcs = self.last_crcs[key] if key in self.last_crcs and self.rng.random() < 0.5 else None
            self.commit(surf, sb, crcs, solid=self.rng.random() < 0.2, partial=self.rng.random() < 0.15,
                        war=self.rng.choice([0] * 8 + [5, 17]), hdr_rd_err=self.rng.choice([0] * 16 + [1, 2]))

        # VIDEO PLANES
        # Y and UV SBs of both video formats, coded and solid, each rewritten once with the same data
        for surf, sbs in ((YUV8, (1, 32 + 1)), (YUV10, (2, 16 + 3)), (YUV8_NO_Y, (0, 5))):
            for sb in sbs:
                for solid in (False, True):
                    crcs = [self.rng.getrandbits(32) for _ in range(16)]
                    self.commit(surf, sb + 8 * solid, crcs, solid=solid)
                    if not self.commit(surf, sb + 8 * solid, crcs, solid=solid):
                        raise AssertionError(f"video rewrite on surface {surf} SB {sb + 8 * solid}")

        # The old header matches in all but the plane bit. A compressed one is a format fault,
        # a solid one only fails the elimination compare. The last old header keeps the body page
        # of a surface whose UV plane started at its base, as one written before the plane moved.
        for surf, sb, change, expect in ((YUV8, 34, {}, True), (YUV8, 35, {"plane": 0}, False),
                                         (YUV8, 3, {"plane": 1}, False),
                                         (YUV10, 20, {"plane": 0, "solid": True}, False),
                                         (YUV10, 4, {"plane": 1, "solid": True}, False),
                                         (YUV10, 21, {}, True), (YUV8, 36, {"format": 7}, False),
                                         (YUV8, 38, {"body_page": self.desc[YUV8].body_page}, False)):
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(surf, sb, crcs, **change)
            if self.commit(surf, sb, crcs) != expect:
                raise AssertionError(f"plane rule case on surface {surf} SB {sb}")

        # merges of UV SBs take the old body from the UV plane's slot
        for surf, sb in ((YUV8, 37), (YUV10, 22), (YUV8_NO_Y, 12)):
            crcs = [self.rng.getrandbits(32) for _ in range(16)]
            self.old_image(surf, sb, crcs)
            self.commit(surf, sb, crcs, partial=True)

        # random mix over both planes
        for _ in range(random_count // 2):
            surf = self.rng.choice((YUV8, YUV10, YUV8_NO_Y))
            first_uv = self.desc[surf].model.first_j(1)
            sb = self.rng.choice((self.rng.randrange(first_uv + 8, first_uv + 12),
                                  self.rng.randrange(first_uv - 4, first_uv) if first_uv else 28))
            key = (surf, sb)
            crcs = self.last_crcs[key] if key in self.last_crcs and self.rng.random() < 0.5 else None
            self.commit(surf, sb, crcs, solid=self.rng.random() < 0.2, partial=self.rng.random() < 0.15,
                        war=self.rng.choice([0] * 8 + [5, 17]), hdr_rd_err=self.rng.choice([0] * 16 + [1, 2]))

        # THREE-REGION COMMITS
        # Driven into the engine by the testbench, after the cases above have drained.
        self.tiles.build()
        self.cases += self.tiles.cached + self.tiles.cases

    # FILES

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)

        def lines(name, values, digits):
            (out / name).write_text("".join(f"{v:0{digits}x}\n" for v in values))

        def le(data):
            return int.from_bytes(bytes(data), "little")

        def packed(values, width):
            return sum(v << (width * i) for i, v in enumerate(values))

        ctrl = []
        addr = []
        body = []
        direct = []
        bursts = []
        beats = []
        for c in self.cases:
            poison_err = int(c["wr_err"] == WR_POISON)
            wr_err = WR_NONE if poison_err else c["wr_err"]
            word = (c["surf"] | c["sb"] << 4 | c["partial"] << 24 | c["solid"] << 25 | c["body_beats"] << 26
                    | int(c["hdr_rd_err"] >= 1) << 33 | c["sig_rd_err"] << 34 | wr_err << 35 | c["eliminate"] << 37
                    | c["drop"] << 38 | int(c["hdr_rd_err"] >= 2) << 39 | c["war"] << 40 | c["saved"] << 48
                    | c["counted"] << 60 | poison_err << 61 | c["plane"] << 62)
            word |= le(c["lens"]) << 64 | c["colour"] << 192
            ctrl.append(word)
            addr.append(c["hdr_addr"] | c["sig_addr"] << 40 | c["body_addr"] << 80 | c["merge_body_addr"] << 120
                        | c["sb_bytes"] << 160)
            body += c["body"] + [0] * (MAX_BODY_BEATS - len(c["body"]))
            if not c.get("direct"):
                direct.append(0)
                continue
            # expected bursts of the case in issue order, and their W beats
            word = (1 | c["commit_partial"] << 1 | c["cut"] << 2 | c["changed"] << 3 | c["buf_beats"] << 19
                    | c["kept"] << 26 | c["errors"] << 31 | len(bursts) << 36 | len(c["bursts"]) << 52
                    | len(beats) << 60 | packed(c["tile_offset"], 11) << 76 | packed(c["packed_offset"], 11) << 252)
            direct.append(word)
            for b in c["bursts"]:
                bursts.append(int(b.ok) | BURST_KINDS[b.kind] << 1 | b.addr << 3 | b.beats << 43)
                strobe = np.ones(len(b.data), bool) if b.strobe is None else np.asarray(b.strobe, bool)
                for i in range(0, len(b.data), BEAT):
                    strb = sum(int(v) << k for k, v in enumerate(strobe[i:i + BEAT]))
                    beats.append(le(b.data[i:i + BEAT]) | strb << 256)
        lines("ctrl.hex", ctrl, 64)
        lines("addr.hex", addr, 44)
        lines("old_hdr.hex", [le(c["old_hdr"]) for c in self.cases], 64)
        lines("crc.hex", [le(model.sig_block(c["crcs"])) for c in self.cases], 128)
        lines("exp_hdr.hex", [le(c["new_hdr"]) for c in self.cases], 64)
        lines("body.hex", body, 64)
        lines("direct.hex", direct, 128)
        lines("bursts.hex", bursts, 16)
        lines("beats.hex", beats, 72)
        lines("desc.hex", [d.packed() for d in self.desc] + [self.tile_desc(s) for s in range(len(self.desc), 16)], 64)

        # memory images, with the three-region surfaces from the model's own memory
        initial = dict(self.initial)
        initial.update(self.tiles.initial)
        final = {a: self.mem.read(a, BEAT) for a in set(self.mem.beats) | set(self.initial)}
        final.update({a: self.tiles.fbc.dram.read(a, BEAT) for a in set(self.tiles.fbc.dram.beats)
                      | set(self.tiles.initial)})
        lines("init_addr.hex", [a // BEAT for a in sorted(initial)], 8)
        lines("init_data.hex", [le(initial[a]) for a in sorted(initial)], 64)
        lines("final_addr.hex", [a // BEAT for a in sorted(final)], 8)
        lines("final_data.hex", [le(final[a]) for a in sorted(final)], 64)
        lines("count.hex", [len(self.cases), len(initial), len(final), len(bursts), len(beats)], 8)

        # counters of the three-region surfaces from the model
        kept = [self.tiles.fbc.tile_elim_count(s) for s in range(16)]
        lines("tiles_kept.hex", kept, 8)

    def tile_desc(self, surf):
        """Descriptor of a three-region surface in the layout of the active descriptor, or zero."""
        if surf not in TILE_SURFACES:
            return 0
        d = self.tiles.desc[surf]
        page = 0xFFFFFFF
        fields = [(1, 1), (d.elim, 1), (1, 1), (0, 1), (d.fmt, 3), (d.base >> 12, 28), (d.pages, 16), (d.hdr >> 12, 28),
                  (d.body >> 12, 28), (d.sig >> 12, 28), (0, 16), (self.tiles.fbc.epoch[surf], 8),
                  ((d.base >> 12) + d.pages, 29), (d.base >> 12 & page, 28), (d.body >> 12 & page, 28)]
        value = 0
        for field, width in fields:
            value = value << width | (field & ((1 << width) - 1))
        return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=60)
    args = parser.parse_args()
    generator = Generator(args.seed)
    generator.build(args.random)
    generator.write(Path(args.out))
    eliminated = sum(c["eliminate"] for c in generator.cases)
    partial = sum(c.get("commit_partial", 0) for c in generator.cases)
    print(f"{len(generator.cases)} cases, {eliminated} eliminated, {partial} partial")


if __name__ == "__main__":
    main()
