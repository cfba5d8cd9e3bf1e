"""Records the acquisition unit writes to the correlation-map ring, as lists of 128-bit beats
(formats page, "Correlation-map record", "Job-done record", "Peak record").

A map dump is B records; record r holds the memory addresses d = r T/B .. (r+1) T/B - 1, for
each address the entries e = s B + b (e = 0 .. S B - 1). Values are a little-endian bit stream
from beat 1: 16 bits per amplitude, 32 bits per complex value (I in [15:0], Q in [31:16]).
"""

from __future__ import annotations

import dataclasses

import numpy as np

from . import params
from .acq_desc import (MAP_FMT_AMPLITUDE, MAP_FMT_COMPLEX, MAP_INTERVAL_FINAL, MAP_WIDTH,
                       NO_CHANNEL, PEAK_COUNT, AcqCfg, get_field, put_field)

JOB_REC_BEATS = 11
MASK128 = (1 << 128) - 1

# ---- Map records -------------------------------------------------------------------------------


def map_header(cfg: AcqCfg, *, tag: int, index: int, fmt: int, interval: int, n0: int,
               groups: int, rate: int) -> int:
    """Beat 0 of a correlation-map record (map_header_t)."""
    return (put_field(params.REC_CORR_MAP, 0, 8) | put_field(tag, 8, 8, "tag")
            | put_field(index, 16, 8, "index") | put_field(fmt, 24, 8, "fmt")
            | put_field(interval, 32, 16, "interval") | put_field(cfg.S * cfg.T, 48, 16, "count")
            | put_field(n0, 64, 48, "n0") | put_field(groups, 112, 2, "groups")
            | put_field(rate, 114, 2, "rate"))


def decode_map_header(beat: int) -> dict:
    return {"rec_type": get_field(beat, 0, 8), "tag": get_field(beat, 8, 8),
            "index": get_field(beat, 16, 8), "fmt": get_field(beat, 24, 8),
            "interval": get_field(beat, 32, 16), "count": get_field(beat, 48, 16),
            "n0": get_field(beat, 64, 48), "groups": get_field(beat, 112, 2),
            "rate": get_field(beat, 114, 2), "reserved": get_field(beat, 116, 12)}


def _stream_beats(values: np.ndarray, bits: int) -> list[int]:
    """Unsigned values (each < 2^bits) as a little-endian bit stream of 128-bit beats."""
    per_beat = 128 // bits
    values = np.asarray(values, dtype=np.uint64).reshape(-1)
    if len(values) % per_beat:
        raise ValueError("values do not fill whole beats")
    dtype = {16: "<u2", 32: "<u4"}[bits]
    raw = values.astype(dtype).tobytes()
    return [int.from_bytes(raw[k:k + 16], "little") for k in range(0, len(raw), 16)]


def _record_chunks(dump: np.ndarray, cfg: AcqCfg):
    """dump is (T, S, B) in memory order; yields (r, values of record r in dump order)."""
    per = cfg.T // cfg.B
    for r in range(cfg.B):
        yield r, dump[r * per:(r + 1) * per].reshape(-1)


def amplitude_map_records(dump: np.ndarray, cfg: AcqCfg, *, tag: int, n0: int, groups: int,
                          rate: int, map_shift: int) -> list[list[int]]:
    """B records of the final map: usat_16(floor(N / 2^map_shift)) per value."""
    vals = np.minimum(np.asarray(dump, dtype=np.int64) >> int(map_shift), (1 << MAP_WIDTH) - 1)
    out = []
    for r, chunk in _record_chunks(vals, cfg):
        head = map_header(cfg, tag=tag, index=r, fmt=MAP_FMT_AMPLITUDE,
                          interval=MAP_INTERVAL_FINAL, n0=n0, groups=groups, rate=rate)
        out.append([head] + _stream_beats(chunk, 16))
    return out


def complex_map_records(coh_i: np.ndarray, coh_q: np.ndarray, cfg: AcqCfg, *, tag: int,
                        interval: int, n0: int, groups: int, rate: int,
                        map_shift: int) -> list[list[int]]:
    """B records of one interval's coherent values (bypass): sat_16(floor(C / 2^map_shift)),
    I in bits [15:0] and Q in [31:16] of each 32-bit value."""
    lim = (1 << (MAP_WIDTH - 1)) - 1
    ci = np.clip(np.asarray(coh_i, dtype=np.int64) >> int(map_shift), -lim, lim)
    cq = np.clip(np.asarray(coh_q, dtype=np.int64) >> int(map_shift), -lim, lim)
    packed = (ci & 0xFFFF) | ((cq & 0xFFFF) << 16)
    out = []
    for r, chunk in _record_chunks(packed, cfg):
        head = map_header(cfg, tag=tag, index=r, fmt=MAP_FMT_COMPLEX, interval=interval,
                          n0=n0, groups=groups, rate=rate)
        out.append([head] + _stream_beats(chunk, 32))
    return out


def map_record_values(record: list[int], cfg: AcqCfg) -> tuple[dict, np.ndarray]:
    """(header fields, values) of a map record: amplitudes as unsigned, complex values as a
    (count, 2) array of signed I, Q."""
    head = decode_map_header(record[0])
    raw = b"".join(int(b).to_bytes(16, "little") for b in record[1:])
    if head["fmt"] == MAP_FMT_COMPLEX:
        v = np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(-1, 2)
    else:
        v = np.frombuffer(raw, dtype="<u2").astype(np.int64)
    return head, v


# ---- Job-done record ---------------------------------------------------------------------------


@dataclasses.dataclass
class Peak:
    """A peak-list entry: code g, hypothesis h, bin b, amplitude N."""
    g: int
    h: int
    b: int
    amp: int


def peak_beat(peak: Peak | None) -> int:
    if peak is None:
        return 0
    return (put_field(peak.h, 0, 16, "h") | put_field(peak.b, 16, 8, "b")
            | put_field(peak.g, 24, 8, "g") | put_field(peak.amp, 32, 32, "amp"))


def decode_peak_beat(beat: int) -> Peak:
    return Peak(g=get_field(beat, 24, 8), h=get_field(beat, 0, 16), b=get_field(beat, 16, 8),
                amp=get_field(beat, 32, 32))


@dataclasses.dataclass
class JobDone:
    """Fields of a job-done record. mac_cycles and job_cycles are the design's cycle counts,
    outside the bit-exact contract: the model leaves them 0 (see JOB_DONE_MASK)."""
    tag: int = 0
    status: int = 0
    peaks: list = dataclasses.field(default_factory=list)
    ho_chan: int = NO_CHANNEL
    detected: int = 0
    confirmed: int = 0
    handed_over: int = 0
    n0: int = 0
    floor: int = 0
    mac_cycles: int = 0
    job_cycles: int = 0
    conf_floor: int = 0
    conf_peak: Peak | None = None
    ho_start: int = 0

    def beats(self) -> list[int]:
        if len(self.peaks) > PEAK_COUNT:
            raise ValueError("at most eight peaks")
        b0 = (put_field(params.REC_JOB_DONE, 0, 8) | put_field(self.tag, 8, 8, "tag")
              | put_field(int(self.status), 16, 8, "status")
              | put_field(len(self.peaks), 24, 8, "peaks")
              | put_field(self.ho_chan, 32, 16, "ho_chan")
              | put_field(self.detected, 48, 1, "detected")
              | put_field(self.confirmed, 49, 1, "confirmed")
              | put_field(self.handed_over, 50, 1, "handed_over")
              | put_field(self.n0, 64, 48, "n0"))
        b1 = (put_field(self.floor, 0, 32, "floor")
              | put_field(self.mac_cycles & 0xFFFF_FFFF, 32, 32, "mac_cycles")
              | put_field(self.job_cycles & 0xFFFF_FFFF, 64, 32, "job_cycles")
              | put_field(self.conf_floor, 96, 32, "conf_floor"))
        peaks = [peak_beat(p) for p in self.peaks] + [0] * (PEAK_COUNT - len(self.peaks))
        b10 = peak_beat(self.conf_peak) | put_field(self.ho_start, 64, 48, "ho_start")
        return [b0, b1] + peaks + [b10]


def decode_job_done(beats) -> JobDone:
    beats = [int(b) for b in beats]
    if len(beats) != JOB_REC_BEATS:
        raise ValueError("a job-done record is 11 beats")
    count = get_field(beats[0], 24, 8)
    conf = beats[10] & ((1 << 64) - 1)
    return JobDone(tag=get_field(beats[0], 8, 8), status=get_field(beats[0], 16, 8),
                   peaks=[decode_peak_beat(beats[2 + k]) for k in range(min(count, PEAK_COUNT))],
                   ho_chan=get_field(beats[0], 32, 16), detected=get_field(beats[0], 48, 1),
                   confirmed=get_field(beats[0], 49, 1), handed_over=get_field(beats[0], 50, 1),
                   n0=get_field(beats[0], 64, 48), floor=get_field(beats[1], 0, 32),
                   mac_cycles=get_field(beats[1], 32, 32), job_cycles=get_field(beats[1], 64, 32),
                   conf_floor=get_field(beats[1], 96, 32),
                   conf_peak=decode_peak_beat(conf) if conf else None,
                   ho_start=get_field(beats[10], 64, 48))


# Bits of each job-done beat that the model predicts: everything but the two cycle fields of
# beat 1 (correlator running cycles [63:32], job cycles [95:64]), which depend on the
# implementation's timing (acquisition unit page, "Throughput and busy fraction"); the model
# writes them as 0.
JOB_DONE_MASK = [MASK128, MASK128 & ~(((1 << 64) - 1) << 32)] + [MASK128] * 9


def job_mask(mac_known: bool = True) -> list[int]:
    """JOB_DONE_MASK (mac_known is accepted for callers that pass it; both cycle fields are
    outside the bit-exact contract whatever it is)."""
    return list(JOB_DONE_MASK)
