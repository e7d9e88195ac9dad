#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "ref"))
import skf_model as model  # noqa: E402

BEAT = 32
MAX_BODY_BEATS = 64

# surface -> (surface format code, elimination enabled, chroma plane offset in pages)
SURFACES = [(0, 1, 0), (1, 1, 0), (2, 1, 0), (3, 1, 0), (4, 1, 0), (5, 1, 0), (3, 0, 0),
            (6, 1, 2), (7, 1, 2), (6, 1, 0)]
YUV8, YUV10, YUV8_NO_Y = 7, 8, 9

WR_NONE, WR_BODY, WR_SIG, WR_HDR, WR_POISON = 0, 1, 2, 3, 4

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
        fields = [(1, 1), (self.elim, 1), (self.code, 3), (self.base_page, 28), (self.size_pages, 16),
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


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.desc = [Desc(s, f, e, p) for s, (f, e, p) in enumerate(SURFACES)]
        self.mem = Memory()
        self.initial = {}
        self.cases = []
        self.last_crcs = {}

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

    # FILES

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)

        def lines(name, values, digits):
            (out / name).write_text("".join(f"{v:0{digits}x}\n" for v in values))

        def le(data):
            return int.from_bytes(bytes(data), "little")

        ctrl = []
        addr = []
        body = []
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
        lines("ctrl.hex", ctrl, 64)
        lines("addr.hex", addr, 44)
        lines("old_hdr.hex", [le(c["old_hdr"]) for c in self.cases], 64)
        lines("crc.hex", [le(model.sig_block(c["crcs"])) for c in self.cases], 128)
        lines("exp_hdr.hex", [le(c["new_hdr"]) for c in self.cases], 64)
        lines("body.hex", body, 64)
        lines("desc.hex", [d.packed() for d in self.desc] + [0] * (16 - len(self.desc)), 64)

        initial = sorted(self.initial)
        final = sorted(set(self.mem.beats) | set(self.initial))
        lines("init_addr.hex", [a // BEAT for a in initial], 8)
        lines("init_data.hex", [le(self.initial[a]) for a in initial], 64)
        lines("final_addr.hex", [a // BEAT for a in final], 8)
        lines("final_data.hex", [le(self.mem.read(a, BEAT)) for a in final], 64)
        lines("count.hex", [len(self.cases), len(initial), len(final)], 8)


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
    print(f"{len(generator.cases)} cases, {eliminated} eliminated")


if __name__ == "__main__":
    main()
