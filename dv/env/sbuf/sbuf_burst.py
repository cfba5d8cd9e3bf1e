"""One read burst of a sample-buffer read port as SbufDriver tracks it: the request (start,
groups, tag), the write index seen when the request was taken, the next group expected, and
whether the burst saw the buffer not running or was aborted (with the responses after the
abort)."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class Burst:
    start: int
    groups: int
    tag: int
    w_lo: int = 0
    next_group: int = 0
    not_running_seen: bool = False
    aborted: bool = False
    tail: int = 0
