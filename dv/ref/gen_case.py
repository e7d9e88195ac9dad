#!/usr/bin/env python3
# OPS.TXT
# One operation a line, numbers in hex, "#" starts a comment. The testbench plays them in order.
#
#   desc S FMT ELIM BASE PAGES HDR BODY SIG [PLANE]   program shadow descriptor S, SURF_PLANE 0 if left out,
#                                            ELIM bit 0 elim_en, bit 1 tile_elim, bit 2 compact
#   region LO HI                             memory range that check compares in full
#   frame | inval MASK                       FRAME, or INVALIDATE of MASK, and wait for FRAME_DONE
#   write ADDR BYTES BURST FILE              full-beat INCR writes, B must be OKAY
#   read ADDR BYTES BURST FILE RESP          full-beat INCR reads against FILE, RESP 0 or 2
#   idle | check FILE [LO HI]... | poke ADDR BEAT   poll IDLE, compare memory (in up to four windows),
#                              write memory behind the block
#   expect_irq MASK                          IRQ_STATUS holds MASK, which is then cleared
#   count_reset | count_writes LO HI BEATS   master write beats into [LO, HI) since count_reset
#
#   reset                      controlled reset of the block, bus models drop open transfers, memory stays
#   reset_after_b LO HI        arm a reset at the first master B of a write that starts in [LO, HI)
#   wait_reset                 wait for the armed reset, whichever operation it cut
#   expect_status MASK VALUE CYCLES   STATUS & MASK reads VALUE on every poll for CYCLES cycles
#   wait CYCLES                idle the player
#   backpressure CLIENT DRAM   percent of cycles the client and memory models stall each channel
#   inject_write_error LO HI N SLVERR for the next N master write bursts that touch [LO, HI)
#   inject_write_error_stored LO HI N   the same, but memory keeps the beats
#   inject_read_error LO HI N  SLVERR on every beat of the next N master reads that touch [LO, HI)
#   cut_range LO HI            add a range to the writes that reset_at_write counts (up to four)
#   reset_at_write N           arm a reset at the master B of the Nth write into the cut ranges, or at
#                              the first AW into them, held unaccepted, when N is 0
#   read_either_err ADDR BYTES BURST SB OLD NEW   as read_either, or an SB reads SLVERR with zero data
#                              on all its beats and RD_HDR_ERR is set (then cleared)
#   pt_read_rates ADDR BYTES FILE   pass-through reads of 16-beat bursts on one ID, then on four IDs in
#                              turn, against FILE; the four-ID rate must be within 3 points of the other
#   read_either ADDR BYTES BURST SB OLD NEW   every SB of SB bytes reads wholly as OLD or as NEW
#   read_either_prefix ADDR BYTES BURST SB OLD NEW MASK   as read_either, and an SB whose bit is set in MASK
#                              may also read as NEW up to some beat and as OLD from there on
#   aw ID ADDR LEN SIZE BURST FILE FIRST   open a write burst, FILE lines "STRB DATA", the first
#                              FIRST beats go out now and the rest at w_rest
#   w_rest                     send the held beats of the last aw
#   ar ID ADDR LEN SIZE BURST FILE    open a read burst, FILE holds the 32-byte row of each beat and
#                              only the lanes of the transfer are compared, RRESP must be OKAY
#   sync                       wait for every open aw and ar, check B and R
#   ar_err ID ADDR LEN SIZE BURST FILE FIRST   as ar, but beats from FIRST on must be SLVERR with zero data
#   read_prefix PORT ADDR BEATS ROW OLD NEW   INCR read of BEATS rows of one SB from its row ROW on the display
#                              (PORT 0) or texture port (1), alone; every row OLD or NEW as a prefix of the W beats
#                              in row order gives, and the prefix no lower than an earlier read_prefix of the SB saw
#
#   counters S SAVED ELIM      SAVED and ELIM of surface S read over APB, exact
#   watch S SAVED ELIM         poll SAVED and ELIM of S beside the next operations, from these values on
#   unwatch SAVED ELIM         stop polling, every value read lies at or below these
#   floor QOS WFLOOR ARGAP AWGAP PTQOS   program QOS and WFLOOR, space memory AR and AW handshakes by
#                              ARGAP and AWGAP cycles, clients send AWQOS PTQOS[7:4] and ARQOS PTQOS[3:0]
#   floor_windows ADDR BYTES   1 KB noise writes over [ADDR, ADDR + BYTES) while WFLOOR is written three times at
#                              chosen window ages, then every commit AWQOS against the windows counted from reset
#   scan_write RADDR RBYTES RBURST RFILE WADDR WBYTES WBURST WFILE   linear read of RFILE beside full-beat
#                              writes of WFILE and pass-through traffic, with the master QoS checks
#
#   frame_start | frame_wait   FRAME once every open aw and ar is accepted, and its FRAME_DONE later
#   hold_r CYCLES              client RREADY low for CYCLES cycles beside the next operations
#   measure_write NAME | measure_scan NAME   the next write or read is the one that write_throughput or
#                              scan_throughput measures, and its MEASURE names end in _NAME
#
#   wreg OFFSET DATA           APB write, PSLVERR must be low
#   rreg OFFSET MASK VALUE     APB read, PRDATA & MASK must equal VALUE and PSLVERR be low
#   apb_err OFFSET             an APB write of 0 and a read of OFFSET both get PSLVERR, the read returns 0
#   dram_latency CYCLES        memory gives every B and first R beat no sooner than CYCLES cycles after the
#                              last W beat or the AR, 0 restores the default
#   pool_check FILE            dump the registers and memory ranges that FILE lists, run its checker on the
#                              dump (python3 SCRIPT FILE DUMP) and fail when it exits nonzero
#
#   texture port operations (tex_cases.py), whose reads overlap the operations that follow until tex_sync:
#   tex_reads FILE             issue the reads of FILE, each a line "ID ADDR LEN SIZE BURST" and a line
#                              "CODE OLD [NEW]" per beat (CODE 0 OKAY with OLD or NEW, 2 SLVERR with zero
#                              data, a SLVERR and b DECERR with any data, e OKAY with OLD or NEW or SLVERR
#                              with zero data)
#   tex_write ID ADDR LEN SIZE BURST EARLY   texture write burst of noise, W beats ahead of AW when EARLY is
#                              set, B must be SLVERR
#   tex_sync                   wait for every texture read and write and fail on any difference
#   tex_backpressure PCT GAP   texture RREADY and BREADY low in PCT percent of cycles, AR, AW and W
#                              withheld in GAP percent
#   tex_count_reset | tex_count_ar LO HI N | tex_count_r LO HI N   master ARs or R beats with an ID in
#                              [LO, HI] since tex_count_reset must number N (N ffff only reports them)
#   tex_measure NAME           the reads of the next tex_reads are measured at the following tex_sync
#   tex_latency NAME FILE      the reads of FILE one at a time, each from its last body beat to its first R
#   tex_clock_start | tex_clock_stop NAME PCT   display R beats a cycle between the two, PCT the target
#   tex_hdr_wait ADDR CYCLES   the header beat at ADDR must change within CYCLES cycles
#   tex_first_access ADDR      reset with a texture read of ADDR and a texture write waiting in reset
#   tex_error_range LO HI RESP   memory answers every read beat in [LO, HI) with RESP and noise, 0 clears
#   tex_header_check 0|1       the memory model's header-last check fails the run (1) or only reports
#   mst_count LO HI AR0 AR1 R0 R1   master ARs and R beats with an ID in [LO, HI] since tex_count_reset lie in
#                              [AR0, AR1] and [R0, R1], counted at once with reads still open
#   tex_grant_runs LIMIT       longest run of display header and body AR grants between texture AR grants
#                              while texture reads are open, since tex_count_reset, at most LIMIT
import argparse
import shutil
import subprocess
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import skf_model as model  # noqa: E402
from gen_vectors import (  # noqa: E402
    FP16_SPECIALS,
    beat_lines,
    boundary_lengths,
    boundary_sb,
    extreme_sb,
    flat_tiles_sb,
    from_float,
    low_bits_sb,
    smooth_sb,
    tuned_tile,
)

CLIENT_BASE = 0x10_0000_0000
HDR_BASE = 0x00_8000_0000
BODY_BASE = 0x00_9000_0000
SIG_BASE = 0x00_A000_0000
CLIENT_STRIDE = 0x100_0000
HDR_STRIDE = 0x10_0000
BODY_STRIDE = 0x100_0000
SIG_STRIDE = 0x10_0000

PT_BASE = 0x30_0000_0000
PT_SPAN = 0x10000
PT_QOS = 0x30_0002_0000  # pass-through bursts that scan_write adds, 16 of 4 beats, 128 bytes apart

RGBA8 = model.BY_NAME["RGBA8"]
NV12 = model.FMT_YUV420_8
P010 = model.FMT_YUV420_10
INCR = 1
WRAP = 2


# FRAME SOURCES


@lru_cache(maxsize=None)
def lavfi_frame(source, size=256, index=0):
    """Frame index (at one frame a second) of an ffmpeg lavfi source, as RGBA8 raster (size, size, 4)."""
    if shutil.which("ffmpeg") is None:
        sys.exit("gen_case: ffmpeg is not installed, and the lavfi test frames need it")
    command = [
        "ffmpeg", "-v", "error", "-f", "lavfi", "-i", f"{source}=size={size}x{size}:rate=1",
        "-frames:v", str(index + 1), "-pix_fmt", "rgba", "-f", "rawvideo", "-",
    ]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    frame = size * size * 4
    if len(raw) != frame * (index + 1):
        sys.exit(f"gen_case: ffmpeg returned {len(raw)} bytes for {source}")
    return np.frombuffer(raw[frame * index:], np.uint8).reshape(size, size, 4)


def client_bytes(raster):
    return model.raster_to_block_linear(raster).tobytes()


@lru_cache(maxsize=None)
def video_frame(code, source="testsrc2", size=256, zero_low_bits=False):
    """Client bytes, SURF_PLANE and pages of one NV12 or P010 frame."""
    if shutil.which("ffmpeg") is None:
        sys.exit("gen_case: ffmpeg is not installed, and the video test frames need it")
    raw = model.lavfi_video(source, size, code, zero_low_bits)
    y, uv = model.split_video(raw, size, size, code)
    return model.video_client(code, y, uv)


def frame_in(fmt, source="testsrc2"):
    fmt = model.fmt_of(fmt)
    rgba = lavfi_frame(source)
    if fmt.code == 3:
        return client_bytes(rgba)
    return client_bytes(from_float(fmt, rgba / 255.0))


# CASE WRITER


class Case:
    def __init__(self, out):
        self.out = Path(out)
        self.out.mkdir(parents=True, exist_ok=True)
        self.fbc = model.Fbc()
        self.ops = []
        self.files = 0
        self.listed = set()
        self.mark = 0
        self.client_written = 0
        self.regions = []
        self.held = False
        self.commit_mark = 0

    def file(self, suffix, lines):
        name = f"{self.files:03d}.{suffix}"
        self.files += 1
        (self.out / name).write_text("\n".join(lines) + "\n")
        return name

    def comment(self, text):
        self.ops.append(f"# {text}")

    def surface(self, s, fmt, pages, elim=1, tile_elim=0, compact=0):
        fmt = model.fmt_of(fmt)
        d = model.Descriptor(
            fmt.code, elim, CLIENT_BASE + s * CLIENT_STRIDE, pages,
            HDR_BASE + s * HDR_STRIDE, BODY_BASE + s * BODY_STRIDE, SIG_BASE + s * SIG_STRIDE, tile_elim=tile_elim,
            compact=compact,
        )
        return self.program(s, d)

    def video(self, s, code, pages, plane, elim=1, tile_elim=0, compact=0):
        d = model.Descriptor(
            code, elim, CLIENT_BASE + s * CLIENT_STRIDE, pages,
            HDR_BASE + s * HDR_STRIDE, BODY_BASE + s * BODY_STRIDE, SIG_BASE + s * SIG_STRIDE, plane=plane,
            tile_elim=tile_elim, compact=compact,
        )
        return self.program(s, d)

    def program(self, s, d):
        self.fbc.program(s, d)
        cfg = d.elim | d.tile_elim << 1 | d.compact << 2
        line = f"desc {s:x} {d.fmt:x} {cfg:x} {d.base:x} {d.pages:x} {d.hdr:x} {d.body:x} {d.sig:x}"
        if d.plane:
            line += f" {d.plane:x}"
        self.ops.append(line)
        if s not in self.listed:
            self.listed.add(s)
            for lo, span in ((d.hdr, HDR_STRIDE), (d.body, BODY_STRIDE), (d.sig, SIG_STRIDE)):
                self.ops.append(f"region {lo:x} {lo + span:x}")
        return d

    def frame(self):
        self.fbc.frame()
        self.ops.append("frame")

    def frame_start(self):
        self.fbc.frame()
        self.ops.append("frame_start")

    def frame_wait(self):
        self.ops.append("frame_wait")

    def hold_r(self, cycles):
        self.ops.append(f"hold_r {cycles:x}")

    def measure(self, kind, name):
        self.ops.append(f"measure_{kind} {name}")

    def inval(self, mask):
        self.fbc.invalidate(mask)
        self.ops.append(f"inval {mask:x}")

    def write(self, addr, data, burst=1024, emit=True):
        outcomes = self.fbc.write(addr, data)
        self.client_written += len(data)
        if emit:
            self.ops.append(f"write {addr:x} {len(data):x} {burst:x} {self.file('hex', beat_lines(data))}")
        return outcomes

    def read(self, addr, size, burst=1024):
        data, resp = self.fbc.read(addr, size)
        self.ops.append(f"read {addr:x} {size:x} {burst:x} {self.file('hex', beat_lines(data))} {resp:x}")
        return data, resp

    def idle(self):
        self.fbc.pool_quiet()
        self.ops.append("idle")

    def check(self, only=None):
        """Memory image of every listed region, or of the regions in only, which the testbench compares."""
        regions = []
        for s in self.listed:
            regions += [(HDR_BASE + s * HDR_STRIDE, HDR_BASE + (s + 1) * HDR_STRIDE),
                        (BODY_BASE + s * BODY_STRIDE, BODY_BASE + (s + 1) * BODY_STRIDE),
                        (SIG_BASE + s * SIG_STRIDE, SIG_BASE + (s + 1) * SIG_STRIDE)]
        regions += self.regions
        if only is not None:
            assert len(only) <= 4
            regions = only
        lines = [f"{addr:010x} {data[::-1].hex()}" for addr, data in self.fbc.dram.image(regions)]
        windows = "".join(f" {lo:x} {hi:x}" for lo, hi in only or ())
        self.ops.append(f"check {self.file('img', lines)}{windows}")

    def poke(self, addr, data):
        self.fbc.dram.write(addr, data, poke=True)
        self.ops.append(f"poke {addr:x} {beat_lines(data)[0]}")

    def expect_irq(self, mask):
        if self.fbc.irq & mask != mask:
            raise AssertionError(f"model raised interrupts {self.fbc.irq:#x}, case expects {mask:#x}")
        self.fbc.clear_irq(mask)
        self.ops.append(f"expect_irq {mask:x}")

    def wreg(self, offset, value):
        self.fbc.write_reg(offset, value)
        self.ops.append(f"wreg {offset:x} {value & 0xFFFFFFFF:x}")

    def rreg(self, offset, mask=0xFFFFFFFF, expected=None):
        """APB read of a register against the model's value."""
        value = self.fbc.read_reg(offset) & mask
        if expected is not None and value != expected:
            raise AssertionError(f"model reads {value:#x} at {offset:#x}, case expects {expected:#x}")
        self.ops.append(f"rreg {offset:x} {mask:x} {value:x}")
        return value

    def apb_err(self, offset):
        self.ops.append(f"apb_err {offset:x}")

    def dram_latency(self, cycles):
        self.ops.append(f"dram_latency {cycles:x}")

    def pool_check(self, lines):
        self.ops.append(f"pool_check {self.file('pool', lines)}")

    def count_reset(self):
        self.mark = len(self.fbc.dram.log)
        self.commit_mark = len(self.fbc.commits)
        self.ops.append("count_reset")

    def count_bursts(self, lo, hi, expected=None):
        """Master write bursts of commits since count_reset whose first beat lies in [lo, hi)."""
        bursts = sum(1 for commit in self.fbc.commits[self.commit_mark:] for burst in commit.bursts
                     if lo <= burst.addr < hi)
        if expected is not None and bursts != expected:
            raise AssertionError(f"model issued {bursts} bursts into [{lo:#x}, {hi:#x}), case expects {expected}")
        self.ops.append(f"count_bursts {lo:x} {hi:x} {bursts:x}")
        return bursts

    def measure_bytes(self, name):
        """Memory bytes written since count_reset, reported by the testbench and compared with the model."""
        written = (len(self.fbc.dram.log) - self.mark) * model.BEAT
        self.ops.append(f"measure_bytes {name} {written:x}")
        return written

    def first_access(self):
        self.ops.append("first_access")

    def count_writes(self, lo, hi, expected=None):
        beats = self.fbc.dram.count(lo, hi, self.mark)
        if expected is not None and beats != expected:
            raise AssertionError(f"model wrote {beats} beats into [{lo:#x}, {hi:#x}), case expects {expected}")
        self.ops.append(f"count_writes {lo:x} {hi:x} {beats:x}")
        return beats

    def count_surface(self, d, expected=None):
        total = 0
        for lo, span in ((d.hdr, HDR_STRIDE), (d.body, BODY_STRIDE), (d.sig, SIG_STRIDE)):
            total += self.count_writes(lo, lo + span, expected)
        return total

    def region(self, lo, hi):
        self.regions.append((lo, hi))
        self.ops.append(f"region {lo:x} {hi:x}")

    def reset(self):
        self.fbc.reset()
        self.ops.append("reset")

    def reset_after_b(self, lo, hi):
        self.ops.append(f"reset_after_b {lo:x} {hi:x}")

    def wait_reset(self):
        self.fbc.reset()
        self.ops.append("wait_reset")

    def expect_status(self, mask, value, cycles=0):
        self.ops.append(f"expect_status {mask:x} {value:x} {cycles:x}")

    def wait(self, cycles):
        self.ops.append(f"wait {cycles:x}")

    def backpressure(self, client, dram):
        self.ops.append(f"backpressure {client:x} {dram:x}")

    def inject_write_error(self, lo, hi, count):
        self.fbc.write_errors.append([lo, hi, count])
        self.ops.append(f"inject_write_error {lo:x} {hi:x} {count:x}")

    def read_either(self, addr, old, new, sb_bytes, burst=1024):
        assert len(old) == len(new)
        old_file = self.file("hex", beat_lines(old))
        new_file = self.file("hex", beat_lines(new))
        self.ops.append(f"read_either {addr:x} {len(new):x} {burst:x} {sb_bytes:x} {old_file} {new_file}")

    def read_either_prefix(self, addr, old, new, sb_bytes, prefix_sbs, burst=1024):
        """As read_either, and the SBs of prefix_sbs (indexes from addr) may read as any prefix of their write."""
        assert len(old) == len(new) and all(0 <= k < min(64, len(new) // sb_bytes) for k in prefix_sbs)
        old_file = self.file("hex", beat_lines(old))
        new_file = self.file("hex", beat_lines(new))
        mask = sum(1 << k for k in set(prefix_sbs))
        self.ops.append(f"read_either_prefix {addr:x} {len(new):x} {burst:x} {sb_bytes:x} {old_file} {new_file} "
                        f"{mask:x}")

    def read_either_err(self, addr, old, new, sb_bytes, burst=1024):
        assert len(old) == len(new)
        old_file = self.file("hex", beat_lines(old))
        new_file = self.file("hex", beat_lines(new))
        self.ops.append(f"read_either_err {addr:x} {len(new):x} {burst:x} {sb_bytes:x} {old_file} {new_file}")

    def inject_read_error(self, lo, hi, count):
        self.fbc.read_errors.append([lo, hi, count])
        self.ops.append(f"inject_read_error {lo:x} {hi:x} {count:x}")

    def inject_write_error_stored(self, lo, hi, count):
        self.fbc.write_errors.append([lo, hi, count])
        self.ops.append(f"inject_write_error_stored {lo:x} {hi:x} {count:x}")

    def reset_at_write(self, ranges, writes):
        for lo, hi in ranges:
            self.ops.append(f"cut_range {lo:x} {hi:x}")
        self.ops.append(f"reset_at_write {writes:x}")

    def pt_read_rates(self, addr, size):
        name = self.file("hex", beat_lines(self.fbc.dram.read(addr, size)))
        self.ops.append(f"pt_read_rates {addr:x} {size:x} {name}")

    def client_view(self, row):
        """The 32 bytes a read beat of this row returns: decoded surface bytes or plain memory."""
        try:
            self.fbc.locate(row)
        except ValueError:
            return self.fbc.dram.read(row, model.BEAT)
        data, resp = self.fbc.read(row, model.BEAT)
        assert resp == 0
        return data

    def aw(self, axi_id, addr, size, burst, beats, first=None):
        """beats: (strobe, 32 data bytes) per beat. Surface writes are full-strobe INCR bursts of 32-byte beats."""
        assert not self.held
        lines = [f"{strb:08x} {data[::-1].hex()}" for strb, data in beats]
        first = len(beats) if first is None else first
        self.held = first < len(beats)
        name = self.file("hex", lines)
        self.ops.append(f"aw {axi_id:x} {addr:x} {len(beats) - 1:x} {size:x} {burst:x} {name} {first:x}")
        try:
            self.fbc.locate(addr)
            surface = True
        except ValueError:
            surface = False
        if surface:
            assert burst == INCR and size == 5 and all(strb == 0xFFFFFFFF for strb, _ in beats)
            self.write(addr, b"".join(data for _, data in beats), 0, emit=False)
            return
        for beat, (strb, data) in zip(beat_addrs(addr, len(beats), size, burst), beats):
            row = beat & ~31
            if strb == 0:
                continue
            merged = bytearray(self.fbc.dram.read(row, model.BEAT))
            for lane in range(model.BEAT):
                if strb >> lane & 1:
                    merged[lane] = data[lane]
            self.fbc.dram.write(row, bytes(merged))

    def w_rest(self):
        assert self.held
        self.held = False
        self.ops.append("w_rest")

    def ar(self, axi_id, addr, length, size, burst):
        rows = [self.client_view(beat & ~31) for beat in beat_addrs(addr, length, size, burst)]
        name = self.file("hex", [row[::-1].hex() for row in rows])
        self.ops.append(f"ar {axi_id:x} {addr:x} {length - 1:x} {size:x} {burst:x} {name}")

    def sync(self):
        assert not self.held
        self.ops.append("sync")

    def counters(self, s, tiles=False):
        """SAVED and ELIM of surface s, and TILE_ELIM with tiles set."""
        saved, elim = self.fbc.counters(s)
        line = f"counters {s:x} {saved:x} {elim:x}"
        if tiles:
            line += f" {self.fbc.tile_elim_count(s):x}"
        self.ops.append(line)
        return saved, elim

    def watch(self, s):
        saved, elim = self.fbc.counters(s)
        self.ops.append(f"watch {s:x} {saved:x} {elim:x}")

    def unwatch(self, s):
        saved, elim = self.fbc.counters(s)
        self.ops.append(f"unwatch {saved:x} {elim:x}")

    def floor(self, qos, window, floor, ar_gap, aw_gap, pt_aw_qos, pt_ar_qos):
        self.ops.append(f"floor {qos:x} {floor << 16 | window:x} {ar_gap:x} {aw_gap:x} {pt_aw_qos << 4 | pt_ar_qos:x}")

    def scan_write(self, read_addr, size, write_addr, data, read_burst=1024, write_burst=1024):
        shown, resp = self.fbc.read(read_addr, size)
        assert resp == 0
        outcomes = self.write(write_addr, data, write_burst, emit=False)
        # Memory stores the testbench's pass-through writes as well, so they count among the beats written.
        self.fbc.dram.log += [PT_QOS + 128 * burst + model.BEAT * beat for burst in range(16) for beat in range(4)]
        read_file = self.file("hex", beat_lines(shown))
        write_file = self.file("hex", beat_lines(data))
        self.ops.append(f"scan_write {read_addr:x} {size:x} {read_burst:x} {read_file} "
                        f"{write_addr:x} {len(data):x} {write_burst:x} {write_file}")
        return outcomes

    def save(self):
        (self.out / "ops.txt").write_text("\n".join(self.ops) + "\n")
        written = len(self.fbc.dram.log) * model.BEAT
        print(f"{self.out.name}: dram_write_bytes {written} client_bytes {self.client_written}")


# AXI BURSTS


def beat_addrs(addr, length, size, burst):
    step = 1 << size
    if burst == WRAP:
        total = step * length
        low = addr & ~(total - 1)
        return [low + ((addr - low + i * step) & (total - 1)) for i in range(length)]
    return [addr] + [(addr & ~(step - 1)) + i * step for i in range(1, length)]


def lane_strobe(addr, size):
    first = addr % model.BEAT
    last = (first & ~((1 << size) - 1)) + (1 << size) - 1
    return ((1 << (last + 1)) - 1) & ~((1 << first) - 1)


def random_burst(rng, lo, hi, kind):
    """(addr, length, size, burst) inside [lo, hi), which is aligned to its power-of-two size.
    kind: full, long, narrow, unaligned or wrap."""
    if kind == "wrap":
        size = int(rng.integers(0, 6))
        length = int(rng.choice([2, 4, 8, 16]))
        total = length << size
        base = lo + total * int(rng.integers(0, (hi - lo) // total))
        return base + (int(rng.integers(0, length)) << size), length, size, WRAP
    size = 5 if kind in ("full", "long") else int(rng.integers(0, 5 if kind == "narrow" else 6))
    if kind == "unaligned":
        addr = lo + int(rng.integers(0, hi - lo))
    else:
        addr = lo + (int(rng.integers(0, (hi - lo) >> size)) << size)
    aligned = addr & ~((1 << size) - 1)
    room = (min(hi, (aligned | 0xFFF) + 1) - aligned) >> size
    if kind == "long" and room > 16:
        return addr, int(rng.integers(17, min(room, 128) + 1)), size, INCR
    return addr, int(rng.integers(1, min(room, 64) + 1)), size, INCR


def random_beats(rng, addr, length, size, burst, strobes):
    beats = []
    for beat in beat_addrs(addr, length, size, burst):
        lanes = lane_strobe(beat, size)
        strb = lanes & int(rng.integers(0, 1 << 32)) if strobes else lanes
        beats.append((strb, rng.integers(0, 256, model.BEAT, dtype=np.uint8).tobytes()))
    return beats


def sb_beats(data):
    return [(0xFFFFFFFF, bytes(data[i:i + model.BEAT])) for i in range(0, len(data), model.BEAT)]


# CASES


def write_frame(case, d, data, burst=1024, read_burst=2048):
    case.count_reset()
    case.write(d.base, data, burst)
    case.idle()
    case.count_surface(d)
    case.check()
    case.read(d.base, len(data), read_burst)


def frame_case(fmt, source="testsrc2", burst=1024):
    def run(case, rng):
        data = frame_in(fmt, source)
        d = case.surface(0, fmt, len(data) // 4096)
        case.frame()
        write_frame(case, d, data, burst)
    return run


def frame_rgba16f(case, rng):
    rgba = lavfi_frame("testsrc2") / 255.0
    exposure = np.geomspace(0.25, 64.0, 256)[None, :, None]
    hdr = np.concatenate([rgba[..., :3] * exposure, np.ones((256, 256, 1))], axis=-1)
    data = client_bytes(hdr.astype(np.float16).view(np.uint8).reshape(256, 256, 8))
    d = case.surface(0, "RGBA16F", len(data) // 4096)
    case.frame()
    write_frame(case, d, data, 2048)


def elim_second_frame(case, rng):
    data = frame_in(RGBA8)
    d = case.surface(0, RGBA8, len(data) // 4096)
    case.frame()
    write_frame(case, d, data)
    case.comment("identical second frame")
    case.count_reset()
    outcomes = case.write(d.base, data, 512)
    assert set(outcomes) == {"eliminated"}
    case.idle()
    case.count_surface(d, 0)
    case.check()
    case.read(d.base, len(data), 4096)


def elim_four_sbs(case, rng):
    data = np.concatenate([smooth_sb(RGBA8, rng) for _ in range(4)]).tobytes()
    d = case.surface(0, RGBA8, 1)
    case.frame()
    write_frame(case, d, data, 1024, 1024)
    case.comment("identical second frame")
    case.count_reset()
    assert set(case.write(d.base, data, 1024)) == {"eliminated"}
    case.idle()
    case.count_surface(d, 0)
    case.check()
    case.read(d.base, len(data), 1024)


def frame_counters(case, rng):
    data = frame_in(RGBA8)
    d = case.surface(0, RGBA8, len(data) // 4096)
    case.surface(1, RGBA8, 4)
    case.frame()
    quiet = (1, 15)
    for s in (0,) + quiet:
        case.counters(s)

    case.comment("first frame, counters polled while the SBs commit")
    case.watch(0)
    assert set(case.write(d.base, data, 1024)) == {"written"}
    case.idle()
    case.unwatch(0)
    for s in (0,) + quiet:
        case.counters(s)
    case.check()

    case.comment("identical second frame")
    saved, elim = case.fbc.counters(0)
    case.watch(0)
    assert set(case.write(d.base, data, 512)) == {"eliminated"}
    case.idle()
    case.unwatch(0)
    assert case.fbc.counters(0) == (saved + d.sb_count * RGBA8.sb_bytes, elim + d.sb_count)
    for s in (0,) + quiet:
        case.counters(s)
    case.read(d.base, len(data), 2048)

    case.comment("FRAME keeps the counters, reset clears them")
    case.frame()
    case.counters(0)
    case.reset()
    case.counters(0)


def scan_beside_writes(case, window, floor, aw_gap):
    """A display scan of surface 0 beside full-SB writes to surface 1, with the write floor and memory pacing given.

    Every class gets its own QoS value: display 0xA, commit 0x3, urgent 0xD, write-side 0x5 and pass-through 0x6
    on AW and 0x9 on AR. Memory takes one AR in 20 cycles, which is less than the scan asks for, so the write side
    gets reads only through the floor.
    """
    shown = frame_in(RGBA8, "mandelbrot")
    drawn = frame_in(RGBA8, "yuvtestsrc")
    d0 = case.surface(0, RGBA8, len(shown) // 4096)
    d1 = case.surface(1, RGBA8, len(drawn) // 4096)
    case.frame()
    write_frame(case, d0, shown)

    case.comment(f"display scan of surface 0 beside full-SB writes to surface 1, AW gap {aw_gap}")
    case.floor(0x5D3A, window, floor, 20, aw_gap, 0x6, 0x9)
    assert set(case.scan_write(d0.base, len(shown), d1.base, drawn)) == {"written"}
    case.idle()
    case.check()
    return d1, drawn


def qos_floor(case, rng):
    d1, drawn = scan_beside_writes(case, 512, 40, 8)
    case.read(d1.base, len(drawn), 2048)


def qos_floor_window(case, rng):
    # Memory takes every AW at once, so a commit AW is offered right after its grant and its AWQOS pins the
    # window length.
    scan_beside_writes(case, 300, 30, 0)


def noise_rgba8(case, rng):
    data = rng.integers(0, 256, 16 * 4096, dtype=np.uint8).tobytes()
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, data, 256)


def raw_boundary(case, rng):
    # RGBA8 cannot code to exactly T bytes, so RG8 carries the length T tiles.
    for s, name, pages in ((0, "RGBA8", 2), (1, "RG8", 1), (2, "RGBA16F", 2)):
        fmt = model.BY_NAME[name]
        count = pages * 4096 // fmt.sb_bytes
        sbs = [boundary_sb(fmt, rng) for _ in range(count - 1)]
        edge = smooth_sb(fmt, rng).reshape(16, fmt.tile_bytes)
        lengths = boundary_lengths(fmt)
        for t in range(0, 16, 2):
            edge[t] = tuned_tile(fmt, lengths[(t // 2) % len(lengths)], rng)
        sbs.append(edge.reshape(-1))
        data = np.concatenate(sbs).tobytes()
        d = case.surface(s, fmt, pages)
        case.frame()
        write_frame(case, d, data, 512, 1024)


def solid_pixel(fmt, pixel):
    return np.tile(np.asarray(pixel, np.uint8), 256)


def solid_sbs(case, rng):
    fmt = RGBA8
    sbs = [solid_pixel(fmt, rng.integers(0, 256, 4)) for _ in range(10)]
    sbs += [solid_pixel(fmt, [0, 0, 0, 0]), solid_pixel(fmt, [0, 0, 0, 0])]
    for _ in range(2):
        nearly = solid_pixel(fmt, rng.integers(0, 256, 4))
        nearly[rng.integers(0, fmt.sb_bytes)] ^= 0x01
        sbs.append(nearly)
    sbs += [flat_tiles_sb(fmt, rng) for _ in range(2)]
    first = np.concatenate(sbs)
    d0 = case.surface(0, fmt, 4)

    r8 = np.concatenate([solid_pixel("R8", [rng.integers(0, 256)]) for _ in range(16)])
    d1 = case.surface(1, "R8", 1)
    specials = FP16_SPECIALS.astype("<u2").view(np.uint8)
    nan_pixel = np.array([0x7E55, 0x7C01, 0xFE00, 0x3C00], "<u2").view(np.uint8)
    fp16 = np.concatenate([solid_pixel("RGBA16F", nan_pixel), solid_pixel("RGBA16F", specials[10:18])])
    d2 = case.surface(2, "RGBA16F", 1)
    case.frame()

    for d, data in ((d0, first), (d1, r8), (d2, fp16)):
        write_frame(case, d, data.tobytes(), 1024, 1024)

    case.comment("new colours, solid and compressed swapped")
    second = first.reshape(16, -1).copy()
    for k in (0, 1, 2, 3):
        second[k] = solid_pixel(fmt, rng.integers(0, 256, 4))
    second[4] = flat_tiles_sb(fmt, rng)
    second[12] = solid_pixel(fmt, [9, 8, 7, 6])
    second = second.reshape(-1).tobytes()
    write_frame(case, d0, second, 256, 1024)

    case.comment("same data again")
    case.count_reset()
    assert set(case.write(d0.base, second, 1024)) == {"eliminated"}
    case.idle()
    case.count_surface(d0, 0)

    case.comment("partial write over a solid SB")
    addr = d0.base + 5 * fmt.sb_bytes + 256
    assert case.write(addr, rng.integers(0, 256, 256, dtype=np.uint8).tobytes(), 256) == ["merged"]
    case.frame()
    case.idle()
    case.check()
    case.read(d0.base, 4 * 4096, 1024)


def fp16_specials(case, rng):
    fmt = model.BY_NAME["RGBA16F"]
    numpy_values = np.array(
        [np.nan, -np.nan, np.inf, -np.inf, 0.0, -0.0, 2.0**-24, -(2.0**-24), 2.0**-14 - 2.0**-24, 65504.0,
         -65504.0, 1.0, 2.0**-20, -(2.0**-17), 0.5, -2.0], np.float16,
    ).view(np.uint16)
    tile = np.concatenate([numpy_values, FP16_SPECIALS, rng.permutation(numpy_values), FP16_SPECIALS[::-1]])
    tile = tile.astype("<u2").view(np.uint8)

    sb0 = smooth_sb(fmt, rng).reshape(16, -1)
    sb0[5] = tile
    y, x = np.mgrid[0:16, 0:16] / 15.0
    signed = np.stack([x - 0.5, 0.5 - y, (x - y) * 2.0**-13, np.ones_like(x)], axis=-1)
    sb2 = model.raster_to_block_linear(signed.astype(np.float16).view(np.uint8).reshape(16, 16, 8))
    sb1 = rng.choice(FP16_SPECIALS, 1024).astype("<u2").view(np.uint8)
    sb3 = solid_pixel(fmt, np.array([0x7D23, 0xFC01, 0x8000, 0x0001], "<u2").view(np.uint8))
    data = np.concatenate([sb0.reshape(-1), sb1, sb2, sb3]).tobytes()

    d = case.surface(0, fmt, 2)
    case.frame()
    write_frame(case, d, data, 2048, 512)
    case.read(d.base + 5 * fmt.tile_bytes, fmt.tile_bytes, 128)


def frame_format_change(case, rng):
    case.comment("RGBA8 frame, then R8 on the same buffers")
    data = frame_in(RGBA8)
    pages = len(data) // 4096
    d0 = case.surface(0, RGBA8, pages)
    case.frame()
    write_frame(case, d0, data)
    d0 = case.surface(0, "R8", pages)
    case.frame()
    case.count_reset()
    assert "eliminated" not in case.write(d0.base, data, 1024)
    case.idle()
    case.count_writes(d0.hdr, d0.hdr + HDR_STRIDE, d0.sb_count)
    case.check()
    case.read(d0.base, len(data), 1024)

    # 256 descriptor changes bring the epoch back to its old value, so only the
    # format differs when the solid SBs are written again.
    case.comment("RGBA8 to RGB10A2 with the epoch wrapped")
    bars = frame_in(RGBA8, "smptebars")
    d1 = case.surface(1, RGBA8, pages)
    case.frame()
    write_frame(case, d1, bars)
    epoch = case.fbc.epoch[1]
    step = model.Descriptor(4, d1.elim, d1.base, pages, d1.hdr, d1.body, d1.sig)
    case.program(1, step)
    case.frame()
    for i in range(255):
        case.program(1, model.Descriptor(4, d1.elim, d1.base, pages + (1, 2, 0)[i % 3], d1.hdr, d1.body, d1.sig))
        case.frame()
    assert case.fbc.epoch[1] == epoch and case.fbc.active[1] == step
    solid = [k for k in range(d1.sb_count)
             if model.parse_header(case.fbc.dram.read(d1.hdr + 32 * k, 32)).mode == model.MODE_SOLID]
    assert solid, "smptebars gave no solid SB"
    case.count_reset()
    assert set(case.write(d1.base, bars, 1024)) == {"written"}
    case.idle()
    case.count_writes(d1.hdr, d1.hdr + HDR_STRIDE, d1.sb_count)
    case.check()
    case.read(d1.base, len(bars), 1024)


def corrupt_header(case, rng):
    data = frame_in(RGBA8)[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, data)

    headers = [case.fbc.dram.read(d.hdr + 32 * k, 32) for k in range(16)]
    compressed = [k for k in range(16) if model.parse_header(headers[k]).mode == model.MODE_COMPRESSED]
    solid = [k for k in range(16) if model.parse_header(headers[k]).mode == model.MODE_SOLID]
    bad_check, reserved_mode, bad_format, zero_length, harmless = compressed[:5]

    case.comment("faulty headers, one per fault")
    raw = bytearray(headers[bad_check])
    raw[20] ^= 0x10
    case.poke(d.hdr + 32 * bad_check, bytes(raw))
    for k, change in ((reserved_mode, dict(mode=3)), (bad_format, dict(format=0))):
        header = model.parse_header(headers[k])
        for field, value in change.items():
            setattr(header, field, value)
        case.poke(d.hdr + 32 * k, model.build_header(header))
    header = model.parse_header(headers[zero_length])
    header.lens = header.lens[:4] + (0,) + header.lens[5:]
    case.poke(d.hdr + 32 * zero_length, model.build_header(header))

    case.comment("reserved bit 239, sig_valid, epoch and body_page never fault")
    header = model.parse_header(headers[harmless])
    header.reserved, header.sig_valid, header.epoch, header.body_page = 0x2, 0, header.epoch ^ 0x5A, 0x1234567
    case.poke(d.hdr + 32 * harmless, model.build_header(header))
    if solid:
        header = model.parse_header(headers[solid[0]])
        header.format, header.reserved = 5, 0x1F
        case.poke(d.hdr + 32 * solid[0], model.build_header(header))
    case.inval(0x1)

    faulty = {bad_check, reserved_mode, bad_format, zero_length}
    for k in range(16):
        _, resp = case.read(d.base + k * 1024, 1024, 512)
        assert resp == (2 if k in faulty else 0)
    case.expect_irq(model.IRQ_RD_HDR_ERR)

    case.comment("full rewrite and partial merge over faulty headers")
    fresh = smooth_sb(RGBA8, rng).tobytes()
    case.write(d.base + bad_check * 1024, fresh, 1024)
    assert case.write(d.base + reserved_mode * 1024 + 512, fresh[:256], 256) == ["merged"]
    case.frame()
    case.idle()
    case.expect_irq(model.IRQ_MERGE_HDR_ERR)
    case.check()
    for k in (bad_check, reserved_mode):
        case.read(d.base + k * 1024, 1024, 1024)


def invalidate_clear(case, rng):
    data = frame_in(RGBA8)[:64 * 1024]
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, data)

    case.comment("clear the header buffer behind the block")
    for k in range(d.sb_count):
        case.poke(d.hdr + 32 * k, bytes(32))
    case.inval(0x1)
    cleared, resp = case.read(d.base, len(data), 1024)
    assert resp == 0 and not any(cleared)

    case.comment("same frame again")
    case.count_reset()
    assert "eliminated" not in case.write(d.base, data, 1024)
    case.idle()
    case.count_writes(d.hdr, d.hdr + HDR_STRIDE, d.sb_count)
    case.check()
    back, _ = case.read(d.base, len(data), 2048)
    assert back == data


def passthrough(case, rng):
    case.backpressure(30, 20)
    d0 = case.surface(0, RGBA8, 4)
    d1 = case.surface(1, "R8", 1)
    case.frame()
    case.region(PT_BASE, PT_BASE + PT_SPAN)
    rgba = frame_in(RGBA8, "smptebars")[:16 * 1024]
    grey = frame_in("R8")[:4096]
    surface_writes = {
        1: [(d0.base + k * 1024, rgba[k * 1024:(k + 1) * 1024]) for k in range(8)]
        + [(d1.base + k * 256, grey[k * 256:(k + 1) * 256]) for k in range(8)],
        2: [(d0.base + k * 1024, rgba[k * 1024:(k + 1) * 1024]) for k in range(8, 16)]
        + [(d1.base + k * 256, grey[k * 256:(k + 1) * 256]) for k in range(8, 16)],
    }
    surface_reads = {
        2: [(d0.base, 8 * 1024), (d1.base, 8 * 256)],
        3: [(d0.base + 8 * 1024, 8 * 1024), (d1.base + 8 * 256, 8 * 256)],
    }

    # 4 KB, 1 KB and 512-byte chunks, each aligned to its size
    sizes = [4096] * 4 + [1024] * 8 + [512] * 16
    chunks, offset = [], 0
    for size in sizes:
        chunks.append((PT_BASE + offset, PT_BASE + offset + size))
        offset += size
    assert offset <= PT_SPAN
    first, second = chunks[0::2], chunks[1::2]
    pt_kinds = ["long", "narrow", "unaligned", "wrap", "full"]

    def pt_writes(targets, strobes):
        items = []
        for lo, hi in targets:
            kinds = ["long"] if hi - lo == 4096 else list(rng.choice(pt_kinds[1:], 2))
            for kind in kinds:
                items.append(("pw", lo, hi, kind, strobes))
        return items

    def pt_reads(targets, count):
        items = []
        for lo, hi in targets:
            for kind in rng.choice(pt_kinds, count):
                items.append(("pr", lo, hi, str(kind)))
        return items

    def surface_items(phase):
        items = [("sw", addr, data) for addr, data in surface_writes.get(phase, [])]
        for base, size in surface_reads.get(phase, []):
            for kind in rng.choice(pt_kinds, 6):
                items.append(("sr", base, base + size, str(kind)))
        return items

    def play(items):
        # ID 15 keeps switching between surface and pass-through bursts; the rest spread over 0 to 14.
        order = [items[i] for i in rng.permutation(len(items))]
        surface = [i for i, item in enumerate(order) if item[0][0] == "s"]
        plain = [i for i, item in enumerate(order) if item[0][0] == "p"]
        switching = set(surface[0::3] + plain[0::3])
        for i, item in enumerate(order):
            axi_id = 15 if i in switching else int(rng.integers(0, 4) if item[0][0] == "s" else rng.integers(4, 15))
            if item[0] == "sw":
                addr, data = item[1], item[2]
                case.aw(axi_id, addr, 5, INCR, sb_beats(data))
            elif item[0] == "pw":
                addr, length, size, burst = random_burst(rng, item[1], item[2], item[3])
                case.aw(axi_id, addr, size, burst, random_beats(rng, addr, length, size, burst, item[4]))
            else:
                addr, length, size, burst = random_burst(rng, item[1], item[2], item[3])
                case.ar(axi_id, addr, length, size, burst)
        case.sync()

    case.comment("surface and pass-through writes")
    play(surface_items(1) + pt_writes(first, False))
    case.comment("reads of the first writes beside new writes")
    play(surface_items(2) + pt_writes(second, True) + pt_reads(first, 3))
    case.comment("strobed rewrites of the first chunks beside reads of the second")
    play(surface_items(3) + pt_writes(first, True) + pt_reads(second, 3))

    case.comment("whole read-back")
    for lo, hi in chunks:
        for addr in range(lo, hi, 2048):
            length = min(hi - addr, 2048) // 32
            case.ar(int(rng.integers(0, 16)), addr, length, 5, INCR)
    for base, size in ((d0.base, 16 * 1024), (d1.base, 4096)):
        for addr in range(base, base + size, 2048):
            case.ar(int(rng.integers(0, 16)), addr, 64, 5, INCR)
    case.sync()
    case.idle()
    case.check()


def passthrough_w_late(case, rng):
    data = frame_in(RGBA8)[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, data)
    y = 6
    fresh = smooth_sb(RGBA8, rng).tobytes()
    case.region(PT_BASE, PT_BASE + PT_SPAN)

    # Part one of the 32-beat pass-through burst is complete; part two waits for the client.
    case.comment("full write of SB Y, then a pass-through burst held after 20 beats")
    case.write(d.base + y * 1024, fresh, 1024)
    case.aw(9, PT_BASE + 0x400, 5, INCR, random_beats(rng, PT_BASE + 0x400, 32, 5, INCR, True), first=20)
    back, resp = case.read(d.base + y * 1024, 1024, 1024)
    assert back == fresh and resp == 0
    case.w_rest()
    case.sync()
    case.ar(9, PT_BASE, 64, 5, INCR)
    case.ar(2, PT_BASE + 0x400, 32, 5, INCR)
    case.sync()
    case.idle()
    case.check()


def idle_partial(case, rng):
    data = frame_in(RGBA8)[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, data)

    case.comment("partial SB holds IDLE low until FRAME closes it")
    partial = rng.integers(0, 256, 512, dtype=np.uint8).tobytes()
    assert case.write(d.base + 5 * 1024 + 256, partial, 512) == ["merged"]
    case.expect_status(0x1, 0x0, 0x200)
    case.frame()
    case.idle()
    case.reset()
    case.program(0, d)
    case.frame()
    back, resp = case.read(d.base, len(data), 1024)
    assert resp == 0 and back[5 * 1024 + 256:5 * 1024 + 768] == partial
    case.check()


def epoch_after_reset(case, rng):
    data = frame_in(RGBA8)[:64 * 1024]
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, data)
    case.reset()

    case.comment("same buffers and epoch, new body base")
    moved = model.Descriptor(d.fmt, d.elim, d.base, d.pages, d.hdr, d.body + 0x80_0000, d.sig)
    case.program(0, moved)
    case.frame()
    case.count_reset()
    assert set(case.write(moved.base, data, 1024)) == {"written"}
    case.idle()
    case.count_writes(moved.hdr, moved.hdr + HDR_STRIDE, moved.sb_count)
    assert case.count_writes(moved.body, moved.body + 2 * len(data)) > 0
    case.count_writes(d.body, d.body + 2 * len(data), 0)
    case.check()
    back, _ = case.read(moved.base, len(data), 2048)
    assert back == data


def write_error(case, rng):
    old = frame_in(RGBA8)[:16 * 1024]
    new = frame_in(RGBA8, "smptebars")[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, old)
    headers = [model.parse_header(case.fbc.dram.read(d.hdr + 32 * k, 32)) for k in range(16)]
    k = next(k for k in range(4, 16) if model.encode_sb(RGBA8, new[k * 1024:(k + 1) * 1024]).mode == 1
             and old[k * 1024:(k + 1) * 1024] != new[k * 1024:(k + 1) * 1024])
    slot = d.body + 2048 * k

    case.comment(f"SLVERR on the body write of SB {k}")
    case.inject_write_error(slot, slot + 2048, 1)
    case.count_reset()
    outcomes = case.write(d.base, new, 1024)
    assert outcomes[k] == "error" and outcomes.count("error") == 1
    case.idle()
    case.expect_irq(model.IRQ_MST_WR_ERR)
    case.count_writes(d.hdr + 32 * k, d.hdr + 32 * (k + 1), 0)
    assert model.parse_header(case.fbc.dram.read(d.hdr + 32 * k, 32)) == headers[k]
    case.read(d.base + k * 1024, 1024, 1024)
    case.read(d.base, len(new), 2048)

    case.comment("identical rewrite")
    case.count_reset()
    outcomes = case.write(d.base, new, 1024)
    assert outcomes[k] == "written" and outcomes.count("written") == 1
    case.idle()
    case.count_writes(d.hdr + 32 * k, d.hdr + 32 * (k + 1), 1)
    case.check()
    back, _ = case.read(d.base, len(new), 2048)
    assert back == new


def reset_before_header(case, rng):
    old = frame_in(RGBA8)[:64 * 1024]
    new = old[1024:] + old[:1024]
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, old)
    k = next(k for k in range(40, 64) if old[k * 1024:(k + 1) * 1024] != new[k * 1024:(k + 1) * 1024])

    # The frame is written again below, so the model takes it in full here.
    case.comment(f"reset between the signature B and the header AW of SB {k}")
    case.reset_after_b(d.sig + 64 * k, d.sig + 64 * (k + 1))
    case.write(d.base, new, 1024)
    case.wait_reset()
    case.program(0, d)
    case.frame()
    case.read_either(d.base, old, new, 1024)

    case.comment("identical rewrite")
    case.count_reset()
    case.ops.append(f"write {d.base:x} {len(new):x} 400 {case.file('hex', beat_lines(new))}")
    case.idle()
    case.ops.append(f"count_writes {d.hdr + 32 * k:x} {d.hdr + 32 * (k + 1):x} 1")
    case.check()
    back, _ = case.read(d.base, len(new), 2048)
    assert back == new


def format_change_reset(case, rng):
    data = frame_in(RGBA8)[:16 * 1024]
    d = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d, data)

    # A second commit moves SB 0 to half 0, with a body that ends inside the first 256 bytes.
    case.comment("SB 0 rewritten into half 0")
    image = flat_tiles_sb(RGBA8, rng).tobytes()
    code = model.encode_sb(RGBA8, image)
    assert code.mode == model.MODE_COMPRESSED and code.body_beats <= 8
    case.write(d.base, image, 1024)
    case.idle()
    assert model.parse_header(case.fbc.dram.read(d.hdr, 32)).half == 0

    case.comment("R8 on the same buffers, reset after the body B of SB 0")
    r8 = model.Descriptor(0, d.elim, d.base, d.pages, d.hdr, d.body, d.sig)
    case.program(0, r8)
    case.frame()
    grey = smooth_sb("R8", rng).tobytes()
    assert model.encode_sb("R8", grey).mode == model.MODE_COMPRESSED
    case.reset_after_b(d.body, d.body + 512)
    case.fbc.cut_before_header = True
    assert case.write(d.base, grey, 256) == ["cut"]
    case.wait_reset()

    case.comment("back to RGBA8")
    case.program(0, d)
    case.frame()
    back, resp = case.read(d.base, 1024, 1024)
    assert back == image and resp == 0
    case.read(d.base, len(data), 1024)


# OLD HEADER READ ERRORS
# The SBs below hold compressed data in all three images, so every commit writes a body. Two frames leave each
# SB with half 0 live, the half that a commit takes when its old header is unknown.


def live_half_zero(case, rng):
    first = frame_in(RGBA8)[:64 * 1024]
    second = first[1024:] + first[:1024]
    d = case.surface(0, RGBA8, 16)
    case.frame()
    write_frame(case, d, first)
    case.write(d.base, second, 1024)
    case.idle()
    headers = [model.parse_header(case.fbc.dram.read(d.hdr + 32 * k, 32)) for k in range(d.sb_count)]
    sbs = [k for k, header in enumerate(headers) if header.mode == model.MODE_COMPRESSED and header.half == 0]
    return d, second, sbs


def fresh_sb(rng):
    data = smooth_sb(RGBA8, rng).tobytes()
    assert model.encode_sb(RGBA8, data).mode == model.MODE_COMPRESSED
    return data


def commit_ranges(d, k):
    return [(d.hdr + 32 * k, d.hdr + 32 * (k + 1)), (d.body + 2048 * k, d.body + 2048 * (k + 1)),
            (d.sig + 64 * k, d.sig + 64 * (k + 1))]


def rewrite_sb(case, d, k, rng):
    """Full write of SB k and its read-back, which brings memory and the model to the same data."""
    case.comment(f"rewrite of SB {k}")
    case.write(d.base + 1024 * k, fresh_sb(rng), 1024)
    case.read(d.base + 1024 * k, 1024, 1024)


def hdr_read_error_reset(case, rng):
    d, image, sbs = live_half_zero(case, rng)
    # (writes of the commit before the reset, partial write)
    sweep = [(0, False), (1, False), (2, False), (3, False), (2, True)]
    for (writes, partial), k in zip(sweep, sbs[4::3]):
        hdr = d.hdr + 32 * k
        case.comment(f"old header read of SB {k} fails twice, reset after {writes} writes of its commit")
        old, _ = case.fbc.read(d.base, len(image))
        case.inject_read_error(hdr, hdr + 32, 2)
        case.reset_at_write(commit_ranges(d, k), writes)
        if partial:
            assert case.write(d.base + 1024 * k + 256, fresh_sb(rng)[:256], 256) == ["merged"]
            case.read(d.base + 1024 * k, 1024, 1024)
        else:
            assert case.write(d.base + 1024 * k, fresh_sb(rng), 1024) == ["written"]
        new, _ = case.fbc.read(d.base, len(image))
        case.wait_reset()
        case.inject_read_error(hdr, hdr + 32, 0)
        case.program(0, d)
        case.frame()
        case.read_either_err(d.base, old, new, 1024)
        rewrite_sb(case, d, k, rng)
    case.read(d.base, len(image), 2048)


def hdr_read_error_write_error(case, rng):
    d, image, sbs = live_half_zero(case, rng)
    for k, target in zip(sbs[4::5], ("body", "signature", "poisoned header")):
        hdr = d.hdr + 32 * k
        lo, hi = commit_ranges(d, k)[("poisoned header", "body", "signature").index(target)]
        case.comment(f"old header read of SB {k} fails twice, its {target} write fails but lands")
        old, _ = case.fbc.read(d.base, len(image))
        fresh = fresh_sb(rng)
        new = old[:1024 * k] + fresh + old[1024 * (k + 1):]
        case.inject_read_error(hdr, hdr + 32, 2)
        case.inject_write_error_stored(lo, hi, 1)
        assert case.write(d.base + 1024 * k, fresh, 1024) == ["error"]
        case.idle()
        case.expect_irq(model.IRQ_MST_RD_ERR | model.IRQ_MST_WR_ERR)
        case.inject_read_error(hdr, hdr + 32, 0)
        case.read_either_err(d.base, old, new, 1024)
        rewrite_sb(case, d, k, rng)
    case.read(d.base, len(image), 2048)


def hdr_read_retry(case, rng):
    d, image, sbs = live_half_zero(case, rng)
    for k, partial in zip(sbs[4::5], (False, True)):
        hdr = d.hdr + 32 * k
        case.comment(f"old header read of SB {k} fails once, the retry reads it")
        case.inject_read_error(hdr, hdr + 32, 1)
        case.count_reset()
        if partial:
            assert case.write(d.base + 1024 * k + 512, fresh_sb(rng)[:512], 512) == ["merged"]
            case.frame()
        else:
            assert case.write(d.base + 1024 * k, fresh_sb(rng), 1024) == ["written"]
        case.idle()
        case.expect_irq(model.IRQ_MST_RD_ERR)
        case.count_writes(hdr, hdr + 32, 1)
        assert model.parse_header(case.fbc.dram.read(hdr, 32)).half == 1
        case.check()
        case.read(d.base + 1024 * k, 1024, 1024)
    case.read(d.base, len(image), 2048)


# PASS-THROUGH READS


def pt_read_rates(case, rng):
    case.backpressure(0, 0)
    size = 64 * 1024
    data = rng.integers(0, 256, size, dtype=np.uint8).tobytes()
    for offset in range(0, size, model.BEAT):
        case.poke(PT_BASE + offset, data[offset:offset + model.BEAT])
    case.pt_read_rates(PT_BASE, size)


def pt_mixed_reads(case, rng):
    """Surface and pass-through reads on four IDs, so every ID keeps switching between the two."""
    case.backpressure(30, 20)
    d0 = case.surface(0, RGBA8, 4)
    d1 = case.surface(1, "R8", 1)
    case.frame()
    case.write(d0.base, frame_in(RGBA8, "smptebars")[:16 * 1024], 1024)
    case.write(d1.base, frame_in("R8")[:4096], 1024)
    span = 16 * 1024
    data = rng.integers(0, 256, span, dtype=np.uint8).tobytes()
    for offset in range(0, span, model.BEAT):
        case.poke(PT_BASE + offset, data[offset:offset + model.BEAT])
    ranges = [(d0.base, d0.base + 16 * 1024), (d1.base, d1.base + 4096), (PT_BASE, PT_BASE + span)]
    kinds = ["full", "long", "narrow", "unaligned", "wrap"]
    for _ in range(4):
        for _ in range(80):
            surface = rng.integers(0, 2) == 0
            lo, hi = ranges[int(rng.integers(0, 2))] if surface else ranges[2]
            case.ar(int(rng.integers(0, 4)), *random_burst(rng, lo, hi, str(rng.choice(kinds))))
        case.sync()


# VIDEO SURFACES


def video_sbs(d, data):
    """(address, SB bytes, SB size) of every SB of a video surface, Y plane first."""
    sbs = []
    for j in range(d.sb_count):
        size = d.sb_format(j).sb_bytes
        offset = d.sb_offset(j)
        sbs.append((d.base + offset, data[offset:offset + size], size))
    return sbs


def read_sbs(case, d, burst=None):
    """One read per SB, each with the response the model gives it."""
    faulty = []
    for j in range(d.sb_count):
        size = d.sb_format(j).sb_bytes
        _, resp = case.read(d.base + d.sb_offset(j), size, burst or size)
        if resp:
            faulty.append(j)
    return faulty


def frame_video(code, zero_low_bits=False):
    def run(case, rng):
        data, plane, pages = video_frame(code, zero_low_bits=zero_low_bits)
        d = case.video(0, code, pages, plane)
        case.frame()
        split = plane * 4096

        case.comment("Y plane, then UV plane, in full-SB bursts")
        case.count_reset()
        for name, lo, hi in (("y", 0, split), ("uv", split, len(data))):
            case.measure("write", name)
            assert set(case.write(d.base + lo, data[lo:hi], d.coding(lo != 0).sb_bytes)) == {"written"}
            case.idle()
        case.count_surface(d)
        case.check()
        for name, lo, hi in (("y", 0, split), ("uv", split, len(data))):
            case.measure("scan", name)
            back, resp = case.read(d.base + lo, hi - lo, 2048)
            assert resp == 0 and back == data[lo:hi]

        case.comment("identical second frame")
        case.count_reset()
        assert set(case.write(d.base, data, 1024)) == {"eliminated"}
        case.idle()
        case.count_surface(d, 0)
        case.check()
        case.counters(0)
    return run


def plane_sbs(coding, rng, count, last=None):
    """count SBs of one coding format: solid, nearly solid, noise, smooth, tuned lengths and low-bit tiles."""
    fmt = model.fmt_of(coding)
    kinds = [
        lambda: solid_pixel(fmt, rng.integers(0, 256, fmt.bpp)),
        lambda: solid_pixel(fmt, np.zeros(fmt.bpp, np.uint8)),
        lambda: nearly_solid(fmt, rng),
        lambda: rng.integers(0, 256, fmt.sb_bytes, dtype=np.uint8),
        lambda: smooth_sb(fmt, rng),
        lambda: boundary_sb(fmt, rng),
        lambda: flat_tiles_sb(fmt, rng),
        lambda: extreme_sb(fmt, rng),
    ]
    if fmt.code in (model.CODE_Y10, model.CODE_UV10):
        kinds += [lambda: low_bits_sb(fmt, rng), lambda: single_low_bit(fmt, rng)]
    sbs = [np.asarray(kinds[i % len(kinds)](), np.uint8).reshape(-1) for i in range(count)]
    if last is not None:
        sbs[-1] = last
    return sbs


def nearly_solid(fmt, rng):
    sb = solid_pixel(fmt, rng.integers(0, 256, fmt.bpp))
    sb[rng.integers(0, fmt.sb_bytes)] ^= 0x01
    return sb


def single_low_bit(fmt, rng):
    """A smooth SB whose tiles alternate between coded and raw, each raw one for one low bit of one word."""
    sb = smooth_sb(fmt, rng).reshape(16, fmt.tile_bytes)
    for t in range(1, 16, 2):
        sb[t, 2 * int(rng.integers(0, fmt.tile_bytes // 2))] |= np.uint8(1 << (t // 2 % 6))
    return sb.reshape(-1)


def yuv_solid_raw(case, rng):
    surfaces = []
    for s, code, pages, plane in ((0, NV12, 2, 1), (1, P010, 4, 2)):
        d = case.video(s, code, pages, plane)
        y_fmt, uv_fmt = d.coding(0), d.coding(1)
        # The last Y SB and the first UV SB are solid with the same leading bytes, so only the plane bit and
        # the pixel size tell their headers apart.
        value = rng.integers(0, 256, 1, dtype=np.uint8)
        y_last = solid_pixel(y_fmt, np.resize(value, y_fmt.bpp))
        y = plane_sbs(y_fmt, rng, d.plane_sbs(0), y_last)
        uv = plane_sbs(uv_fmt, rng, d.plane_sbs(1))
        uv[0] = solid_pixel(uv_fmt, np.resize(value, uv_fmt.bpp))
        surfaces.append((d, np.concatenate(y + uv).tobytes()))
    case.frame()

    for d, data in surfaces:
        case.comment(f"surface format {d.fmt}: solid, raw and coded SBs in both planes")
        write_frame(case, d, data, 512, 1024)
        codes = [model.parse_header(case.fbc.dram.read(d.hdr_addr(j), 32)) for j in range(d.sb_count)]
        assert any(h.mode == model.MODE_SOLID for h in codes[:d.plane_sbs(0)])
        assert any(h.mode == model.MODE_SOLID for h in codes[d.plane_sbs(0):])
        for j, header in enumerate(codes):
            if header.mode == model.MODE_COMPRESSED:
                assert header.plane == d.sb_plane(j) and header.format == d.fmt

    for d, data in surfaces:
        case.comment(f"surface format {d.fmt}: same data again")
        case.count_reset()
        assert set(case.write(d.base, data, 1024)) == {"eliminated"}
        case.idle()
        case.count_surface(d, 0)

    case.comment("solid and coded SBs swapped on both sides of the plane boundary")
    for d, data in surfaces:
        n0 = d.plane_sbs(0)
        sbs = video_sbs(d, data)
        changed = bytearray(data)
        for j in (n0 - 2, n0 - 1, n0, n0 + 1):
            addr, old, size = sbs[j]
            fmt = d.sb_format(j)
            solid = model.encode_sb(fmt, old).mode == model.MODE_SOLID
            new = smooth_sb(fmt, rng) if solid else solid_pixel(fmt, rng.integers(0, 256, fmt.bpp))
            offset = addr - d.base
            changed[offset:offset + size] = np.asarray(new, np.uint8).tobytes()
        write_frame(case, d, bytes(changed), 256, 2048)
    case.counters(0)
    case.counters(1)


def video_small(case, s, code, size=128):
    # P010 samples from an 8-bit source keep bits 5:0 clear, as a decoder leaves them. A direct conversion
    # copies the top bits into them and makes nearly every tile raw.
    data, plane, pages = video_frame(code, size=size, zero_low_bits=code == P010)
    return case.video(s, code, pages, plane), data


def yuv_partial(case, rng):
    surfaces = [video_small(case, 0, NV12), video_small(case, 1, P010)]
    case.frame()
    for d, data in surfaces:
        write_frame(case, d, data, 1024, 2048)

    for d, data in surfaces:
        boundary = d.plane_base(1)
        y_size, uv_size = d.coding(0).sb_bytes, d.coding(1).sb_bytes
        case.comment(f"surface format {d.fmt}: partial writes at the last Y page and the first UV page")
        pieces = [
            (boundary - y_size + 64, 96),  # inside the last Y SB
            (boundary - 4096 + 32, 64),  # first SB of the last Y page
            (boundary - 128, 384),  # last Y SB and first UV SB, split at the page boundary
            (boundary + uv_size - 64, 128),  # across two UV SBs
            (boundary + 4096 - 32, 32),  # last beat of the first UV page
        ]
        # Each piece is closed by its own FRAME, so the memory image does not depend on whether two pieces of
        # one SB share a buffer.
        for addr, size in pieces:
            outcomes = case.write(addr, rng.integers(0, 256, size, dtype=np.uint8).tobytes(), size)
            assert set(outcomes) == {"merged"}, outcomes
            case.frame()
        case.idle()
        case.check()
        case.read(d.base, d.pages * 4096, 1024)

    case.comment("a partial write closed by a read, then a full write of the same SB, in both planes")
    d, data = surfaces[1]
    for addr, size in ((d.plane_base(1), d.coding(1).sb_bytes), (d.plane_base(0), d.coding(0).sb_bytes)):
        assert case.write(addr + 32, rng.integers(0, 256, 64, dtype=np.uint8).tobytes(), 64) == ["merged"]
        case.read(addr, size, size)
        case.write(addr, smooth_sb(d.coding(addr >= d.plane_base(1)), rng).tobytes(), size)
        case.read(addr, size, size)
    case.idle()
    case.check()


def poke_header(case, d, j, **change):
    header = model.parse_header(case.fbc.dram.read(d.hdr_addr(j), 32))
    for field, value in change.items():
        setattr(header, field, value)
    case.poke(d.hdr_addr(j), model.build_header(header))


def yuv_corrupt_header(case, rng):
    surfaces = [video_small(case, 0, NV12), video_small(case, 1, P010)]
    case.frame()
    for d, data in surfaces:
        write_frame(case, d, data, 1024, 2048)

    for d, data in surfaces:
        n0 = d.plane_sbs(0)
        uv_fmt = d.coding(1)
        case.comment(f"surface format {d.fmt}: solid UV SB")
        solid = solid_pixel(uv_fmt, rng.integers(0, 256, uv_fmt.bpp)).tobytes()
        assert case.write(d.base + d.sb_offset(n0 + 8), solid, uv_fmt.sb_bytes) == ["written"]
        case.idle()
        case.check()

        modes = [model.parse_header(case.fbc.dram.read(d.hdr_addr(j), 32)).mode for j in range(d.sb_count)]
        y_coded = [j for j in range(n0) if modes[j] == model.MODE_COMPRESSED]
        uv_coded = [j for j in range(n0, d.sb_count) if modes[j] == model.MODE_COMPRESSED]
        uv_solid = [j for j in range(n0, d.sb_count) if modes[j] == model.MODE_SOLID]
        assert uv_solid
        bad_check, plane_zero, other_format, long_tile, harmless = uv_coded[:5]
        y_plane_bit, y_long_tile = y_coded[3:5]
        y_t, uv_t = d.coding(0).tile_bytes, uv_fmt.tile_bytes

        case.comment(f"surface format {d.fmt}: faulty UV headers, Y headers with the plane bit or a long tile")
        raw = bytearray(case.fbc.dram.read(d.hdr_addr(bad_check), 32))
        raw[20] ^= 0x10
        case.poke(d.hdr_addr(bad_check), bytes(raw))
        poke_header(case, d, plane_zero, plane=0)
        poke_header(case, d, other_format, format=NV12 + P010 - d.fmt)
        lens = model.parse_header(case.fbc.dram.read(d.hdr_addr(long_tile), 32)).lens
        poke_header(case, d, long_tile, lens=lens[:3] + (uv_t + 1,) + lens[4:])
        poke_header(case, d, y_plane_bit, plane=1)
        # A Y length of T + 1 is still a legal UV length, so only the check against the Y tile size catches it.
        assert y_t + 1 <= uv_t
        lens = model.parse_header(case.fbc.dram.read(d.hdr_addr(y_long_tile), 32)).lens
        poke_header(case, d, y_long_tile, lens=lens[:5] + (y_t + 1,) + lens[6:])
        poke_header(case, d, harmless, sig_valid=0, epoch=0x77)
        poke_header(case, d, uv_solid[0], plane=0, format=3)
        case.inval(1 << (d.base - CLIENT_BASE) // CLIENT_STRIDE)

        faulty = read_sbs(case, d)
        expected = [bad_check, plane_zero, other_format, long_tile, y_plane_bit, y_long_tile]
        assert sorted(faulty) == sorted(expected), faulty
        raw = case.fbc.dram.read(d.hdr_addr(y_long_tile), 32)
        assert model.header_faults(raw, d.fmt, 0) == [4]
        case.expect_irq(model.IRQ_RD_HDR_ERR)

        case.comment(f"surface format {d.fmt}: full rewrite and partial merge over faulty UV headers")
        for j in (bad_check, plane_zero):
            assert case.write(d.base + d.sb_offset(j), smooth_sb(d.sb_format(j), rng).tobytes(), 512) == ["written"]
        addr = d.base + d.sb_offset(other_format) + 64
        assert case.write(addr, rng.integers(0, 256, 128, dtype=np.uint8).tobytes(), 128) == ["merged"]
        case.frame()
        case.idle()
        case.expect_irq(model.IRQ_MERGE_HDR_ERR)
        case.check()
        for j in (bad_check, plane_zero, other_format):
            case.read(d.base + d.sb_offset(j), d.sb_format(j).sb_bytes, 512)


def yuv_stale_r8(case, rng):
    grey = frame_in("R8")[:16 * 1024]
    d = case.surface(0, "R8", 4)
    case.frame()
    write_frame(case, d, grey)
    modes = [model.parse_header(case.fbc.dram.read(d.hdr + 32 * k, 32)).mode for k in range(d.sb_count)]
    assert model.MODE_SOLID in modes and model.MODE_COMPRESSED in modes

    case.comment("the R8 image read as YUV420_8 on the same buffers")
    video = model.Descriptor(NV12, d.elim, d.base, d.pages, d.hdr, d.body, d.sig, plane=2)
    case.program(0, video)
    case.frame()
    faulty = read_sbs(case, video)
    assert faulty and all(modes[j] == model.MODE_COMPRESSED for j in faulty)
    assert len(faulty) == sum(m == model.MODE_COMPRESSED for m in modes[:video.sb_count])
    case.expect_irq(model.IRQ_RD_HDR_ERR)

    case.comment("an NV12 image written over it is never eliminated")
    data, _, _ = video_frame(NV12, size=64)
    y_bytes = 4096
    image = data[:y_bytes] + bytes(4096) + data[y_bytes:] + bytes(8192 - (len(data) - y_bytes))
    case.count_reset()
    assert "eliminated" not in case.write(video.base, image, 1024)
    case.idle()
    case.count_writes(video.hdr, video.hdr + HDR_STRIDE, video.sb_count)
    case.check()
    back, resp = case.read(video.base, len(image), 2048)
    assert back == image and resp == 0


def yuv_empty_planes(case, rng):
    nv12, _, _ = video_frame(NV12, size=128)
    p010, _, _ = video_frame(P010, size=128, zero_low_bits=True)
    uv_only = nv12[16 * 1024:24 * 1024]
    y_only = p010[:8 * 1024]
    layouts = [(0, NV12, 2, 0, uv_only), (1, P010, 2, 2, y_only), (2, NV12, 1, 9, nv12[:4096])]
    surfaces = [(case.video(s, code, pages, plane), data) for s, code, pages, plane, data in layouts]
    case.frame()
    for d, data in surfaces:
        assert d.plane_sbs(0) == 0 or d.plane_sbs(1) == 0
        case.comment(f"surface format {d.fmt}, plane offset {d.plane}: one plane only")
        write_frame(case, d, data, 1024, 1024)
    for d, data in surfaces:
        case.count_reset()
        assert set(case.write(d.base, data, 512)) == {"eliminated"}
        case.idle()
        case.count_surface(d, 0)
    for s in range(3):
        case.counters(s)


class SlotTracker:
    """Which descriptor committed each header of a surface last, and which body slots later commits wrote.

    After SURF_PLANE moves, a good compressed header can name a body slot that a commit under the other boundary
    has since written, or one that belongs to another SB. Both decode to unspecified bytes, so such SBs are not
    read.
    """

    def __init__(self):
        self.owner = {}
        self.slots = []
        self.seq = 0

    def commit(self, d, js):
        self.seq += 1
        for j in js:
            lo = d.body_addr(j, 0)
            self.owner[j] = (d, self.seq)
            self.slots.append((self.seq, lo, lo + 2 * d.sb_format(j).sb_bytes, d.plane))

    def defined(self, d, j):
        owner, seq = self.owner[j]
        if owner.sb_offset(j) != d.sb_offset(j):
            return False
        lo = d.body_addr(j, 0)
        hi = lo + 2 * d.sb_format(j).sb_bytes
        return not any(later > seq and start < hi and stop > lo and plane != owner.plane
                       for later, start, stop, plane in self.slots)


def video_read_back(case, d, tracker):
    """Reads of a whole video surface against the model, each faulty SB alone, undefined SBs left out."""
    groups = []
    for j in range(d.sb_count):
        addr = d.base + d.sb_offset(j)
        size = d.sb_format(j).sb_bytes
        raw = case.fbc.dram.read(d.hdr_addr(j), 32)
        faulty = bool(model.header_faults(raw, d.fmt, d.sb_plane(j)))
        if not faulty and model.parse_header(raw).mode == model.MODE_COMPRESSED and not tracker.defined(d, j):
            continue
        last = groups[-1] if groups else None
        if (not faulty and last and not last[3] and last[0] + last[1] == addr and last[2] == size
                and last[1] < 16 * size):
            last[1] += size
        else:
            groups.append([addr, size, size, faulty])
    for addr, length, size, faulty in groups:
        _, resp = case.read(addr, length, size)
        assert resp == (2 if faulty else 0)
    if case.fbc.irq & model.IRQ_RD_HDR_ERR:
        case.expect_irq(model.IRQ_RD_HDR_ERR)


def yuv_frame_plane_move(case, rng):
    # SURF_PLANE moves between 4 and 3 pages, so Y page 3 and the first UV page trade places.
    data, plane, pages = video_frame(NV12, size=128)
    assert plane == 4
    d4 = case.video(0, NV12, pages, 4)
    d3 = model.Descriptor(NV12, 1, d4.base, pages, d4.hdr, d4.body, d4.sig, plane=3)
    case.frame()
    write_frame(case, d4, data)
    tracker = SlotTracker()
    tracker.commit(d4, range(d4.sb_count))
    first_uv = d4.plane_base(1)

    case.comment("half-SB burst to the first UV SB accepted, plane moved and FRAME written before its W beats")
    half = rng.integers(0, 256, 256, dtype=np.uint8).tobytes()
    case.aw(3, first_uv + 256, 5, INCR, sb_beats(half), first=0)
    tracker.commit(d4, [d4.plane_sbs(0)])
    case.program(0, d3)
    case.frame_start()
    case.wait(0x100)
    case.expect_status(0x2, 0x2, 0x200)
    case.w_rest()
    case.sync()
    case.frame_wait()
    case.idle()
    video_read_back(case, d3, tracker)

    case.comment("back to the old boundary, the old image with the merged half SB")
    case.program(0, d4)
    case.frame()
    back, resp = case.read(d4.base, len(data), 2048)
    offset = first_uv - d4.base
    assert resp == 0 and back == data[:offset + 256] + half + data[offset + 512:]

    # The FRAME may close the buffer of the half SB after some of its beats and open another for the rest, so
    # the live half of that SB is not known from here on, and memory is compared by its counts only.
    case.comment("new frame under the moved boundary")
    case.program(0, d3)
    case.frame()
    image, _, _ = video_frame(NV12, "smptebars", 128)
    case.count_reset()
    case.write(d3.base, image, 1024)
    case.idle()
    case.count_surface(d3)
    case.read(d3.base, len(image), 2048)
    tracker.commit(d3, range(d3.sb_count))

    # Under plane 3 the UV SBs are j = 48 to 71. After the move back to plane 4, j = 48 to 63 name the Y SBs
    # of page 3, which the writes below fill while the reads of the old UV SBs still wait for RREADY.
    case.comment("UV reads queued behind held R beats across a FRAME that moves the plane back")
    case.hold_r(0xC00)
    n0 = d3.plane_sbs(0)
    for k in range(12):
        case.ar(k % 4, d3.base + d3.sb_offset(n0 + k), 16, 5, INCR)
    case.wait(0x80)
    case.program(0, d4)
    case.frame_start()
    for k in range(12):
        assert d4.sb_plane(n0 + k) == 0
        case.aw(4 + k % 4, d4.base + d4.sb_offset(n0 + k), 5, INCR, sb_beats(smooth_sb("R8", rng).tobytes()))
    tracker.commit(d4, range(n0, n0 + 12))
    case.frame_wait()
    case.sync()
    case.idle()
    video_read_back(case, d4, tracker)


def yuv_format_switch(case, rng):
    rgba = frame_in(RGBA8)[:16 * 1024]
    d_rgba = case.surface(0, RGBA8, 4)
    case.frame()
    write_frame(case, d_rgba, rgba)
    nv12, plane, pages = video_frame(NV12, size=128)
    moved = (HDR_BASE + 8 * HDR_STRIDE, BODY_BASE + 8 * BODY_STRIDE, SIG_BASE + 8 * SIG_STRIDE)
    d_nv12 = model.Descriptor(NV12, 1, d_rgba.base, pages, *moved, plane=plane)
    for lo, span in zip(moved, (HDR_STRIDE, BODY_STRIDE, SIG_STRIDE)):
        case.region(lo, lo + span)

    case.comment("RGBA8 reads and writes in flight when FRAME switches the surface to YUV420_8 on new buffers")
    case.hold_r(0x400)
    for k in range(6):
        case.ar(k % 4, d_rgba.base + 1024 * k, 32, 5, INCR)
    fresh = [smooth_sb(RGBA8, rng).tobytes() for _ in range(4)]
    for k in range(4):
        case.aw(8 + k, d_rgba.base + 1024 * (8 + k), 5, INCR, sb_beats(fresh[k]))
    case.program(0, d_nv12)
    case.frame_start()
    for offset in range(0, len(nv12), 4096):
        case.aw(12 + offset // 4096 % 4, d_nv12.base + offset, 5, INCR, sb_beats(nv12[offset:offset + 4096]))
    case.frame_wait()
    case.sync()
    case.idle()
    # Buffers closed by the FRAME in mid-burst commit twice, so only the new buffers have a known image.
    case.check([(lo, lo + span) for lo, span in zip(moved, (HDR_STRIDE, BODY_STRIDE, SIG_STRIDE))])
    back, resp = case.read(d_nv12.base, len(nv12), 1024)
    assert back == nv12 and resp == 0

    case.comment("back to RGBA8 on the old buffers")
    case.program(0, d_rgba)
    case.frame()
    back, resp = case.read(d_rgba.base, len(rgba), 2048)
    assert resp == 0 and back[8 * 1024:12 * 1024] == b"".join(fresh)
    case.count_reset()
    assert set(case.write(d_rgba.base, back, 1024)) == {"written"}
    case.idle()
    case.count_surface(d_rgba)
    case.read(d_rgba.base, len(back), 2048)


def yuv_counters(case, rng):
    surfaces = [video_small(case, 0, NV12), video_small(case, 1, P010)]
    case.frame()
    for s, (d, data) in enumerate(surfaces):
        case.comment(f"surface {s}: first frame, counters polled while the SBs commit")
        case.watch(s)
        assert set(case.write(d.base, data, 1024)) == {"written"}
        case.idle()
        case.unwatch(s)
        case.counters(s)

        case.comment(f"surface {s}: identical second frame")
        saved, elim = case.fbc.counters(s)
        case.watch(s)
        assert set(case.write(d.base, data, 512)) == {"eliminated"}
        case.idle()
        case.unwatch(s)
        plane_saved = d.plane_sbs(0) * d.coding(0).sb_bytes + d.plane_sbs(1) * d.coding(1).sb_bytes
        assert case.fbc.counters(s) == (saved + plane_saved, elim + d.sb_count)
        case.counters(s)
    case.check()


def yuv_reset_mid_commit(code):
    def run(case, rng):
        d, old = video_small(case, 0, code)
        case.frame()
        write_frame(case, d, old)
        # Frame B moves every SB one place along its own plane.
        sbs = video_sbs(d, old)
        n0 = d.plane_sbs(0)
        y = [data for _, data, _ in sbs[:n0]]
        uv = [data for _, data, _ in sbs[n0:]]
        new = b"".join(y[1:] + y[:1] + uv[1:] + uv[:1])
        j = next(j for j in range(n0 + 4, d.sb_count) if sbs[j][1] != new[d.sb_offset(j):d.sb_offset(j) + sbs[j][2]]
                 and model.encode_sb(d.sb_format(j), new[d.sb_offset(j):d.sb_offset(j) + sbs[j][2]]).mode == 1)

        case.comment(f"reset between the signature B and the header AW of UV SB {j}")
        case.reset_after_b(d.sig_addr(j), d.sig_addr(j + 1))
        case.write(d.base, new, 1024)
        case.wait_reset()
        case.program(0, d)
        case.frame()
        for plane in (0, 1):
            lo = d.plane_base(plane) - d.base
            hi = lo + d.plane_bytes(plane)
            case.read_either(d.base + lo, old[lo:hi], new[lo:hi], d.coding(plane).sb_bytes)

        case.comment("the new frame again")
        case.ops.append(f"write {d.base:x} {len(new):x} 400 {case.file('hex', beat_lines(new))}")
        case.idle()
        back, _ = case.read(d.base, len(new), 2048)
        assert back == new
    return run


CASES = {
    "frame_rgba8_testsrc2": frame_case(RGBA8, "testsrc2"),
    "frame_rgba8_smptebars": frame_case(RGBA8, "smptebars"),
    "elim_second_frame": elim_second_frame,
    "elim_four_sbs": elim_four_sbs,
    "frame_counters": frame_counters,
    "qos_floor": qos_floor,
    "qos_floor_window": qos_floor_window,
    "noise_rgba8": noise_rgba8,
    "raw_boundary": raw_boundary,
    "solid_sbs": solid_sbs,
    "fp16_specials": fp16_specials,
    "frame_r8": frame_case("R8", burst=256),
    "frame_rg8": frame_case("RG8", burst=512),
    "frame_rgb565": frame_case("RGB565", burst=512),
    "frame_rgb10a2": frame_case("RGB10A2"),
    "frame_rgba16f": frame_rgba16f,
    "frame_format_change": frame_format_change,
    "corrupt_header": corrupt_header,
    "invalidate_clear": invalidate_clear,
    "passthrough": passthrough,
    "passthrough_w_late": passthrough_w_late,
    "idle_partial": idle_partial,
    "epoch_after_reset": epoch_after_reset,
    "write_error": write_error,
    "reset_before_header": reset_before_header,
    "format_change_reset": format_change_reset,
    "hdr_read_error_reset": hdr_read_error_reset,
    "hdr_read_error_write_error": hdr_read_error_write_error,
    "hdr_read_retry": hdr_read_retry,
    "pt_read_rates": pt_read_rates,
    "pt_mixed_reads": pt_mixed_reads,
    "frame_nv12_testsrc2": frame_video(NV12),
    "frame_p010_testsrc2": frame_video(P010, zero_low_bits=True),
    "yuv_solid_raw": yuv_solid_raw,
    "yuv_partial": yuv_partial,
    "yuv_corrupt_header": yuv_corrupt_header,
    "yuv_stale_r8": yuv_stale_r8,
    "yuv_empty_planes": yuv_empty_planes,
    "yuv_frame_plane_move": yuv_frame_plane_move,
    "yuv_format_switch": yuv_format_switch,
    "yuv_counters": yuv_counters,
    "yuv_reset_mid_commit": yuv_reset_mid_commit(NV12),
    "yuv10_reset_mid_commit": yuv_reset_mid_commit(P010),
}


def main():
    # The edge cases import this module, so they join the table here rather than at import.
    from error_cases import CASES as ERROR_CASES
    from partial_cases import CASES as PARTIAL_CASES
    from pool_cases import CASES as POOL_CASES
    from port_rule_cases import CASES as PORT_RULE_CASES
    from recovery_cases import CASES as RECOVERY_CASES
    from scan_cases import CASES as SCAN_CASES
    from scan_probe_cases import CASES as SCAN_PROBE_CASES
    from tex_cases import CASES as TEX_CASES
    from tex_stress_cases import CASES as TEX_STRESS_CASES
    from video_edge_cases import CASES as VIDEO_EDGE_CASES
    CASES.update(VIDEO_EDGE_CASES)
    CASES.update(PARTIAL_CASES)
    CASES.update(POOL_CASES)
    CASES.update(ERROR_CASES)
    CASES.update(SCAN_CASES)
    CASES.update(SCAN_PROBE_CASES)
    CASES.update(TEX_CASES)
    CASES.update(TEX_STRESS_CASES)
    CASES.update(PORT_RULE_CASES)
    CASES.update(RECOVERY_CASES)
    parser = argparse.ArgumentParser(description="Write a top-level test case folder.")
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = Case(args.outdir)
    CASES[args.case](case, np.random.default_rng(args.seed))
    case.save()


if __name__ == "__main__":
    main()
