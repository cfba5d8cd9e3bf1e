"""A write burst of the results DMA as RingState sees it on AW: the ring generation, address
and beats, the beats it carries per record, and the bus cycle."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class Burst:
    """A write burst as seen on AW, with the beats it carries per record."""

    gen: int
    addr: int
    beats: int
    records: dict
    cycle: int
