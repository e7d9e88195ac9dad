#!/usr/bin/env python3
"""Encoder testbench inputs: reference vectors for every SB format plus zlib tile CRCs."""
import argparse
import subprocess
import sys
import zlib
from pathlib import Path

import numpy as np

REF = Path(__file__).resolve().parent.parent / "ref"
GEN = REF / "gen_vectors.py"
sys.path.insert(0, str(REF))
import skf_model as model  # noqa: E402

BEAT = 32
FMT_YUV420_8 = 6
FMT_YUV420_10 = 7
UV_PLANE = 8
CODE_Y10 = 6
CODE_UV10 = 7
TILE_BYTES = (16, 32, 32, 64, 64, 128, 32, 64)

# coding format of each SB format
CODING = {0: 0, 1: 1, 2: 2, 3: 3, 4: 4, 5: 5, FMT_YUV420_8: 0, UV_PLANE | FMT_YUV420_8: 1,
          FMT_YUV420_10: CODE_Y10, UV_PLANE | FMT_YUV420_10: CODE_UV10}


# ENCODER FROM THE SPECIFICATION
# Plain integers, one tile at a time, kept apart from the reference model's array code.


def zigzag(residual, bits):
    signed = residual - (1 << bits) if residual >= 1 << (bits - 1) else residual
    return 2 * signed if signed >= 0 else -2 * signed - 1


def unzigzag(code, bits):
    return ((code >> 1) ^ -(code & 1)) % (1 << bits)


def prediction(values, pixel):
    x, y = pixel % 4, pixel // 4
    if y == 0:
        return values[pixel - 1]
    if x == 0:
        return values[pixel - 4]
    return (values[pixel - 1] + values[pixel - 4]) >> 1


def encode_ten_bit_tile(tile, channels):
    """Record of one Y10 (one channel) or UV10 (two channels) tile."""
    words = [tile[2 * i] | tile[2 * i + 1] << 8 for i in range(len(tile) // 2)]
    if any(word & 0x3F for word in words):
        return bytes(tile)
    values = [[words[pixel * channels + channel] >> 6 for pixel in range(16)]
              for channel in range(channels)]
    codes = [[zigzag((v[p] - prediction(v, p)) % 1024, 10) for p in range(1, 16)]
             for v in values]
    widths = [max(code).bit_length() for code in codes]
    fields = [(width, 4) for width in widths] + [(v[0], 10) for v in values]
    for width, code in zip(widths, codes):
        fields += [(z, width) for z in code]
    stream = 0
    position = 0
    for value, size in fields:
        assert value < 1 << size
        stream |= value << position
        position += size
    length = (position + 7) // 8
    return bytes(tile) if length >= len(tile) else stream.to_bytes(length, "little")


def encode_ten_bit_sb(data, channels):
    """(solid, lens, colour, body) of a Y10 or UV10 SB."""
    pixel_bytes = 2 * channels
    pixels = [data[i:i + pixel_bytes] for i in range(0, len(data), pixel_bytes)]
    if all(pixel == pixels[0] for pixel in pixels):
        return True, (0,) * 16, int.from_bytes(pixels[0], "little"), b""
    tile_bytes = 16 * pixel_bytes
    records = [encode_ten_bit_tile(data[t * tile_bytes:(t + 1) * tile_bytes], channels)
               for t in range(16)]
    body = b"".join(records)
    return False, tuple(len(record) for record in records), 0, body + bytes(-len(body) % BEAT)


# 10-BIT STIMULUS


def channel_with_width(rng, width):
    """Sixteen 10-bit values whose zigzagged residuals need exactly width bits."""
    codes = [0] * 15
    if width:
        codes = [int(x) for x in rng.integers(0, 1 << width, 15)]
        codes[int(rng.integers(15))] = int(rng.integers(1 << (width - 1), 1 << width))
    values = [int(rng.integers(0, 1024))]
    for pixel in range(1, 16):
        values.append((prediction(values, pixel) + unzigzag(codes[pixel - 1], 10)) % 1024)
    return values


def tile_bytes_of(channel_values):
    """Client bytes of a tile from per-channel 10-bit values, low bits zero."""
    words = [channel_values[c][p] << 6 for p in range(16) for c in range(len(channel_values))]
    return np.array(words, "<u2").view(np.uint8)


def width_sb(rng, channels, width_of):
    tiles = []
    for tile in range(16):
        values = [channel_with_width(rng, width_of(tile, c)) for c in range(channels)]
        tiles.append(tile_bytes_of(values))
    return np.concatenate(tiles)


def set_low_bit(data, word, bit):
    data = data.copy()
    data[2 * word] |= 1 << bit
    return data


def ten_bit_sbs(rng, channels):
    """SBs of one 10-bit plane: every width, the raw rule and solid cases."""
    tile_words = 16 * channels
    sbs = []

    # every width 0 to 10 in every channel, in several tile positions
    for shift in range(3):
        sbs.append(width_sb(rng, channels,
                            lambda t, c, s=shift: (t + s + 4 * c * (s + 1)) % 11))
    sbs.append(width_sb(rng, channels, lambda t, c: 10))
    sbs.append(width_sb(rng, channels, lambda t, c: 0 if c == 0 else t % 11))

    # one word with a low bit beside tiles with clear low bits (first and last words, bits 0
    # and 5, every channel)
    data = width_sb(rng, channels, lambda t, c: (3 * t + c) % 11)
    data = set_low_bit(data, 5 * tile_words, 0)
    data = set_low_bit(data, 9 * tile_words + tile_words - 1, 5)
    data = set_low_bit(data, 12 * tile_words + channels - 1, 3)
    sbs.append(data)
    last_word = 16 * tile_words - 1
    sbs.append(set_low_bit(width_sb(rng, channels, lambda t, c: 0), last_word, 0))
    sbs.append(set_low_bit(width_sb(rng, channels, lambda t, c: t % 11), 0, 5))

    # noise at the raw boundary: the longest coded tiles, alternately with one low bit set
    data = width_sb(rng, channels, lambda t, c: 10)
    for tile in range(0, 16, 2):
        word = tile * tile_words + int(rng.integers(tile_words))
        data = set_low_bit(data, word, int(rng.integers(6)))
    sbs.append(data)
    data = width_sb(rng, channels, lambda t, c: 10)
    for tile in range(1, 16, 2):
        words = rng.choice(tile_words, 3, replace=False)
        for word in words:
            data = set_low_bit(data, tile * tile_words + int(word), int(rng.integers(6)))
    sbs.append(data)
    sbs.append(rng.integers(0, 256, 256 * 2 * channels, dtype=np.uint8))
    noise = rng.integers(0, 1 << 16, 256 * channels).astype("<u2") & 0xFFC0
    sbs.append(noise.astype("<u2").view(np.uint8).copy())

    # solid SBs, with clear and with set low bits, and near-solid ones
    def solid(words):
        return np.tile(np.array(words, "<u2"), 256).view(np.uint8).copy()

    pixel = [int(x) << 6 for x in rng.integers(0, 1024, channels)]
    sbs.append(solid(pixel))
    sbs.append(solid([0x1234, 0xABCD][:channels]))
    sbs.append(solid([0x0000] * channels))
    sbs.append(solid([0xFFFF] * channels))
    sbs.append(solid([0xFFC0, 0x0040][:channels]))
    sbs.append(set_low_bit(solid(pixel), 7 * tile_words + 3 * channels + channels - 1, 0))
    near = solid([0x5555, 0x2A2A][:channels])
    near[2 * (13 * tile_words + 6)] ^= 0x01
    sbs.append(near)
    near = solid(pixel)
    near[2 * (tile_words * 4 + 5) + 1] ^= 0x80
    sbs.append(near)
    # flat 10-bit values, low bits equal within each tile but not across tiles
    data = solid(pixel)
    for word in range(8 * tile_words, 16 * tile_words):
        data[2 * word] |= 0x01
    sbs.append(data)
    return sbs


# FILES


def beat_lines(data):
    data = bytes(data)
    data += bytes(-len(data) % BEAT)
    return [data[i:i + BEAT][::-1].hex() for i in range(0, len(data), BEAT)]


# The 10-bit planes are checked twice: by the reference model and by the encoder above, written
# from the format specification alone.
def ten_bit_file(path, sb_format, seed):
    code = CODING[sb_format]
    channels = 1 if code == CODE_Y10 else 2
    coding = model.fmt_of(code)
    rng = np.random.default_rng([seed, sb_format])
    sbs = ten_bit_sbs(rng, channels)
    lines = [f"fmt {sb_format:x} {len(sbs):x}"]
    for data in sbs:
        expected = model.encode_sb(coding, data.tobytes())
        own = encode_ten_bit_sb(data.tobytes(), channels)
        reference = (expected.mode == model.MODE_SOLID, tuple(expected.lens), expected.colour,
                     expected.body)
        if own != reference:
            sys.exit(f"reference model and specification encoder differ, SB format {sb_format:x}")
        lens = " ".join(f"{x:02x}" for x in expected.lens)
        lines += beat_lines(data)
        lines.append(f"hdr {expected.mode:x} {lens} {expected.colour:016x} "
                     f"{expected.body_beats:02x}")
        lines += beat_lines(expected.body)
    path.write_text("\n".join(lines) + "\n")


def generated_file(path, sb_format, count, seed):
    """Vectors from the reference generator, relabelled with the SB format."""
    code = CODING[sb_format]
    seed = seed if sb_format == code else seed + 1
    subprocess.run([sys.executable, str(GEN), "enc", "--format", str(code), "--count", str(count),
                    "--seed", str(seed), "--out", str(path)], check=True)
    lines = path.read_text().split("\n")
    lines[0] = f"fmt {sb_format:x} {count:x}"
    path.write_text("\n".join(lines))


def tile_crcs(vector_path, crc_path):
    words = iter(vector_path.read_text().split())
    assert next(words) == "fmt"
    tile = TILE_BYTES[CODING[int(next(words), 16)]]
    count = int(next(words), 16)
    out = []
    for _ in range(count):
        data = b"".join(bytes.fromhex(next(words))[::-1] for _ in range(tile // 2))
        assert next(words) == "hdr"
        fields = [next(words) for _ in range(19)]
        for _ in range(int(fields[-1], 16)):
            next(words)
        crcs = [zlib.crc32(data[t * tile:(t + 1) * tile]) for t in range(16)]
        out.append("crc " + " ".join(f"{c:08x}" for c in crcs))
    crc_path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for enc_<SB format>.vec and .crc")
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for sb_format in CODING:
        vector_path = out / f"enc_{sb_format:x}.vec"
        if CODING[sb_format] in (CODE_Y10, CODE_UV10):
            ten_bit_file(vector_path, sb_format, args.seed)
        else:
            generated_file(vector_path, sb_format, args.count, args.seed)
        tile_crcs(vector_path, out / f"enc_{sb_format:x}.crc")


if __name__ == "__main__":
    main()
