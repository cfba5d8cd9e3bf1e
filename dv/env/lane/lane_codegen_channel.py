"""One channel as the code-generator tests drive it: the reference model's replica generator,
the code state the specification gives at each chip, and the state handed from slot to slot."""

from __future__ import annotations

import numpy as np

import env.lane.lane_model_path  # noqa: F401  (puts dv/model on sys.path)
from acg_model.codegen import ReplicaGen
from env.lane.lane_icd_codes import advance
from env.common.packed_struct import PackedStruct

CODE_NCO = PackedStruct("code_nco_t", [
    ("chip", 14), ("frac", 32), ("lfsr_a", 14), ("lfsr_b", 14), ("lfsr_a_count", 14),
    ("sec_idx", 7), ("period_idx", 8),
])

HISTORY_BITS = 60


def taps_list(mask: int) -> list[int]:
    return [k + 1 for k in range(14) if (mask >> k) & 1]


class CgChannel:
    """A channel of the code generator test.

    cfg: chan_cfg_t fields; start: chan_start_t fields (start_idx unused here); fingers:
    num_fingers lists of 16 weights; code_rate and tap_spacing: the shadow in force;
    mcode: memory-code slots (slot -> chips) for code_src = memory. shadow_changes: list of
    dicts applied one per epoch start after the first (code_rate, tap_spacing, fingers).
    """

    def __init__(self, name, cfg, start, fingers, code_rate, tap_spacing=0, mcode=None,
                 shadow_changes=()):
        self.name = name
        self.cfg = dict(cfg)
        self.fingers = [list(f) for f in fingers]
        self.code_rate = code_rate
        self.tap_spacing = tap_spacing
        self.gen = ReplicaGen(self.cfg, start, {"code_rate": code_rate,
                                                "tap_spacing": tap_spacing}, mcode)
        self.shadow_changes = [dict(c) for c in shadow_changes]
        self.lfsr = self.cfg.get("code_src", 0) == 0
        if self.lfsr:
            self._tables()
        # Code state and history offered at the next slot's preparation.
        self.prep_state = self.spec_state()
        self.prep_history = 0
        self.at_epoch_start = False
        self.runs = []

    def _tables(self):
        n = int(self.cfg["code_len"])
        a_len, b_len = int(self.cfg["lfsr_a_len"]), int(self.cfg["lfsr_b_len"])
        a_taps = taps_list(int(self.cfg["lfsr_a_taps"]))
        b_taps = taps_list(int(self.cfg["lfsr_b_taps"]))
        short = int(self.cfg.get("lfsr_a_short", 0))
        self.a_state = np.zeros(n, dtype=np.int64)
        self.a_count = np.zeros(n, dtype=np.int64)
        self.b_state = np.zeros(n, dtype=np.int64)
        a = int(self.cfg["lfsr_a_init"]) & ((1 << a_len) - 1)
        b = int(self.cfg["lfsr_b_init"]) & ((1 << b_len) - 1)
        count = 0
        for c in range(n):
            if short and count == short:
                a = int(self.cfg["lfsr_a_init"]) & ((1 << a_len) - 1)
                count = 0
            self.a_state[c], self.a_count[c], self.b_state[c] = a, count, b
            a = advance(a_len, a_taps, a, 1)
            b = advance(b_len, b_taps, b, 1)
            count += 1

    def spec_state(self) -> dict:
        """code_nco_t of the model's next sample, with the register states the specification
        gives at that chip (zero for a memory code)."""
        gen = self.gen
        chip = gen.code_chip
        state = {"chip": chip, "frac": gen.code_frac, "sec_idx": gen.sec_idx,
                 "period_idx": gen.period_idx, "lfsr_a": 0, "lfsr_b": 0, "lfsr_a_count": 0}
        if self.lfsr:
            state.update(lfsr_a=int(self.a_state[chip]), lfsr_b=int(self.b_state[chip]),
                         lfsr_a_count=int(self.a_count[chip]))
        return state

    def spec_history(self) -> int:
        """60 replica bits before the model's next sample, bit i = sample n0-1-i."""
        tail = self.gen.tail
        return sum(int(tail[len(tail) - 1 - i]) << i for i in range(HISTORY_BITS))

    def begin_run(self):
        """Take the next shadow change when this run opens an epoch; returns the shadow of the
        run (the model takes it when the run is replayed: use_shadow)."""
        if self.at_epoch_start and self.shadow_changes:
            change = self.shadow_changes.pop(0)
            self.code_rate = change.get("code_rate", self.code_rate)
            self.tap_spacing = change.get("tap_spacing", self.tap_spacing)
            self.fingers = [list(f) for f in change.get("fingers", self.fingers)]
        return self.code_rate, self.tap_spacing, [list(f) for f in self.fingers]

    def use_shadow(self, shadow):
        """Set the model to the shadow a run was prepared with (code_rate, spacing, fingers)."""
        self.code_rate, self.tap_spacing, fingers = shadow
        self.fingers = [list(f) for f in fingers]
        self.gen.apply_shadow({"code_rate": self.code_rate, "tap_spacing": self.tap_spacing})

    def weights(self) -> np.ndarray:
        return np.array(self.fingers, dtype=np.int64)

    def expect_step(self, lane_samples: int) -> dict:
        """Expected outputs of one processed step (the model advances)."""
        to_bnd = self.gen.samples_to_boundary()
        cut = to_bnd is not None and to_bnd <= lane_samples
        n = to_bnd if cut else lane_samples
        rep = self.gen.generate(n, self.weights())
        replica = [int(b) for b in rep["replica"]] + [0] * (lane_samples - n)
        fingers = [[int(v) for v in row] + [0] * (lane_samples - n) for row in rep["fingers"]]
        return {"cut": cut, "cut_samples": n if cut else None, "mask": (1 << n) - 1,
                "replica": replica, "fingers": fingers, "code": [int(b) for b in rep["code"]],
                "boc": [int(b) for b in rep["boc"]], "sec": [int(b) for b in rep["sec"]]}
