"""One DMA read request of the acquisition unit as the memory agent served it."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class AcqRdItem:
    addr: int          # byte address of the request
    beats: int
    cycle: int         # harness cycle of the request handshake
    resp: int = 0      # response code given (0 OKAY, 2 SLVERR, 3 DECERR)
    err_beat: int | None = None
    done_cycle: int = -1

    def __str__(self) -> str:
        return f"read {self.beats} beats at {self.addr:#012x} (cycle {self.cycle}, resp {self.resp})"
