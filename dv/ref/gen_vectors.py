#!/usr/bin/env python3
# Record layout of the vector file, all numbers in hex without prefix:
#
#   fmt F COUNT                      first line, coding format code and record count
#   then COUNT records of:
#     S/32 lines of 64 digits        client bytes of the SB, byte 0 rightmost
#     hdr MODE L0 .. L15 COLOUR BB   mode, 16 tile lengths, 16-digit colour, body beats
#     BB lines of 64 digits          body beats, records from byte 0, zero tail
#
# A solid record has zero lengths and no body beats. A compressed record has a zero
# colour, because the digest that shares the field is not the packer's to make.
# enc and dec files share the layout and differ only in the random draw.
#
# The dec mode also writes NAME_regions.txt next to the output, with SBs in the three-region
# layout as the decoder receives them:
#
#   fmt F COUNT                      first line, coding format code and record count
#   then COUNT records of:
#     S/32 lines of 64 digits        client bytes of the SB, byte 0 rightmost
#     lay R0 .. R15 RAW DELTA BB FB  reservations, raw and delta masks, packed and fetched beats
#     FB lines of "G DATA"           fetched beats in run order, each with its packed beat index G
#
# and NAME_masked.txt with jobs that decode only the tiles of a mask, as the texture path sends
# them. The runs follow the header cache's plan for a mask, and the expected bytes of the masked
# tiles are the model's decode of the fetched beats alone:
#
#   fmt F COUNT                      first line, coding format code and record count
#   then COUNT records of:
#     S/32 lines of 64 digits        expected client bytes, byte 0 rightmost
#     msk MODE L0 .. L15 RAW COLOUR MASK RUNS BB FB
#                                    mode, lengths or reservations, raw mask, colour, tile mask,
#                                    run starts, body beats of the whole SB, fetched beats
#     FB lines of "G E DATA"         fetched beats in run order, with the packed beat index G and
#                                    the first tile that turns to zeros when this beat fails (16
#                                    for none)
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import skf_model as model  # noqa: E402

FP16_SPECIALS = np.array(
    [0x7C01, 0x7E00, 0x7FFF, 0xFC01, 0xFE55, 0x0000, 0x8000, 0x0001, 0x03FF, 0x8001, 0x83FF, 0x7C00, 0xFC00,
     0x7BFF, 0xFBFF, 0x0400],
    np.uint16,
)

UNTRANSFORMED = {0: [0], 1: [0, 1], 2: [], 3: [3], 4: [3], 5: [3], 6: [0], 7: [0, 1]}
TEN_BIT = (model.CODE_Y10, model.CODE_UV10)


# PIXEL SOURCES


def from_float(fmt, rgba):
    """Float RGBA (..., 4) in [0, 1] to client pixel bytes (..., bpp) of a format."""
    fmt = model.fmt_of(fmt)
    rgba = np.clip(np.asarray(rgba, np.float64), 0.0, 1.0)

    def scale(x, top):
        return np.rint(x * top).astype(np.uint32)

    r, g, b, a = (rgba[..., i] for i in range(4))
    if fmt.code == 0:
        words = [scale(0.299 * r + 0.587 * g + 0.114 * b, 255)]
        sizes = [1]
    elif fmt.code == 1:
        words, sizes = [scale(r, 255), scale(g, 255)], [1, 1]
    elif fmt.code == 2:
        words, sizes = [scale(r, 31) << 11 | scale(g, 63) << 5 | scale(b, 31)], [2]
    elif fmt.code == 3:
        words, sizes = [scale(x, 255) for x in (r, g, b, a)], [1, 1, 1, 1]
    elif fmt.code == 4:
        words = [scale(r, 1023) | scale(g, 1023) << 10 | scale(b, 1023) << 20 | scale(a, 3) << 30]
        sizes = [4]
    elif fmt.code == model.CODE_Y10:
        words, sizes = [scale(0.299 * r + 0.587 * g + 0.114 * b, 1023) << 6], [2]
    elif fmt.code == model.CODE_UV10:
        words, sizes = [scale(r, 1023) << 6, scale(b, 1023) << 6], [2, 2]
    else:
        words = [x.astype(np.float16).view(np.uint16).astype(np.uint32) for x in (r, g, b, a)]
        sizes = [2, 2, 2, 2]
    parts = [(w >> (8 * i)) & 0xFF for w, size in zip(words, sizes) for i in range(size)]
    return np.stack(parts, axis=-1).astype(np.uint8)


def smooth_sb(fmt, rng):
    y, x = np.mgrid[0:16, 0:16] / 15.0
    slopes = rng.uniform(-0.3, 0.3, (2, 4))
    offset = rng.uniform(0.2, 0.8, 4)
    rgba = offset + x[..., None] * slopes[0] + y[..., None] * slopes[1]
    rgba += rng.normal(0, 0.004, rgba.shape)
    return model.raster_to_block_linear(from_float(fmt, rgba))


def random_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    data = rng.integers(0, 256, fmt.sb_bytes, dtype=np.uint8)
    if fmt.code in TEN_BIT:
        # Clear the low bits of every other tile, or every tile would be raw by the low-bit rule.
        tiles = data.reshape(16, fmt.tile_bytes)
        tiles[0::2, 0::2] &= ~np.uint8(model.LOW_BITS)
    return data


def solid_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    pixel = rng.integers(0, 256, fmt.bpp, dtype=np.uint8)
    if rng.random() < 0.25:
        pixel[:] = 0
    return np.tile(pixel, 256)


def flat_tiles_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    pixels = rng.integers(0, 256, (16, 1, fmt.bpp), dtype=np.uint8)
    return np.broadcast_to(pixels, (16, 16, fmt.bpp)).reshape(-1).copy()


def extreme_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    if fmt.code == 5:
        words = rng.choice(FP16_SPECIALS, 256 * 4)
        return words.astype("<u2").view(np.uint8).copy()
    if fmt.code in TEN_BIT:
        words = rng.choice(np.array([0x0000, 0xFFC0], np.uint16), (256, fmt.bpp // 2))
        return words.astype("<u2").view(np.uint8).reshape(-1).copy()
    choice = rng.integers(0, 2, 256).astype(bool)
    pixels = np.where(choice[:, None], np.uint8(0xFF), np.uint8(0x00))
    return np.broadcast_to(pixels, (256, fmt.bpp)).reshape(-1).copy()


# TUNED TILES


def coded_lengths(fmt):
    """Coded lengths L that some total width can produce."""
    fmt = model.fmt_of(fmt)
    return sorted({(fmt.fixed_bits + 15 * w + 7) // 8 for w in range(sum(fmt.widths) + 1)})


def boundary_lengths(fmt):
    """Longest coded length below T, T when reachable, and shortest above T.

    Y10 and UV10 never reach T, so for them the longest and the shortest coded lengths are returned.
    """
    fmt = model.fmt_of(fmt)
    reachable = coded_lengths(fmt)
    size = fmt.tile_bytes
    below = max(x for x in reachable if x < size)
    above = [x for x in reachable if x > size]
    if not above:
        return [below, reachable[0]]
    return [below] + ([size] if size in reachable else []) + [min(above)]


def channel_with_width(rng, n, w):
    """Values of one channel (16,) whose zigzagged residuals need exactly w bits."""
    z = np.zeros(15, np.int64)
    if w:
        z[:] = rng.integers(0, 1 << w, 15)
        z[rng.integers(15)] = rng.integers(1 << (w - 1), 1 << w)
    base = np.array([rng.integers(0, 1 << n)], np.int64)
    return model.rebuild(base, z[None], n)[0]


def rgb_candidate(fmt, rng):
    """Channel values (1, 16, C) with random RGB detail and untouched free channels."""
    values = np.zeros((1, 16, len(fmt.widths)), np.int64)
    if fmt.rgb_bits:
        bits = fmt.rgb_bits
        amplitude = 1 << int(rng.integers(0, bits + 1))
        top = (1 << bits) - amplitude
        rgb = rng.integers(0, top + 1, 3)[None, :] + rng.integers(0, amplitude, (16, 3))
        if fmt.code == 2:
            rgb[:, [0, 2]] &= ~1
        y, co, cg = model.ycocg_forward(rgb[:, 0], rgb[:, 1], rgb[:, 2], bits)
        values[0, :, 0], values[0, :, 1], values[0, :, 2] = y, co, cg
    return values


def tuned_tile(fmt, length, rng, tries=5000):
    """Client bytes of one tile whose coded length is exactly length, or None."""
    fmt = model.fmt_of(fmt)
    totals = [w for w in range(sum(fmt.widths) + 1) if (fmt.fixed_bits + 15 * w + 7) // 8 == length]
    if not totals:
        return None
    free = UNTRANSFORMED[fmt.code]
    for _ in range(tries):
        total = int(rng.choice(totals))
        values = rgb_candidate(fmt, rng)
        fixed = [c for c in range(len(fmt.widths)) if c not in free]
        used = int(model.tile_codes(fmt, model.pack_channels(fmt, values))[2][0, fixed].sum()) if fixed else 0
        rest = total - used
        if not 0 <= rest <= sum(fmt.widths[c] for c in free):
            continue
        split = {}
        for i, c in enumerate(free):
            room = sum(fmt.widths[x] for x in free[i + 1:])
            low, high = max(0, rest - room), min(fmt.widths[c], rest)
            split[c] = int(rng.integers(low, high + 1))
            rest -= split[c]
        for c, w in split.items():
            values[0, :, c] = channel_with_width(rng, fmt.widths[c], w)
        tile = model.pack_channels(fmt, values)[0]
        if int(model.coded_length(fmt, tile[None])[0]) == length:
            return tile
    raise RuntimeError(f"no {fmt.name} tile of coded length {length} found")


def boundary_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    lengths = boundary_lengths(fmt)
    tiles = [tuned_tile(fmt, lengths[t % len(lengths)], rng) for t in range(16)]
    order = rng.permutation(16)
    return np.concatenate([tiles[i] for i in order])


def mixed_sb(fmt, rng):
    fmt = model.fmt_of(fmt)
    sources = [random_sb, smooth_sb, flat_tiles_sb, extreme_sb]
    donors = [source(fmt, rng).reshape(16, fmt.tile_bytes) for source in sources]
    pick = rng.integers(0, len(donors), 16)
    return np.concatenate([donors[pick[t]][t] for t in range(16)])


def low_bits_sb(fmt, rng):
    """Coded-looking tiles, some with one low bit set so that they go raw."""
    fmt = model.fmt_of(fmt)
    lengths = boundary_lengths(fmt)
    tiles = [tuned_tile(fmt, lengths[t % len(lengths)], rng) for t in range(8)]
    tiles += list(smooth_sb(fmt, rng).reshape(16, fmt.tile_bytes)[8:])
    for t in rng.permutation(16)[:8]:
        word = 2 * int(rng.integers(0, fmt.tile_bytes // 2))
        tiles[t][word] |= np.uint8(1 << int(rng.integers(0, 6)))
    return np.concatenate(tiles)


def width_sweep_sb(fmt, rng):
    """Every residual width 0 to n on every channel, tile t of channel c at width (t + 5c) mod (n + 1)."""
    fmt = model.fmt_of(fmt)
    values = np.zeros((16, 16, len(fmt.widths)), np.int64)
    for t in range(16):
        for c, n in enumerate(fmt.widths):
            values[t, :, c] = channel_with_width(rng, n, (t + 5 * c) % (n + 1))
    return model.pack_channels(fmt, values).reshape(-1)


KINDS = (random_sb, smooth_sb, solid_sb, boundary_sb, flat_tiles_sb, extreme_sb, mixed_sb)
TEN_BIT_KINDS = KINDS + (low_bits_sb, width_sweep_sb)


def kinds_of(fmt):
    return TEN_BIT_KINDS if model.fmt_of(fmt).code in TEN_BIT else KINDS


# FILE OUTPUT


def beat_lines(data):
    data = bytes(data)
    data += bytes(-len(data) % model.BEAT)
    return [data[i:i + model.BEAT][::-1].hex() for i in range(0, len(data), model.BEAT)]


def record_lines(fmt, data):
    code = model.encode_sb(fmt, data.tobytes())
    lens = " ".join(f"{x:02x}" for x in code.lens)
    lines = beat_lines(data)
    lines.append(f"hdr {code.mode:x} {lens} {code.colour:016x} {code.body_beats:02x}")
    lines += beat_lines(code.body)
    return lines


def generate(mode, fmt, count, seed):
    fmt = model.fmt_of(fmt)
    rng = np.random.default_rng([seed, fmt.code, 0 if mode == "enc" else 1])
    choices = kinds_of(fmt)
    kinds = list(choices) + [choices[i] for i in rng.integers(0, len(choices), max(0, count - len(choices)))]
    lines = [f"fmt {fmt.code:x} {count:x}"]
    for kind in kinds[:count]:
        lines += record_lines(fmt, kind(fmt, rng))
    return lines


# THREE-REGION LAYOUTS
# Tile t owns bytes [O_t, O_t + R_t) of every region, O_t being the sum of the reservations before
# it. Its record lies in the base region when its delta bit is 0 and in the next region when it is
# 1. A run of tiles with equal delta bits is read by one burst over its beats, so neighbouring runs
# can both read the beat that holds their boundary.


def delta_with_runs(rng, runs):
    """Delta mask over 16 tiles with the given number of runs of equal bits."""
    cuts = sorted(rng.choice(np.arange(1, 16), runs - 1, replace=False)) if runs > 1 else []
    mask, bit, start = 0, int(rng.integers(0, 2)), 0
    for end in list(cuts) + [16]:
        if bit:
            mask |= ((1 << (end - start)) - 1) << start
        bit, start = 1 - bit, end
    return mask


def run_spans(offsets, delta):
    """(first tile, end tile, delta bit) of every run."""
    spans, first = [], 0
    for t in range(1, 17):
        if t == 16 or (delta >> t & 1) != (delta >> first & 1):
            spans.append((first, t, delta >> first & 1))
            first = t
    return spans


def region_layout(fmt, data, rng, reserve="exact", delta=0, pad="zero"):
    """Layout lines of one compressed SB, with the fetched beats that its runs read.

    reserve: "exact" (R = L), "random" (L <= R <= T) or "raw" (coded records in raw-size
    reservations as well). pad: "zero" or "junk" for the reservation bytes after a coded record.
    Region bytes that no live record owns hold junk.
    """
    fmt = model.fmt_of(fmt)
    size = fmt.tile_bytes
    records = model.encode_tiles(fmt, np.frombuffer(bytes(data), np.uint8).reshape(16, size))
    lens = [len(r) for r in records]
    raw = sum(1 << t for t, length in enumerate(lens) if length == size)
    if reserve == "exact":
        res = lens
    elif reserve == "random":
        res = [length if length == size else int(rng.integers(length, size + 1)) for length in lens]
    else:
        res = [size if length == size or rng.random() < 0.5 else int(rng.integers(length, size + 1))
               for length in lens]
    offsets = [0]
    for r in res:
        offsets.append(offsets[-1] + r)

    regions = [bytearray(rng.integers(0, 256, fmt.sb_bytes, dtype=np.uint8).tobytes()) for _ in range(2)]
    for t, record in enumerate(records):
        spare = res[t] - len(record)
        fill = bytes(spare) if pad == "zero" else rng.integers(0, 256, spare, dtype=np.uint8).tobytes()
        regions[delta >> t & 1][offsets[t]:offsets[t + 1]] = record + fill

    fetched = []
    packed = bytearray(-(-offsets[16] // model.BEAT) * model.BEAT)
    for first, end, bit in run_spans(offsets, delta):
        lo, hi = offsets[first], offsets[end]
        for beat in range(lo // model.BEAT, -(-hi // model.BEAT)):
            fetched.append((beat, bytes(regions[bit][model.BEAT * beat:model.BEAT * (beat + 1)])))
        packed[lo:hi] = regions[bit][lo:hi]

    # The records read back from the packed body at O_t must decode to the SB.
    body = b"".join(bytes(packed[offsets[t]:offsets[t] + lens[t]]) for t in range(16))
    assert model.decode_body(fmt, lens, body) == bytes(data)

    fields = " ".join(f"{r:02x}" for r in res)
    lines = [f"lay {fields} {raw:04x} {delta:04x} {len(packed) // model.BEAT:02x} {len(fetched):02x}"]
    lines += [f"{beat:02x} {beat_lines(chunk)[0]}" for beat, chunk in fetched]
    return lines


def compressed_sb(fmt, rng, kinds):
    while True:
        data = kinds[int(rng.integers(0, len(kinds)))](fmt, rng)
        if model.encode_sb(fmt, data.tobytes()).mode == model.MODE_COMPRESSED:
            return data


def flat_small_sb(fmt, rng):
    """Every tile flat with its own value, so every record is as short as it gets."""
    while True:
        data = flat_tiles_sb(fmt, rng)
        if model.encode_sb(fmt, data.tobytes()).mode == model.MODE_COMPRESSED:
            return data


def pe1_sb(fmt, rng):
    """RGBA16F SB with tile 0 coded in 101 bytes and every other tile raw."""
    tiles = random_sb(fmt, rng).reshape(16, fmt.tile_bytes)
    tiles[0] = tuned_tile(fmt, 101, rng)
    return tiles.reshape(-1)


def generate_regions(fmt, count, seed):
    fmt = model.fmt_of(fmt)
    rng = np.random.default_rng([seed, fmt.code, 2])
    kinds = [k for k in kinds_of(fmt) if k is not solid_sb]
    jobs = []

    # sixteen runs of the shortest records, every reservation rule, then every run count
    jobs.append((flat_small_sb(fmt, rng), "exact", 0x5555, "zero"))
    jobs.append((flat_small_sb(fmt, rng), "exact", 0xAAAA, "junk"))
    jobs.append((compressed_sb(fmt, rng, kinds), "random", 0x5555, "junk"))
    jobs.append((compressed_sb(fmt, rng, kinds), "raw", 0xAAAA, "zero"))
    jobs.append((compressed_sb(fmt, rng, kinds), "exact", 0, "zero"))
    jobs.append((compressed_sb(fmt, rng, kinds), "random", 0xFFFF, "junk"))
    if fmt.code == 5:
        # four runs over 67 beats, and sixteen runs over 79
        jobs.append((pe1_sb(fmt, rng), "exact", 0xF0F0, "zero"))
        jobs.append((pe1_sb(fmt, rng), "exact", 0x5555, "junk"))
    for runs in range(1, 17):
        jobs.append((compressed_sb(fmt, rng, kinds), ("exact", "random", "raw")[runs % 3],
                     delta_with_runs(rng, runs), ("zero", "junk")[runs % 2]))
    while len(jobs) < count:
        jobs.append((compressed_sb(fmt, rng, kinds), ("exact", "random", "raw")[int(rng.integers(0, 3))],
                     int(rng.integers(0, 1 << 16)), ("zero", "junk")[int(rng.integers(0, 2))]))

    lines = [f"fmt {fmt.code:x} {len(jobs):x}"]
    for data, reserve, delta, pad in jobs:
        lines += beat_lines(data)
        lines += region_layout(fmt, data, rng, reserve, delta, pad)
    return lines


# MASKED JOBS
# A texture piece reads a contiguous range of tiles, widened to whole beats (tile pairs in R8).


def piece_mask(fmt, rng):
    first = int(rng.integers(0, 16))
    last = min(15, first + int(rng.integers(0, 4 if rng.random() < 0.8 else 16)))
    if rng.random() < 0.1:
        first, last = 0, 15
    mask = ((1 << (last + 1)) - 1) & ~((1 << first) - 1)
    if fmt.tile_bytes < model.BEAT:
        mask |= (mask & 0x5555) << 1 | (mask & 0xAAAA) >> 1
    return mask


def mask_runs(mask, delta):
    """Runs the header cache fetches for a mask: (first tile, last tile, region bit). One run over the masked
    tiles without a delta mask, else one per group of consecutive masked tiles in one region."""
    tiles = model.bits(mask)
    if delta is None:
        return [(tiles[0], tiles[-1], 0)]
    runs = []
    for t in tiles:
        if runs and runs[-1][1] == t - 1 and (delta >> t & 1) == runs[-1][2]:
            runs[-1] = (runs[-1][0], t, runs[-1][2])
        else:
            runs.append((t, t, delta >> t & 1))
    return runs


def group_faults(fmt, lens, mask, fault):
    """First tile of the first masked group that reads a failed byte. fault maps a packed beat to the
    lowest byte that a failed copy of it supplied. A group reads every byte of its beats but the last, and
    of the last one the bytes below its end."""
    offsets = model.tile_offsets(lens)
    size = 2 if fmt.tile_bytes < model.BEAT else 1
    for first in range(0, 16, size):
        if not mask >> first & 1:
            continue
        start, end = offsets[first], offsets[first + size]
        last = -(-end // model.BEAT) - 1
        for beat in range(start // model.BEAT, last + 1):
            if beat in fault and (beat < last or fault[beat] < end):
                return first
    return 16


def masked_job(fmt, data, lens, raw, regions, delta, mask):
    """Lines of one masked compressed job. regions holds the region images (one without a delta mask)."""
    offsets = model.tile_offsets(lens)
    fetched = []
    image = bytearray(len(regions[0]) + model.BEAT)
    run_start = 0
    for first, last, bit in mask_runs(mask, delta):
        run_start |= 1 << first
        lo, hi = offsets[first], offsets[last + 1]
        for beat in range(lo // model.BEAT, -(-hi // model.BEAT)):
            low = max(lo, model.BEAT * beat)
            fetched.append((beat, low, bytes(regions[bit][model.BEAT * beat:model.BEAT * (beat + 1)])))
        image[lo:hi] = regions[bit][lo:hi]
    decoded = model.decode_body(fmt, lens, bytes(image[:offsets[16]]), raw if delta is not None else None)
    size = fmt.tile_bytes
    for t in model.bits(mask):
        assert decoded[t * size:(t + 1) * size] == bytes(data[t * size:(t + 1) * size])
    beats = -(-offsets[16] // model.BEAT)
    fields = " ".join(f"{x:02x}" for x in lens)
    lines = beat_lines(decoded)
    lines.append(f"msk 1 {fields} {raw:04x} {0:016x} {mask:04x} {run_start:04x} {beats:02x} {len(fetched):02x}")
    for beat, low, chunk in fetched:
        reader = group_faults(fmt, lens, mask, {beat: low})
        lines.append(f"{beat:02x} {reader:02x} {beat_lines(chunk)[0]}")
    return lines


def generate_masked(fmt, count, seed):
    fmt = model.fmt_of(fmt)
    rng = np.random.default_rng([seed, fmt.code, 3])
    kinds = [k for k in kinds_of(fmt) if k is not solid_sb]
    lines = [f"fmt {fmt.code:x} {count:x}"]
    for index in range(count):
        mask = piece_mask(fmt, rng)
        if index % 8 == 0:
            data = solid_sb(fmt, rng)
            code = model.encode_sb(fmt, data.tobytes())
            lines += beat_lines(model.decode_solid(fmt, code.colour))
            zeros = " ".join(["00"] * 16)
            lines.append(f"msk 0 {zeros} 0000 {code.colour:016x} {mask:04x} 0001 00 00")
            continue
        data = compressed_sb(fmt, rng, kinds)
        if index % 2:
            code = model.encode_sb(fmt, data.tobytes())
            raw = sum(1 << t for t, length in enumerate(code.lens) if length == fmt.tile_bytes)
            lines += masked_job(fmt, data, code.lens, raw, [code.body], None, mask)
            continue
        delta = int(rng.integers(0, 1 << 16))
        reserve = ("exact", "random", "raw")[int(rng.integers(0, 3))]
        records = model.encode_tiles(fmt, np.frombuffer(data.tobytes(), np.uint8).reshape(16, fmt.tile_bytes))
        lens = [len(r) for r in records]
        if reserve == "random":
            lens = [n if n == fmt.tile_bytes else int(rng.integers(n, fmt.tile_bytes + 1)) for n in lens]
        elif reserve == "raw":
            lens = [fmt.tile_bytes if rng.random() < 0.5 else n for n in lens]
        lens, raw, base, delta_image = model.three_region_body(fmt, data.tobytes(), delta, lens,
                                                                pad=int(rng.integers(0, 256)),
                                                                fill=int(rng.integers(0, 256)))
        lines += masked_job(fmt, data, list(lens), raw, [base, delta_image], delta, mask)
    return lines


def main():
    parser = argparse.ArgumentParser(description="Encoder and decoder unit test vectors.")
    parser.add_argument("mode", choices=["enc", "dec"])
    parser.add_argument("--format", required=True,
                        help="coding format: R8, RG8, RGB565, RGBA8, RGB10A2, RGBA16F, Y10, UV10 or a code 0 to 7")
    parser.add_argument("--count", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    fmt = model.fmt_of(int(args.format) if args.format.isdigit() else args.format.upper())
    out = Path(args.out)
    out.write_text("\n".join(generate(args.mode, fmt, args.count, args.seed)) + "\n")
    if args.mode == "dec":
        regions = out.with_name(f"{out.stem}_regions{out.suffix}")
        regions.write_text("\n".join(generate_regions(fmt, args.count, args.seed)) + "\n")
        masked = out.with_name(f"{out.stem}_masked{out.suffix}")
        masked.write_text("\n".join(generate_masked(fmt, 4 * args.count, args.seed)) + "\n")


if __name__ == "__main__":
    main()
