from dataclasses import replace

import numpy as np

from gen_case import HDR_BASE, HDR_STRIDE, NV12, P010, SIG_BASE, frame_in, frame_video, video_frame, write_frame
from gen_vectors import smooth_sb

import skf_model as model


def uv_sb(fmt, rng):
    data = smooth_sb(fmt, rng).tobytes()
    assert model.encode_sb(fmt, data).mode == model.MODE_COMPRESSED
    return data


# PLANE MOVE ACROSS A RESET


def yuv_plane_move_reset(case, rng):
    # Header index j is a UV SB under both plane offsets, at another client offset and body slot in each.
    surfaces = []
    for s, code, j in ((0, NV12, 264), (1, P010, 136)):
        old = case.video(s, code, 40, 8)
        new = replace(old, plane=16)
        assert old.sb_plane(j) == new.sb_plane(j) == 1
        surfaces.append((s, j, old, new, uv_sb(old.coding(1), rng)))
    case.frame()
    epochs = case.fbc.epoch[:2]

    for s, j, old, new, sb in surfaces:
        old_addr = old.base + old.sb_offset(j)
        new_addr = new.base + new.sb_offset(j)
        case.comment(f"surface {s}: X to {old_addr:#x} (SB {j}), other data to {new_addr:#x}")
        assert case.write(old_addr, sb, len(sb)) == ["written"]
        assert case.write(new_addr, uv_sb(old.coding(1), rng), len(sb)) == ["written"]
    case.idle()

    case.comment("same descriptors after a reset, X eliminated at its old offset")
    case.reset()
    for s, j, old, new, sb in surfaces:
        case.program(s, old)
    case.frame()
    assert case.fbc.epoch[:2] == epochs
    case.count_reset()
    for s, j, old, new, sb in surfaces:
        assert case.write(old.base + old.sb_offset(j), sb, len(sb)) == ["eliminated"]
    case.idle()
    for s, j, old, new, sb in surfaces:
        case.count_surface(old, 0)

    case.comment("plane offset 16 after a reset, X written to the new offset of SB j")
    case.reset()
    for s, j, old, new, sb in surfaces:
        case.program(s, new)
    case.frame()
    assert case.fbc.epoch[:2] == epochs
    case.count_reset()
    for s, j, old, new, sb in surfaces:
        # The old header and signatures still match X in every field but body_page.
        header = model.parse_header(case.fbc.dram.read(new.hdr_addr(j), model.HEADER_BYTES))
        sigs = case.fbc.dram.read(new.sig_addr(j), model.SIG_BYTES)
        assert header.sig_valid and header.plane == 1 and header.format == new.fmt
        assert header.epoch == case.fbc.epoch[s] and model.digest(sigs) == header.digest
        assert sigs == model.sig_block(model.tile_crcs(new.coding(1), sb))
        assert header.body_page != new.plane_body_page(1)
        assert case.write(new.base + new.sb_offset(j), sb, len(sb)) == ["written"]
    case.idle()

    for s, j, old, new, sb in surfaces:
        beats = model.encode_sb(new.coding(1), sb).body_beats
        case.count_writes(new.hdr_addr(j), new.hdr_addr(j + 1), 1)
        case.count_writes(new.sig_addr(j), new.sig_addr(j + 1), 2)
        case.count_writes(new.body_addr(j, 0), new.body_addr(j, 2), beats)
        case.count_surface(new)
    case.check()
    for s, j, old, new, sb in surfaces:
        back, resp = case.read(new.base + new.sb_offset(j), len(sb), len(sb))
        assert back == sb and resp == 0
        case.counters(s)


# WRAPPED PLANE BASES


def yuv_wrapped_bases(case, rng):
    data, plane, pages = video_frame(NV12, size=128)

    # The client range starts at page 1 and the body buffer follows it, so both bases lie below the plane
    # offset and the UV body page of the headers wraps.
    base = 0x1000
    d = model.Descriptor(NV12, 1, base, pages, HDR_BASE, base + 4096 * pages, SIG_BASE, plane=plane)
    assert d.base >> 12 < plane and d.body_page < 2 * plane
    assert d.plane_body_page(1) == (d.body_page - 2 * plane) % (1 << 28)
    body_bytes = d.buffer_sizes()[1]
    assert d.body + body_bytes <= HDR_BASE
    case.program(0, d)
    case.region(d.body, d.body + body_bytes)
    case.frame()

    case.comment("NV12 frame over both planes")
    case.count_reset()
    assert set(case.write(d.base, data, 1024)) == {"written"}
    case.idle()
    case.count_surface(d)
    case.check()
    back, resp = case.read(d.base, len(data), 2048)
    assert back == data and resp == 0
    n0 = d.plane_sbs(0)
    headers = [model.parse_header(case.fbc.dram.read(d.hdr_addr(j), model.HEADER_BYTES)) for j in range(d.sb_count)]
    uv_coded = [j for j in range(n0, d.sb_count) if headers[j].mode == model.MODE_COMPRESSED]
    assert uv_coded and all(headers[j].body_page == d.plane_body_page(1) for j in uv_coded)

    case.comment("identical second frame")
    case.count_reset()
    assert set(case.write(d.base, data, 1024)) == {"eliminated"}
    case.idle()
    case.count_surface(d, 0)

    case.comment("partial write into a coded UV SB, merged by a read of the SB")
    j = uv_coded[len(uv_coded) // 2]
    size = d.sb_format(j).sb_bytes
    addr = d.base + d.sb_offset(j)
    piece = rng.integers(0, 256, 160, dtype=np.uint8).tobytes()
    assert case.write(addr + 96, piece, 160) == ["merged"]
    back, resp = case.read(addr, size, size)
    offset = d.sb_offset(j)
    expected = data[offset:offset + 96] + piece + data[offset + 256:offset + size]
    assert back == expected and resp == 0
    case.idle()
    case.check()
    back, resp = case.read(d.base, len(data), 2048)
    assert back == data[:offset] + expected + data[offset + size:] and resp == 0
    case.counters(0)


# STALE R8 HEADERS AT THE SAME EPOCH


def yuv_stale_r8_reset(case, rng):
    grey = frame_in("R8")[:16 * 1024]
    d = case.surface(0, "R8", 4)
    case.frame()
    write_frame(case, d, grey)
    r8_headers = [model.parse_header(case.fbc.dram.read(d.hdr_addr(j), model.HEADER_BYTES)) for j in range(d.sb_count)]
    assert {h.mode for h in r8_headers} == {model.MODE_SOLID, model.MODE_COMPRESSED}

    # The reset restarts the epoch and the plane offset puts every SB in the Y plane, so the old headers match
    # the new surface in epoch, plane bit, body page and signatures. Only the format field tells them apart.
    case.comment("YUV420_8 on the R8 buffers after a reset, same bytes written again")
    case.reset()
    video = replace(d, fmt=NV12, plane=d.pages)
    assert video.plane_sbs(1) == 0 and video.sb_count == d.sb_count
    case.program(0, video)
    case.frame()
    assert {h.epoch for h in r8_headers} == {case.fbc.epoch[0]}
    case.count_reset()
    assert set(case.write(video.base, grey, 1024)) == {"written"}
    case.idle()
    case.count_writes(video.hdr, video.hdr + HDR_STRIDE, video.sb_count)
    case.check()
    back, resp = case.read(video.base, len(grey), 2048)
    assert back == grey and resp == 0


CASES = {
    "frame_p010_direct": frame_video(P010),
    "yuv_plane_move_reset": yuv_plane_move_reset,
    "yuv_wrapped_bases": yuv_wrapped_bases,
    "yuv_stale_r8_reset": yuv_stale_r8_reset,
}
