"""An AXI4 AW or AR payload of the results-DMA harness (axi_aw_t / axi_ar_t of
acg/typedef.svh), as unpack_axi_addr of the harness layouts decodes it."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class AxiAddr:
    """An AW or AR payload (axi_aw_t / axi_ar_t of acg/typedef.svh)."""

    id: int
    addr: int
    len: int
    size: int
    burst: int
    lock: int
    cache: int
    prot: int
    qos: int

    @property
    def beats(self) -> int:
        return self.len + 1
