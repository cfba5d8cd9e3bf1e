"""One channel of a lane test as LaneScoreboard checks it: its global index, configuration,
start values, START shadow and memory code, the host commits sent to it (with the cycle they
landed), the loop updates sent on time, the overrun point and the epochs it must close."""

from __future__ import annotations


class LaneChannel:
    def __init__(self, chan, cfg, start, shadow, mcode=None):
        self.chan = chan
        self.cfg = dict(cfg)
        self.start = dict(start)
        self.shadow = dict(shadow)
        self.mcode = mcode
        self.commits = []        # (landing cycle, shadow dict)
        self.overrun_idx = None  # first sample of the group the buffer returned as overrun
        self.min_epochs = 1      # epochs the test requires the channel to close
        self.loop_updates = []   # (target epoch, {code_rate, carr_rate}) sent on time
