"""Scoreboard of the lane: every epoch output of every channel against the reference model.

A channel is described by LaneChannel: its global index, configuration, start values, START
shadow, the host commits sent to it (with the cycle they landed) and the profiles. The epoch at
which a host commit applies follows the timing contract (architecture, "Host shadow commits"):
the first boundary whose slot load samples the pending mark in a cycle after the commit landed
(a commit in the very cycle of that slot load, or later, waits for the following boundary); a
commit before the channel's first slot applies at its start. The boundaries' slot-load cycles
come from the harness probe of the channel state RAM (the lane's own timing); the epoch values
come only from the model.
"""

from __future__ import annotations

import numpy as np

import env.lane.lane_model_path  # noqa: F401  (puts dv/model on sys.path)
from acg_model.lane import LaneModel
from env.lane.lane_channel import LaneChannel

FIELDS = ("chan", "epoch_idx", "start_idx", "end_idx", "code_chip", "code_frac", "carr_phase",
          "carr_cycles", "code_rate", "carr_rate", "acc_i", "acc_q")


class LaneScoreboard:
    def __init__(self, cfg: dict, samples, profiles):
        """samples[b] = (i array, q array) of band b, element k = band sample k."""
        self.cfg = cfg
        self.model = LaneModel(cfg)
        self.samples = samples
        self.profiles = profiles
        self.report = []

    def boundary_loads(self, ch: LaneChannel, mon) -> list[int]:
        """Cycles of the slot loads that open epochs 0, 1, 2, ... of the channel."""
        loads = [c for c, chan in mon.loads if chan == ch.chan]
        dones = [d for d in mon.dones if d["chan"] == ch.chan]
        grants = [g for g in mon.grants if g["chan"] == ch.chan]
        # Slot k of the channel is loaded at loads[k]; it opens an epoch when it is the first
        # slot or the slot before it closed one.
        opens = []
        for k, cycle in enumerate(loads[:len(grants)]):
            if k == 0 or (k - 1 < len(dones) and dones[k - 1]["epoch_closed"]):
                opens.append(cycle)
        return opens

    def commit_epochs(self, ch: LaneChannel, mon) -> list[tuple[int, dict]]:
        opens = self.boundary_loads(ch, mon)
        out = []
        for landed, shadow in ch.commits:
            epoch = next((e for e, cycle in enumerate(opens) if cycle > landed), None)
            if epoch is None:
                epoch = len(opens)  # after the last boundary seen: applies later
            out.append((epoch, shadow))
        return out

    def check_channel(self, ch: LaneChannel, mon) -> int:
        got = [e for e in mon.epochs if e["chan"] == ch.chan]
        band = int(ch.cfg.get("band", 0))
        s_i, s_q = self.samples[band]
        dones = [d for d in mon.dones if d["chan"] == ch.chan]
        reached = dones[-1]["next_idx"] if dones else ch.start["start_idx"]
        if reached + 8 > len(s_i):
            # The harness reads sample k of the band as stimulus word k mod its length.
            reps = (reached + 8) // len(s_i) + 1
            s_i, s_q = np.tile(s_i, reps), np.tile(s_q, reps)
        shadows = [(0, ch.shadow)] + self.commit_epochs(ch, mon)
        want = self.model.run_channel(s_i, s_q, ch.cfg, ch.start, shadows, self.profiles,
                                      ch.mcode, n_epochs=len(got) + 1, chan=ch.chan,
                                      overrun_idx=ch.overrun_idx,
                                      loop_updates=ch.loop_updates or None)
        closed = [w for w in want if w["end_idx"] <= reached]
        assert len(got) == len(closed), \
            f"channel {ch.chan}: {len(got)} epoch outputs, the model closes {len(closed)} " \
            f"epochs up to read index {reached}; ends {[g['end_idx'] for g in got]}, model " \
            f"{[w['end_idx'] for w in want]}"
        assert len(got) >= ch.min_epochs, \
            f"channel {ch.chan}: only {len(got)} epochs (test needs {ch.min_epochs})"
        for e, (g, w) in enumerate(zip(got, want)):
            for name in FIELDS:
                assert g[name] == w[name], \
                    f"channel {ch.chan} epoch {e}: {name} = {g[name]}, model {w[name]}"
            assert g["band"] == band, \
                f"channel {ch.chan} epoch {e}: band {g['band']}, the channel reads band {band}"
            assert g["flags_word"] == w["flags"], \
                f"channel {ch.chan} epoch {e}: flags {g['flags']} ({g['flags_word']:#x}), " \
                f"model {w['flags']:#x}"
        # Time tags strictly increasing and contiguous.
        for a, b in zip(got, got[1:]):
            assert b["start_idx"] > a["start_idx"], f"channel {ch.chan}: time tag went back"
            assert b["start_idx"] == a["end_idx"], f"channel {ch.chan}: epochs not contiguous"
        return len(got)
