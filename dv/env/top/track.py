"""One satellite of an acg_top tracking test (TopTrackTestBase): its channel, the simulated
satellite and the start errors of the scenario, then the channel words, the model's epochs
and the expected epoch records the test derives for it."""

from __future__ import annotations

import dataclasses

import acg_model


@dataclasses.dataclass
class Track:
    chan: int
    sat: acg_model.Satellite
    code_err_chips: float
    freq_err_hz: float
    cfg: dict = None
    start: dict = None
    shadow: dict = None
    epochs: list = None
    records: list = None
    locks: list = None       # the lock model's results of each epoch
    required: int = 0
