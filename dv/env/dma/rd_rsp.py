"""One answer beat of the results DMA's read port (dma_rd_rsp_t: data, response, last), as
unpack_rd_rsp of the harness layouts decodes it."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class RdRsp:
    data: int
    resp: int
    last: bool
