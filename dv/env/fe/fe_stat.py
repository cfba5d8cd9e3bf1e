"""The front end's status of one port (acg_pkg fe_stat_t: flags, blank and drop counts, time
capture, start tag, histogram), decoded from its flat value for the front-end unit
harness."""

from __future__ import annotations

import dataclasses

from env.fe.fe_types import HIST_COUNT_BITS


@dataclasses.dataclass
class FeStat:
    running: bool
    fifo_overflow: bool
    captured: bool
    capture_lost: bool
    blank_count: int
    drop_count: int
    time_capture: int
    start_tag: int
    hist_seq: int
    hist_i: list
    hist_q: list

    @classmethod
    def decode(cls, value: int) -> "FeStat":
        """fe_stat_t, fields from the least significant end: hist_q, hist_i, hist_seq,
        start_tag, time_capture, drop_count, blank_count, then the four flags."""
        pos = 0

        def take(bits):
            nonlocal pos
            field = (value >> pos) & ((1 << bits) - 1)
            pos += bits
            return field

        hist_q = [take(HIST_COUNT_BITS) for _ in range(16)]
        hist_i = [take(HIST_COUNT_BITS) for _ in range(16)]
        hist_seq = take(32)
        start_tag = take(48)
        time_capture = take(48)
        drop_count = take(32)
        blank_count = take(32)
        capture_lost = bool(take(1))
        captured = bool(take(1))
        fifo_overflow = bool(take(1))
        running = bool(take(1))
        return cls(running, fifo_overflow, captured, capture_lost, blank_count, drop_count,
                   time_capture, start_tag, hist_seq, hist_i, hist_q)
