"""Snapshot capture: the records a snapshot writes into the snapshot ring, bit for bit, and the
status registers it leaves, from the band samples (snapshot unit page; data formats page,
"Snapshot record"; registers page, "Snapshot capture (0x0D000)").

A snapshot of N samples from band sample n0 is ceil(N / 2032) records (at least one); record r
announces A = min(2032, N - 2032 r) samples from n0 + 2032 r: a header beat, A / 8 data beats
of eight samples (sample k of a beat at bits [16k +: 16], I in the low byte, Q in the high
byte, each the stored component sign-extended to a signed byte) and a trailer beat.

A snapshot that ends early (any status but SnapOk) after d delivered samples: the record in
which it ends keeps its announced length, every sample position from d on holds the marker
I = Q = -128 (0x80, 0x80), its trailer carries the status, `last` and the first lost index
n0 + d, and no record follows. If it ends exactly at a record boundary (d a multiple of 2032,
d = 0 included) it closes with a record announcing 0 samples: header and trailer only.
Refusals (codes 4 to 7) and an end before the start is resolved write no record.

Where a snapshot ends early is decided by timing (when the writer overtakes it, when the band
stops): the caller gives the end (status, delivered samples), read from the design's last
trailer or chosen by the test, and the model gives every beat of every record for that end.
The model also gives the trailer's and SNAP_STATUS's fields for that end, the strobe mode's
start index and the refusal rules of the arm and past checks.
"""

from __future__ import annotations

from dataclasses import dataclass

REC_SNAPSHOT = 0x03
REC_SAMPLES = 2032
BEAT_SAMPLES = 8
BEAT_BITS = 128
SLOT_BEATS = 256
FMT_INT8 = 0
MARKER = 0x80
SEQ_MASK = 0xFF

# snap_status_e
SNAP_OK = 0
SNAP_OVERRUN = 1
SNAP_BAND_STOPPED = 2
SNAP_ABORTED = 3
SNAP_REFUSED_OLD = 4
SNAP_REFUSED_BEFORE = 5
SNAP_REFUSED_BAND = 6
SNAP_REFUSED_LEN = 7
REFUSALS = (SNAP_REFUSED_OLD, SNAP_REFUSED_BEFORE, SNAP_REFUSED_BAND, SNAP_REFUSED_LEN)
# Statuses that pulse the unit's error event (IRQ_STATUS bit 6).
ERROR_EVENT_STATUSES = (SNAP_OVERRUN, SNAP_BAND_STOPPED) + REFUSALS

# SNAP_STATUS bits
ST_BUSY = 1 << 0
ST_WAITING = 1 << 1
ST_DONE = 1 << 2
ST_LOST = 1 << 3
ST_REFUSED = 1 << 4
ST_BAND_STOPPED = 1 << 5
ST_ABORTED = 1 << 6
ST_STICKY = ST_DONE | ST_LOST | ST_REFUSED | ST_BAND_STOPPED | ST_ABORTED
ST_CODE_LSB = 8
ST_SEQ_LSB = 16

SETTLE_SAMPLES = 256


def _byte(v: int) -> int:
    return int(v) & 0xFF


def header_beat(band: int, seq: int, comp_bits: int, rec_idx: int, first_idx: int,
                announced: int) -> int:
    return (REC_SNAPSHOT | (band & 0xFF) << 8 | (seq & SEQ_MASK) << 16 | (comp_bits & 0xF) << 24
            | FMT_INT8 << 28 | (rec_idx & 0xFFFFFFFF) << 32
            | (first_idx & ((1 << 48) - 1)) << 64 | (announced & 0xFFFF) << 112)


def trailer_beat(status: int, last: bool, delivered: int, total: int, next_idx: int,
                 seq: int) -> int:
    return ((status & 0xF) | int(last) << 8 | (delivered & 0xFFFF) << 16
            | (total & 0xFFFFFFFF) << 32 | (next_idx & ((1 << 48) - 1)) << 64
            | (seq & SEQ_MASK) << 112)


def decode_header(beat: int) -> dict:
    return {"type": beat & 0xFF, "band": (beat >> 8) & 0xFF, "seq": (beat >> 16) & 0xFF,
            "comp_bits": (beat >> 24) & 0xF, "fmt": (beat >> 28) & 0xF,
            "rec_idx": (beat >> 32) & 0xFFFFFFFF, "first_idx": (beat >> 64) & ((1 << 48) - 1),
            "announced": (beat >> 112) & 0xFFFF}


def decode_trailer(beat: int) -> dict:
    return {"status": beat & 0xF, "reserved_lo": (beat >> 4) & 0xF, "last": (beat >> 8) & 1,
            "reserved_mid": (beat >> 9) & 0x7F, "delivered": (beat >> 16) & 0xFFFF,
            "total": (beat >> 32) & 0xFFFFFFFF, "next_idx": (beat >> 64) & ((1 << 48) - 1),
            "seq": (beat >> 112) & 0xFF, "reserved_hi": (beat >> 120) & 0xFF}


def data_beat(samples_i, samples_q, first: int, valid: int) -> int:
    """One data beat of the samples first .. first + 7 of the arrays, the positions from valid
    on (0 .. 8) holding the marker."""
    beat = 0
    for k in range(BEAT_SAMPLES):
        if k < valid:
            lane = _byte(samples_i[first + k]) | _byte(samples_q[first + k]) << 8
        else:
            lane = MARKER | MARKER << 8
        beat |= lane << (16 * k)
    return beat


def record_count(length: int) -> int:
    return max(1, -(-length // REC_SAMPLES))


def strobe_start(capture: int, start_tag: int, decim: int, offset: int) -> int | None:
    """n0 of the strobe mode, ceil((C - T) / D) + offset, or None when the snapshot is refused
    with SnapRefusedBefore (C below T, or a negative result)."""
    if capture < start_tag:
        return None
    n0 = -(-(capture - start_tag) // decim) + offset
    return None if n0 < 0 else n0


def arm_refusal(band: int, num_bands: int, band_running: bool, length: int) -> int | None:
    """The arm check's refusal code, or None (the band check first)."""
    if band >= num_bands or not band_running:
        return SNAP_REFUSED_BAND
    if length == 0 or length % BEAT_SAMPLES:
        return SNAP_REFUSED_LEN
    return None


def past_refused(n0: int, wr_idx: int, depth: int) -> bool:
    """The past check: n0 below the overrun limit wr_idx - depth."""
    return n0 < wr_idx - depth


@dataclass
class SnapEnd:
    """How a snapshot ended: its status and the samples delivered (None: all of them)."""

    status: int = SNAP_OK
    delivered: int | None = None


def snapshot_records(samples_i, samples_q, n0: int, length: int, *, band: int, seq: int,
                     comp_bits: int, base_idx: int = 0, end: SnapEnd | None = None
                     ) -> list[list[int]]:
    """The records of a snapshot, each a list of 128-bit beats (header first, trailer last).

    samples_i, samples_q: stored components of the band, index k holding band sample
    base_idx + k; only the delivered samples are read. end: SnapEnd (default: SnapOk, every
    sample delivered)."""
    if length <= 0 or length % BEAT_SAMPLES:
        raise ValueError(f"snapshot length {length} is not a positive multiple of 8")
    end = end or SnapEnd()
    if end.status in REFUSALS:
        return []
    delivered = length if end.delivered is None else int(end.delivered)
    if end.status == SNAP_OK and delivered != length:
        raise ValueError("SnapOk delivers every sample")
    if end.status != SNAP_OK and not 0 <= delivered < length:
        raise ValueError(f"an early end delivers 0 .. {length - 1} samples, not {delivered}")
    records = []
    r = 0
    while True:
        rec_first = n0 + REC_SAMPLES * r
        left = length - REC_SAMPLES * r
        done = REC_SAMPLES * r
        ended_before = end.status != SNAP_OK and delivered <= done
        announced = 0 if ended_before else min(REC_SAMPLES, left)
        beats = [header_beat(band, seq, comp_bits, r, rec_first, announced)]
        in_rec = min(max(delivered - done, 0), announced)
        for j in range(announced // BEAT_SAMPLES):
            valid = min(max(in_rec - BEAT_SAMPLES * j, 0), BEAT_SAMPLES)
            beats.append(data_beat(samples_i, samples_q, rec_first + BEAT_SAMPLES * j - base_idx,
                                   valid))
        last = ended_before or in_rec < announced or done + announced >= length
        status = end.status if last else SNAP_OK
        beats.append(trailer_beat(status, last, in_rec, done + in_rec, rec_first + in_rec, seq))
        records.append(beats)
        if last:
            return records
        r += 1


def status_after(prev: int, end: SnapEnd, seq: int) -> int:
    """SNAP_STATUS once a snapshot has ended (not busy, not waiting), from the value before its
    ARM: the sticky bits of earlier snapshots kept, done and the class bit set, the code and
    the sequence number of its ARM."""
    sticky = (prev & ST_STICKY) | ST_DONE
    sticky |= {SNAP_OVERRUN: ST_LOST, SNAP_BAND_STOPPED: ST_BAND_STOPPED,
               SNAP_ABORTED: ST_ABORTED}.get(end.status, 0)
    if end.status in REFUSALS:
        sticky |= ST_REFUSED
    return sticky | (end.status & 0xF) << ST_CODE_LSB | (seq & SEQ_MASK) << ST_SEQ_LSB


def raises_error_event(status: int) -> bool:
    return status in ERROR_EVENT_STATUSES


def records_beats(records) -> int:
    return sum(len(r) for r in records)
