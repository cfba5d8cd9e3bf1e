"""The front end's band event (acg_pkg band_evt_t) of one band, decoded from its flat value
for the front-end unit harness."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class BandEvt:
    running: bool
    cfg_refused: bool
    overflow_stop: bool

    @classmethod
    def decode(cls, value: int) -> "BandEvt":
        """band_evt_t: {running, cfg_refused, overflow_stop}."""
        return cls(bool(value >> 2 & 1), bool(value >> 1 & 1), bool(value & 1))
