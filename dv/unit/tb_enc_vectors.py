#!/usr/bin/env python3
"""Encoder testbench inputs: reference vectors for all six formats plus zlib tile CRCs."""
import argparse
import subprocess
import sys
import zlib
from pathlib import Path

GEN = Path(__file__).resolve().parent.parent / "ref" / "gen_vectors.py"
TILE_BYTES = (16, 32, 32, 64, 64, 128)


def tile_crcs(vector_path, crc_path):
    lines = vector_path.read_text().split()
    words = iter(lines)
    assert next(words) == "fmt"
    code = int(next(words), 16)
    count = int(next(words), 16)
    tile = TILE_BYTES[code]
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
    parser.add_argument("--out", required=True, help="folder for enc_<code>.vec and enc_<code>.crc")
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for code in range(len(TILE_BYTES)):
        vector_path = out / f"enc_{code}.vec"
        subprocess.run([sys.executable, str(GEN), "enc", "--format", str(code), "--count", str(args.count),
                        "--seed", str(args.seed), "--out", str(vector_path)], check=True)
        tile_crcs(vector_path, out / f"enc_{code}.crc")


if __name__ == "__main__":
    main()
