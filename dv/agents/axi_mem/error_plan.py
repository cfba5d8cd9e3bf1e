"""The error responses a memory agent gives: chosen bursts (PlannedError: AXI ID, address
range, bursts to skip, how many), address windows (ErrorWindow: every burst touching a range),
and random errors at the rates of the configuration. Every error given is logged."""

from __future__ import annotations

import random

from env.common.given_error import GivenError


class ErrorPlan:
    def __init__(self, rng: random.Random, cfg):
        self.rng = rng
        self.cfg = cfg
        self.plans: list = []        # PlannedError, in the order planned
        self.windows: list = []      # ErrorWindow
        self.given: list[GivenError] = []
        self.errors_given: list[tuple[str, int, int]] = []  # (kind, address, response)

    def decide(self, write: bool, burst_id: int, addr: int, beats: int,
               beat_bytes: int = 16) -> int | None:
        """The response of a burst: None for OKAY, else SLVERR or DECERR."""
        resp = self._planned(write, burst_id, addr, beats * beat_bytes)
        if resp is None:
            resp = self._window(write, addr, beats * beat_bytes)
        if resp is None:
            resp = self._random(write, burst_id)
        if resp is not None:
            self.given.append(GivenError(write, burst_id, addr, beats, int(resp)))
            self.errors_given.append(("write" if write else "read", addr, int(resp)))
        return resp

    def _planned(self, write, burst_id, addr, length):
        for plan in self.plans:
            if plan.write != write or plan.count == 0:
                continue
            if not plan.matches(burst_id, addr, length):
                continue
            if plan.skip > 0:
                plan.skip -= 1
                continue
            if plan.count is not None:
                plan.count -= 1
            return plan.resp
        return None

    def _window(self, write, addr, length):
        for window in self.windows:
            wanted = window.writes if write else window.reads
            if wanted and window.count != 0 and window.hits(addr, length):
                if window.count is not None:
                    window.count -= 1
                return window.resp
        return None

    def _random(self, write, burst_id):
        cfg = self.cfg
        rate = cfg.write_error_rate if write else cfg.read_error_rate
        if not rate:
            return None
        if write and cfg.error_ids is not None and burst_id not in cfg.error_ids:
            return None
        if self.rng.random() >= rate:
            return None
        return self.rng.choice(cfg.error_resps)

    def count(self, write: bool | None = None) -> int:
        return sum(1 for g in self.given if write is None or g.write == write)
