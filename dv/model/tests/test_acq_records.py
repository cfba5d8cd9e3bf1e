"""Correlation-map and job-done record layouts against the formats page: headers and beats
assembled here from the page's bit ranges and with struct, value streams read back bit by bit,
record sizes against the ring's slot size, saturation of the 16-bit map values."""

import struct

import numpy as np
import pytest

from acg_model import acq


def _stream(beats):
    return sum(int(b) << (128 * k) for k, b in enumerate(beats))


@pytest.mark.parametrize("name", ["handset", "wearable"])
def test_amplitude_records(name):
    cfg = acq.acq_cfg(name)
    S, T, B = cfg.S, cfg.T, cfg.B
    rng = np.random.default_rng(4)
    final = rng.integers(0, 1 << 20, (T, S, B))
    final[0, 0, 0] = (1 << 32) - 1
    shift = 3
    recs = acq.amplitude_map_records(final, cfg, tag=0xA5, n0=0x1234_5678_9ABC, groups=1,
                                     rate=2, map_shift=shift)
    assert len(recs) == B
    for r, rec in enumerate(recs):
        assert len(rec) == 1 + S * T // 8
        head = rec[0]
        want = (0x02 | (0xA5 << 8) | (r << 16) | (0 << 24) | (0xFFFF << 32) | ((S * T) << 48)
                | (0x1234_5678_9ABC << 64) | (1 << 112) | (2 << 114))
        assert head == want
        bits = _stream(rec[1:])
        for v in range(S * T):
            d = r * (T // B) + v // (S * B)
            e = v % (S * B)
            got = (bits >> (16 * v)) & 0xFFFF
            assert got == min(0xFFFF, int(final[d, e // B, e % B]) >> shift)
    assert (_stream(recs[0][1:]) & 0xFFFF) == 0xFFFF   # usat_16


def test_complex_records():
    cfg = acq.acq_cfg("wearable")
    S, T, B = cfg.S, cfg.T, cfg.B
    rng = np.random.default_rng(5)
    ci = rng.integers(-(1 << 23) + 1, 1 << 23, (T, S, B))
    cq = rng.integers(-(1 << 23) + 1, 1 << 23, (T, S, B))
    ci[0, 0, 0], cq[0, 0, 0] = -(1 << 23) + 1, (1 << 23) - 1
    recs = acq.complex_map_records(ci, cq, cfg, tag=3, interval=7, n0=99, groups=0, rate=1,
                                   map_shift=4)
    assert len(recs) == B
    for r, rec in enumerate(recs):
        assert len(rec) == 1 + S * T // 4
        head = acq.decode_map_header(rec[0])
        assert (head["rec_type"], head["fmt"], head["interval"], head["index"]) == (2, 1, 7, r)
        bits = _stream(rec[1:])
        for v in range(S * T):
            d = r * (T // B) + v // (S * B)
            e = v % (S * B)
            word = (bits >> (32 * v)) & 0xFFFF_FFFF
            for half, comp in ((0, ci), (16, cq)):
                raw = (word >> half) & 0xFFFF
                got = raw - (1 << 16) if raw >> 15 else raw
                want = max(-32767, min(32767, int(comp[d, e // B, e % B]) >> 4))
                assert got == want
    first = _stream(recs[0][1:]) & 0xFFFF_FFFF
    assert first == (0x8001 | (0x7FFF << 16))   # sat_16 is symmetric


@pytest.mark.parametrize("name,slot_bytes", [("handset", 8208), ("wearable", 528)])
def test_records_fit_ring_slot(name, slot_bytes):
    cfg = acq.acq_cfg(name)
    slot_beats = 1 + cfg.S * cfg.T // 4
    assert slot_beats * 16 == slot_bytes
    zeros = np.zeros((cfg.T, cfg.S, cfg.B), dtype=np.int64)
    amp = acq.amplitude_map_records(zeros, cfg, tag=0, n0=0, groups=0, rate=0, map_shift=0)
    cpx = acq.complex_map_records(zeros, zeros, cfg, tag=0, interval=0, n0=0, groups=0,
                                  rate=0, map_shift=0)
    assert len(amp[0]) <= slot_beats and len(cpx[0]) == slot_beats
    assert 11 <= slot_beats


def test_job_done_layout():
    peaks = [acq.Peak(g=k % 4, h=1000 + k, b=k, amp=0xF000_0000 + k) for k in range(5)]
    jd = acq.JobDone(tag=0x5C, status=2, peaks=peaks, ho_chan=77, detected=1, confirmed=1,
                     handed_over=1, n0=0xABCD_EF01_2345, floor=0x1111_2222, mac_cycles=0,
                     job_cycles=0, conf_floor=0x3333_4444,
                     conf_peak=acq.Peak(g=1, h=1002, b=3, amp=0x5555_6666),
                     ho_start=0x0000_7777_8888_9999 & ((1 << 48) - 1))
    beats = jd.beats()
    assert len(beats) == 11
    data = acq.beats_to_bytes(beats)
    want = bytearray()
    want += struct.pack("<BBBBHB", 0x04, 0x5C, 2, 5, 77, 0b111) + b"\0"
    want += (0xABCD_EF01_2345).to_bytes(6, "little") + b"\0\0"
    want += struct.pack("<IIII", 0x1111_2222, 0, 0, 0x3333_4444)
    for k in range(8):
        if k < 5:
            p = peaks[k]
            want += struct.pack("<HBBI", p.h, p.b, p.g, p.amp) + bytes(8)
        else:
            want += bytes(16)
    want += struct.pack("<HBBI", 1002, 3, 1, 0x5555_6666)
    want += (0x7777_8888_9999).to_bytes(6, "little") + b"\0\0"
    assert data == bytes(want)
    back = acq.decode_job_done(beats)
    assert back == jd


def test_job_done_mask():
    mask = acq.JOB_DONE_MASK
    full = (1 << 128) - 1
    assert len(mask) == 11 and all(m == full for k, m in enumerate(mask) if k != 1)
    assert mask[1] == full & ~(((1 << 64) - 1) << 32)   # both cycle fields
