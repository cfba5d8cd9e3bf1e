"""An error response the results-DMA test memory (DmaMem) gave: the direction, AXI ID, address
and beats of the burst and the response, recorded for the tests' checks."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class GivenError:
    write: bool
    id: int
    addr: int
    beats: int
    resp: int
