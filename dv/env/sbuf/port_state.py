"""State of one sample-buffer read port in SbufDriver: the requests queued and in flight, the
port's random ready pattern, the cycles of its responses, the statuses checked, and a
pending abort."""

from __future__ import annotations

import collections
import random

from env.sbuf.sbuf_burst import Burst


class PortState:
    def __init__(self, index: int, rng: random.Random):
        self.index = index
        self.pending: collections.deque = collections.deque()
        self.in_flight: list[Burst] = []
        self.rng = rng
        self.ready_busy = 0.0
        self.rsp_cycles: list[int] = []
        self.checked = collections.Counter()
        self.abort_next = False
        self.dropped = 0
