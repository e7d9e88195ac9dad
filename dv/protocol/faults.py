#!/usr/bin/env python3
"""Build copies of the protocol models with one deliberate fault each and check that every copy reports it."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent

# name, model, text replaced, replacement, message the copy must report
FAULTS = [
    ("no_format_compare", "skf_wrpipe",
     "       & h.format = active.format\n", "",
     "elimination dropped a needed write"),
    ("no_layout_compare", "skf_wrpipe",
     "       & h.layout = (TILE_ELIM = 1)\n", "",
     "elimination dropped a needed write"),
    ("no_epoch_compare", "skf_wrpipe",
     "       & h.epoch = active.epoch\n", "",
     "elimination dropped a needed write"),
    ("no_page_compare", "skf_wrpipe",
     "       & h.page = active.page;\n", ";\n",
     "elimination dropped a needed write"),
    ("no_digest_compare", "skf_wrpipe",
     "       & buffer[b].old_sig = h.digest\n", "",
     "elimination dropped a needed write"),
    ("no_epoch_compare", "skf_commit",
     "       & h.epoch = entry[e].epoch;\n", ";\n",
     "elimination dropped a needed write"),
    ("body_fifo_below_run", "skf_commit",
     "  BODY_FIFO: 2;\n", "  BODY_FIFO: 1;\n",
     "deadlock|everything can drain"),
    ("credit_for_all_runs", "skf_commit",
     "        & reader.credit + run_beats(reader.header, reader.mask, reader.requested) <= BODY_FIFO do\n",
     "        & (reader.requested > 0\n"
     "           | run_beats(reader.header, reader.mask, 0)\n"
     "             + (masked_single_run(reader.header, reader.mask) ? 0\n"
     "                : run_beats(reader.header, reader.mask, 1)) <= BODY_FIFO) do\n",
     "deadlock|everything can drain"),
    ("register_at_accept", "skf_commit",
     "  REGISTER_AT_ACCEPT: 0;\n", "  REGISTER_AT_ACCEPT: 1;\n",
     "deadlock|everything can drain"),
    ("surface_drain", "skf_commit",
     "  GLOBAL_DRAIN: 1;\n", "  GLOBAL_DRAIN: 0;\n",
     "quiescent cache matches memory"),
    ("whole_beat_strobe", "skf_commit",
     "  WHOLE_BEAT_STROBE: 0;\n", "  WHOLE_BEAT_STROBE: 1;\n",
     "write touches a byte that the header in memory makes live"),
    ("unregister_per_run", "skf_commit",
     "  UNREGISTER_PER_RUN: 0;\n", "  UNREGISTER_PER_RUN: 1;\n",
     "reader saw a tile of another image"),
    ("register_at_accept", "skf_wrpipe",
     "  REGISTER_AT_ACCEPT: 0;\n", "  REGISTER_AT_ACCEPT: 1;\n",
     "deadlock|everything can drain"),
    ("place_by_format", "skf_wrpipe",
     "  PLACE_BY_FORMAT: 0;\n", "  PLACE_BY_FORMAT: 1;\n",
     "write touches a byte that the header in memory makes live"),
    ("free_at_tail", "skf_commit_pool",
     "        frees[f].pointer := issue;\n", "        frees[f].pointer := tail;\n",
     "free write to an entry between head and tail"),
    ("tail_on_error", "skf_commit_pool",
     "  if fail then\n    errors_done := errors_done + 1;\n    if frees[f].state = F_PEND then\n",
     "  if fail then\n    errors_done := errors_done + 1;\n    frees[f].state := F_OKAY;\n"
     "    advance_tail();\n    return;\n    if frees[f].state = F_PEND then\n",
     "no block is both free and named"),
    ("discard_keeps_head", "skf_commit_pool",
     "==>\nbegin\n  pop_queue();\nend;\n",
     "==>\nbegin\n  pop_queue();\n  head := (head + 2 * RING - 1) % (2 * RING);\nend;\n",
     "no block is both free and named"),
    ("refill_to_issue", "skf_commit_pool",
     "  n := distance(refill, tail);\n", "  n := distance(refill, issue);\n",
     "refill read an entry at or above the tail"),
    ("no_reader_wait", "skf_commit_pool",
     "  entry[e].phase = P_WAIT_READER & !(reader.registered & reader.sb = entry[e].sb)\n",
     "  entry[e].phase = P_WAIT_READER\n",
     "block written while a header in memory or a registered reader names it"),
    ("free_on_header_error", "skf_commit_pool",
     "    count_leak();\n    retire(e);\n    return;\n",
     "    drop_hazard(e);\n    entry[e].phase := P_FREE_REQUEST;\n    entry[e].free_kind := FREE_OLD;\n"
     "    entry[e].free_block := entry[e].old_header.block;\n    return;\n",
     "no block is both free and named"),
    ("free_at_tail", "skf_wrpipe_pool",
     "        frees[slot].pointer := issue;\n", "        frees[slot].pointer := tail;\n",
     "free write to an entry between head and tail"),
    ("tail_on_error", "skf_wrpipe_pool",
     "        frees[f].state := F_RETRY;\n", "        frees[f].state := F_OKAY;\n        advance_tail();\n",
     "no block is both free and named"),
    ("discard_keeps_head", "skf_wrpipe_pool",
     "  if queue_count > 0 & !good(queue[0]) then\n    pop_queue();\n",
     "  if queue_count > 0 & !good(queue[0]) then\n    pop_queue();\n"
     "    head := (head + 2 * RING - 1) % (2 * RING);\n",
     "no block is both free and named"),
    ("no_reader_wait", "skf_wrpipe_pool",
     "    if reader.registered & reader.sb = entry[e].sb then\n",
     "    if false then\n",
     "block written while a header in memory or a registered reader names it"),
    ("drop_display_only", "skf_commit_tex",
     "  DROP_DISPLAY_ONLY: 0;\n", "  DROP_DISPLAY_ONLY: 1;\n",
     "quiescent cache matches memory|reader saw a tile of another image|data older than the last B"),
    ("war_display_only", "skf_commit_tex",
     "  WAR_DISPLAY_ONLY: 0;\n", "  WAR_DISPLAY_ONLY: 1;\n",
     "reader saw a tile of another image|header fill landed after a newer header"),
    ("texture_fetch_unregistered", "skf_commit_tex",
     "  return reader.registered & (WAR_DISPLAY_ONLY = 0 | !texture_reader());\n",
     "  return reader.registered\n"
     "       & !(texture_reader() & (reader.phase = R_HEADER | reader.phase = R_FILL));\n",
     "header fill landed after a newer header"),
    ("texture_slot_not_stale", "skf_commit_tex",
     "          if slot[p].valid then\n            slot[p].stale := true;\n",
     "          if slot[p].valid & p = 0 then\n            slot[p].stale := true;\n",
     "quiescent slot holds the last B"),
    ("drop_display_only", "skf_wrpipe_tex",
     "  DROP_DISPLAY_ONLY: 0;\n", "  DROP_DISPLAY_ONLY: 1;\n",
     "quiescent cache matches memory|reader saw a tile of another image|data older than the last B"),
    ("war_display_only", "skf_wrpipe_tex",
     "  WAR_DISPLAY_ONLY: 0;\n", "  WAR_DISPLAY_ONLY: 1;\n",
     "reader saw a tile of another image|header fill landed after a newer header"),
    ("texture_fetch_unregistered", "skf_wrpipe_tex",
     "  return reader_registered() & (WAR_DISPLAY_ONLY = 0 | reader.port = 0);\n",
     "  return reader_registered() & !(reader.port = 1 & reader.state = R_FETCH);\n",
     "header fill landed after a newer header"),
    ("texture_slot_not_stale", "skf_wrpipe_tex",
     "      if tex_slot.valid then\n        tex_slot.stale := true;\n",
     "      if false then\n        tex_slot.stale := true;\n",
     "quiescent texture slot holds the last B"),
    ("texture_cache_not_updated", "skf_commit_pool",
     "  if s = 0 & cache_valid then\n    cache_header := h;\n  endif;\n", "",
     "block handed out while a cached header names it|reader saw a block of another image"
     "|quiescent texture cache matches memory"),
]

# Texture runs: the same source with TEXTURE set, as make model builds them
VARIANTS = {
    "skf_commit_tex": ("skf_commit", "  TEXTURE: 0;\n", "  TEXTURE: 1;\n"),
    "skf_wrpipe_tex": ("skf_wrpipe", "  TEXTURE: 0;\n", "  TEXTURE: 1;\n"),
}


def source_text(model):
    if model in VARIANTS:
        base, old, new = VARIANTS[model]
        text = (HERE / f"{base}.m").read_text()
        if text.count(old) != 1:
            raise ValueError(f"{base}.m has no single {old.strip()!r}")
        return text.replace(old, new)
    return (HERE / f"{model}.m").read_text()


def run(fault, out_dir, limit):
    name, model, old, new, expected = fault
    text = source_text(model)
    tag = f"{model}.{name}"
    if text.count(old) != 1:
        return tag, "FAIL", f"the text to replace occurs {text.count(old)} times", 0.0
    source = out_dir / f"{tag}.m"
    source.write_text(text.replace(old, new))
    start = time.monotonic()
    try:
        subprocess.run(["rumur", "--threads", "2", "--deadlock-detection", "stuck", str(source),
                        "--output", str(out_dir / f"{tag}.c")], check=True, capture_output=True)
        subprocess.run(["cc", "-O2", "-mcx16", "-o", str(out_dir / tag), str(out_dir / f"{tag}.c"),
                        "-lpthread"], check=True, capture_output=True)
        result = subprocess.run([str(out_dir / tag)], capture_output=True, text=True, timeout=limit)
    except FileNotFoundError as error:
        return tag, "FAIL", f"missing tool {error.filename}", 0.0
    except subprocess.CalledProcessError as error:
        return tag, "FAIL", f"build failed: {error.stderr.strip()[:200]}", 0.0
    except subprocess.TimeoutExpired:
        return tag, "FAIL", f"no error within {limit} s", time.monotonic() - start
    seconds = time.monotonic() - start
    (out_dir / f"{tag}.log").write_text(result.stdout + result.stderr)
    match = (re.search(r"error trace for the error:\s*\n\s*\n\s*(.+)", result.stdout) or
             re.search(r"(liveness property .+ violated)", result.stdout))
    reported = match.group(1).strip() if match else "no error"
    if result.returncode != 0 and re.search(expected, reported):
        return tag, "PASS", reported, seconds
    return tag, "FAIL", f"reported: {reported}", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/protocol/faults")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--limit", type=int, default=300, help="seconds per copy")
    parser.add_argument("names", nargs="*", help="model.fault names to run (default: all)")
    args = parser.parse_args()
    out_dir = pathlib.Path(args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    selected = [f for f in FAULTS if not args.names or f"{f[1]}.{f[0]}" in args.names]
    if not selected:
        print("FAIL  no fault matches " + " ".join(args.names))
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda f: run(f, out_dir, args.limit), selected))
    failed = 0
    for tag, verdict, detail, seconds in results:
        failed += verdict != "PASS"
        print(f"{verdict}  {tag:<40} {seconds:6.1f} s  {detail}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
