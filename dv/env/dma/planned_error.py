"""An error response planned in the results-DMA test memory (DmaMem): which bursts (AXI ID,
address range, direction, how many to skip) answer which response, and how many of them."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class PlannedError:
    """The bursts that answer resp: those of AXI ID `id` (None: any) touching [addr, addr +
    size) (addr None: any address), skipping the first `skip` such bursts; `count` bursts get
    the error (None: every one)."""

    resp: int
    id: int | None = None
    addr: int | None = None
    size: int = 1
    skip: int = 0
    count: int | None = 1
    write: bool = True

    def matches(self, burst_id: int, addr: int, length: int) -> bool:
        if self.id is not None and burst_id != self.id:
            return False
        if self.addr is not None and not (addr < self.addr + self.size
                                          and self.addr < addr + length):
            return False
        return True
