"""One burst inside the adversarial subordinate: its address payload and handshake cycles, its
beats, the response chosen for it and the cycle its response or next read beat is due."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class MemBurst:
    write: bool
    id: int
    addr: int
    beats: int
    seq: int                       # order of completion (writes) or acceptance (reads)
    addr_cycle: int                # AW or AR handshake
    first_w_cycle: int = -1        # writes: first and last W handshakes
    last_w_cycle: int = -1
    resp: int = 0                  # the burst's response (reads: the first beat not OKAY)
    beat_resp: list = dataclasses.field(default_factory=list)   # reads: per beat
    data: list = dataclasses.field(default_factory=list)        # reads: per beat
    due: int = 0                   # cycle of the B handshake or first R handshake, at the earliest
    sent: int = 0                  # reads: beats pushed
