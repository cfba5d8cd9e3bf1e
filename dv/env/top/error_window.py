"""An error window of the system memory (the memory agent, dv/agents/axi_mem): the address
range, the response and the directions of the accesses that answer an error, and how many bursts
still get it."""

from __future__ import annotations

import dataclasses

from cocotbext.axi import AxiResp


@dataclasses.dataclass
class ErrorWindow:
    """Accesses touching [base, base + size) answer resp; writes and/or reads; count = how many
    bursts still get the error (None: every one)."""

    base: int
    size: int
    resp: int = AxiResp.SLVERR
    writes: bool = True
    reads: bool = True
    count: int | None = None

    def hits(self, addr: int, length: int) -> bool:
        return addr < self.base + self.size and self.base < addr + length
