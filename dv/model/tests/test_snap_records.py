"""Snapshot records of the model against bytes built here with struct from the data formats
page ("Snapshot record": header and trailer fields at their bit positions, interleaved signed
bytes I0 Q0 I1 Q1 ... in the data beats), and the framing rules of the snapshot unit page
("What is written for lost samples", "Record framing and packing") worked by hand: full
records, a short last record, an overrun inside a record and inside a beat, an early end at a
record boundary and before the first sample, refusals, the strobe start and SNAP_STATUS."""

import struct

import numpy as np
import pytest

from acg_model import snap


def beat_bytes(beat: int) -> bytes:
    return beat.to_bytes(16, "little")


def header_bytes(band, seq, bits, rec, first, ann) -> bytes:
    # [7:0] type 0x03, [15:8] band, [23:16] seq, [27:24] bits, [31:28] format 0, [63:32] record
    # index, [111:64] first index (48 bits), [127:112] announced.
    return (struct.pack("<BBBB", 0x03, band, seq, bits) + struct.pack("<I", rec)
            + first.to_bytes(6, "little") + struct.pack("<H", ann))


def trailer_bytes(status, last, delivered, total, next_idx, seq) -> bytes:
    return (struct.pack("<BBH", status, int(last), delivered) + struct.pack("<I", total)
            + next_idx.to_bytes(6, "little") + bytes([seq, 0]))


def samples(n, bits, seed=1):
    rng = np.random.default_rng(seed)
    lim = (1 << (bits - 1)) - 1
    return rng.integers(-lim, lim + 1, n), rng.integers(-lim, lim + 1, n)


def data_bytes(si, sq, first, count, valid) -> bytes:
    out = bytearray()
    for k in range(count):
        if k < valid:
            out += struct.pack("<bb", int(si[first + k]), int(sq[first + k]))
        else:
            out += b"\x80\x80"
    return bytes(out)


def record_bytes(rec) -> bytes:
    return b"".join(beat_bytes(b) for b in rec)


@pytest.mark.parametrize("bits", [5, 3])
def test_full_and_short_records(bits):
    n0, length, base = 1000, 2 * 2032 + 24, 600
    si, sq = samples(8000, bits)
    recs = snap.snapshot_records(si, sq, n0, length, band=1, seq=0x5C, comp_bits=bits,
                                 base_idx=base)
    assert [len(r) for r in recs] == [256, 256, 2 + 3]
    total = 0
    for r, rec in enumerate(recs):
        ann = min(2032, length - 2032 * r)
        first = n0 + 2032 * r
        total += ann
        want = (header_bytes(1, 0x5C, bits, r, first, ann)
                + data_bytes(si, sq, first - base, ann, ann)
                + trailer_bytes(0, r == 2, ann, total, first + ann, 0x5C))
        assert record_bytes(rec) == want, f"record {r}"


def test_overrun_inside_a_beat():
    """Wearable groups of 4: the writer overtook the snapshot at sample 4 of a data beat."""
    si, sq = samples(6000, 3, seed=2)
    n0, length, delivered = 0, 3000, 2032 + 12
    end = snap.SnapEnd(snap.SNAP_OVERRUN, delivered)
    recs = snap.snapshot_records(si, sq, n0, length, band=0, seq=7, comp_bits=3, end=end)
    assert len(recs) == 2
    ann = 3000 - 2032
    want = (header_bytes(0, 7, 3, 1, 2032, ann) + data_bytes(si, sq, 2032, ann, 12)
            + trailer_bytes(1, True, 12, delivered, 2032 + 12, 7))
    assert record_bytes(recs[1]) == want
    assert recs[1][2] >> 64 == 0x8080_8080_8080_8080  # samples 4..7 of beat 1: markers
    assert snap.decode_trailer(recs[0][-1])["last"] == 0
    assert snap.decode_trailer(recs[0][-1])["status"] == 0


@pytest.mark.parametrize("delivered", [0, 2032, 4064])
def test_early_end_at_a_record_boundary(delivered):
    si, sq = samples(12000, 5, seed=3)
    n0, length = 64, 3 * 2032 + 8
    end = snap.SnapEnd(snap.SNAP_BAND_STOPPED, delivered)
    recs = snap.snapshot_records(si, sq, n0, length, band=0, seq=255, comp_bits=5, end=end)
    closing = delivered // 2032
    assert len(recs) == closing + 1
    assert [len(r) for r in recs[:closing]] == [256] * closing
    first = n0 + delivered
    want = (header_bytes(0, 255, 5, closing, first, 0)
            + trailer_bytes(2, True, 0, delivered, first, 255))
    assert record_bytes(recs[-1]) == want


def test_abort_mid_record():
    si, sq = samples(3000, 5, seed=4)
    end = snap.SnapEnd(snap.SNAP_ABORTED, 800)
    recs = snap.snapshot_records(si, sq, 16, 1600, band=0, seq=1, comp_bits=5, end=end)
    assert len(recs) == 1 and len(recs[0]) == 1600 // 8 + 2
    assert record_bytes(recs[0]) == (header_bytes(0, 1, 5, 0, 16, 1600)
                                     + data_bytes(si, sq, 16, 1600, 800)
                                     + trailer_bytes(3, True, 800, 800, 816, 1))


def test_markers_never_a_sample():
    for bits in (5, 3):
        lim = (1 << (bits - 1)) - 1
        assert -128 < -lim and snap.MARKER == 0x80


@pytest.mark.parametrize("status", snap.REFUSALS)
def test_refusals_write_nothing(status):
    si, sq = samples(100, 5)
    assert snap.snapshot_records(si, sq, 0, 64, band=0, seq=0, comp_bits=5,
                                 end=snap.SnapEnd(status, 0)) == []


def test_bad_ends_rejected():
    si, sq = samples(100, 5)
    with pytest.raises(ValueError):
        snap.snapshot_records(si, sq, 0, 12, band=0, seq=0, comp_bits=5)
    with pytest.raises(ValueError):
        snap.snapshot_records(si, sq, 0, 64, band=0, seq=0, comp_bits=5,
                              end=snap.SnapEnd(snap.SNAP_OVERRUN, 64))


def test_strobe_start():
    # ceil((C - T) / D) + offset: (1000 - 7) / 4 = 248.25 -> 249.
    assert snap.strobe_start(1000, 7, 4, 0) == 249
    assert snap.strobe_start(1003, 7, 4, -9) == 240
    assert snap.strobe_start(6, 7, 1, 100) is None
    assert snap.strobe_start(107, 7, 1, -101) is None
    assert snap.strobe_start(107, 7, 1, -100) == 0


def test_checks():
    assert snap.arm_refusal(1, 1, True, 64) == snap.SNAP_REFUSED_BAND
    assert snap.arm_refusal(0, 1, False, 12) == snap.SNAP_REFUSED_BAND
    assert snap.arm_refusal(0, 1, True, 0) == snap.SNAP_REFUSED_LEN
    assert snap.arm_refusal(0, 2, True, 12) == snap.SNAP_REFUSED_LEN
    assert snap.arm_refusal(0, 2, True, 8) is None
    assert snap.past_refused(99, 16228, 16128)
    assert not snap.past_refused(100, 16228, 16128)


def test_status_register():
    ok = snap.status_after(0, snap.SnapEnd(), 3)
    assert ok == (1 << 2) | 3 << 16
    lost = snap.status_after(ok, snap.SnapEnd(snap.SNAP_OVERRUN, 40), 4)
    assert lost == (1 << 2) | (1 << 3) | 1 << 8 | 4 << 16
    old = snap.status_after(lost, snap.SnapEnd(snap.SNAP_REFUSED_OLD), 5)
    assert old == (1 << 2) | (1 << 3) | (1 << 4) | 4 << 8 | 5 << 16
    assert [snap.raises_error_event(s) for s in range(8)] == [False, True, True, False,
                                                              True, True, True, True]
