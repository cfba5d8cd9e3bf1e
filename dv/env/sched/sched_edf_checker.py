"""Earliest-deadline-first check of the grants a scheduler made, from the recorded history.

The specification (architecture, "Channel scheduler") grants, among the eligible channels, the
one with the smallest weighted slack (next_idx + 8*sbuf_words - SbufGuardSamples - wr_idx) * D,
ties to the lower channel index; a channel is eligible when it is starting or running, has no
slot in flight and has at least SlotGroupsMin whole groups written; a grant covers
min(256, groups fully written) groups. The scheduler may decide on a state up to a few cycles
old, so a grant passes when, at some cycle of the `window` cycles up to the cycle it was first
offered, the granted channel was the EDF choice of the state of that cycle.
"""

from __future__ import annotations

from env.common.history import History
from env.lane.lane_cfg import CHAN_RUNNING, CHAN_STARTING, SLOT_GROUPS_MAX, SLOT_GROUPS_MIN, \
    buffer_window


class SchedEdfChecker:
    """Rebuilds per-channel state, read index, in-flight slot and write indices from a
    SchedMonitor, then checks every grant. decim[b] is the band's decimation factor,
    chan_band[k] the band of local channel k, starts a list of (cycle, local channel,
    start_idx) of the START commands that took effect."""

    def __init__(self, cfg: dict, lane_idx: int, window: int):
        self.cfg = cfg
        self.lane_idx = lane_idx
        self.window = window
        self.num_local = cfg["num_channels"] // cfg["num_lanes"]
        self.buf = buffer_window(cfg)
        self.lane_samples = cfg["lane_samples"]

    def local(self, chan: int) -> int:
        return chan // self.cfg["num_lanes"]

    def build(self, mon, decim, chan_band, starts):
        n = self.num_local
        self.state = [History(0) for _ in range(n)]
        for cycle, states in mon.states:
            for k in range(n):
                if self.state[k].at(cycle) != states[k]:
                    self.state[k].set(cycle, states[k])
        self.next_idx = [History(0) for _ in range(n)]
        self.flight = [History(False) for _ in range(n)]
        events = []
        for cycle, k, start_idx in starts:
            events.append((cycle, 0, k, start_idx))
        for g in mon.grants:
            # A grant offered is committed (valid and payload hold until taken).
            events.append((g["offer"], 1, self.local(g["chan"]), None))
        for d in mon.dones:
            events.append((d["cycle"] + 1, 2, self.local(d["chan"]), d["next_idx"]))
        for cycle, kind, k, value in sorted(events):
            if kind == 0:
                self.next_idx[k].set(cycle, value)
            elif kind == 1:
                self.flight[k].set(cycle, True)
            else:
                self.flight[k].set(cycle, False)
                self.next_idx[k].set(cycle, value)
        self.wr = []
        for band_log in mon.wr:
            h = History(0)
            for cycle, value in band_log:
                h.set(cycle, value)
            self.wr.append(h)
        self.decim = list(decim)
        self.chan_band = list(chan_band)

    def avail(self, k: int, cycle: int) -> int:
        wr = self.wr[self.chan_band[k]].at(cycle)
        nxt = self.next_idx[k].at(cycle)
        return max(0, (wr - nxt) // self.lane_samples)

    def eligible(self, k: int, cycle: int) -> bool:
        return (self.state[k].at(cycle) in (CHAN_STARTING, CHAN_RUNNING)
                and not self.flight[k].at(cycle)
                and self.avail(k, cycle) >= SLOT_GROUPS_MIN)

    def slack(self, k: int, cycle: int) -> int:
        band = self.chan_band[k]
        wr = self.wr[band].at(cycle)
        return (self.next_idx[k].at(cycle) + self.buf - wr) * self.decim[band]

    def choice(self, cycle: int):
        best = None
        for k in range(self.num_local):
            if self.eligible(k, cycle):
                key = (self.slack(k, cycle), k)
                if best is None or key < best:
                    best = key
        return None if best is None else best[1]

    def check(self, grants) -> list[str]:
        """Problems found, one line each (empty: every grant was an EDF choice)."""
        problems = []
        for g in grants:
            k = self.local(g["chan"])
            if g["chan"] % self.cfg["num_lanes"] != self.lane_idx:
                problems.append(f"grant of channel {g['chan']} on lane {self.lane_idx}")
                continue
            offer = g["offer"]
            ok = False
            for cycle in range(offer, offer - self.window - 1, -1):
                if self.choice(cycle) == k:
                    ok = True
                    avail = self.avail(k, cycle)
                    want = min(SLOT_GROUPS_MAX, avail)
                    if g["max_groups"] > want or g["max_groups"] < SLOT_GROUPS_MIN:
                        problems.append(
                            f"grant of channel {g['chan']} at cycle {offer}: max_groups "
                            f"{g['max_groups']}, {avail} groups written")
                    if g["start_idx"] != self.next_idx[k].at(cycle):
                        problems.append(
                            f"grant of channel {g['chan']} at cycle {offer}: start "
                            f"{g['start_idx']}, read index {self.next_idx[k].at(cycle)}")
                    break
            if not ok:
                detail = []
                for cycle in (offer, offer - self.window):
                    c = self.choice(cycle)
                    detail.append(f"cycle {cycle}: EDF choice local {c}"
                                  + (f" slack {self.slack(c, cycle)}" if c is not None else ""))
                problems.append(
                    f"grant of channel {g['chan']} (local {k}) offered at cycle {offer} with "
                    f"slack {self.slack(k, offer)}, eligible {self.eligible(k, offer)}: "
                    + "; ".join(detail))
        return problems
