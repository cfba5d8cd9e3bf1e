"""Signal of the pre-integration loss checks: GPS L1 C/A satellites whose carrier the lane's
NCO follows exactly, in a little noise, quantized to the stored sample levels; and the lane
channel that tracks each, with its prompt finger on tap 0.

Satellite k has its code phase (t_k + (n - n_k) R / 2^32) chips at band sample n and the carrier
phase (phase_k + (n - n_k) rate_k) / 2^32 cycles (integers modulo 2^32), so a channel started
at n_k with chip 0, fraction 0, that phase and those words is aligned with it in code and
carrier. The sum is scaled, given complex Gaussian noise and rounded to the nearest odd level
within +-(2^(B-1) - 1). The satellite code comes from acg_indep (its own C/A generator); the
channel's register settings from acg_model (the lane's configuration).
"""

from __future__ import annotations

import numpy as np

import env.lane.lane_model_path  # noqa: F401  (puts dv/model on sys.path)
from acg_indep import gps_ca_code
from acg_indep.preint_float import carrier_phase
from acg_model.codes import gps_ca_gen_cfg, make_chan_cfg

CODE_RATE = 1 << 30          # 1/4 chip per sample: 4,092 samples per C/A period


class PreintSat:
    def __init__(self, prn: int, start_idx: int, carr_phase: int, carr_rate: int):
        self.prn = prn
        self.start_idx = start_idx
        self.carr_phase = carr_phase & 0xFFFF_FFFF
        self.carr_rate = carr_rate           # signed

    def replica(self, n_total: int) -> np.ndarray:
        """+-1 prompt code at every band sample 0 .. n_total-1 (chip 0 at start_idx)."""
        chips = gps_ca_code(self.prn).astype(np.int64)
        n = np.arange(n_total, dtype=np.int64) - self.start_idx
        chip = ((n * CODE_RATE) >> 32) % len(chips)
        return 1.0 - 2.0 * chips[chip]

    def theta(self, n_total: int) -> np.ndarray:
        n = np.arange(n_total, dtype=np.int64) - self.start_idx
        return carrier_phase(self.carr_phase, self.carr_rate, n)

    def channel(self, chan: int = 0):
        """(chan_cfg_t, chan_start_t, chan_shadow_t) of the lane channel aligned with it."""
        cfg = make_chan_cfg(gps_ca_gen_cfg(self.prn), epoch_periods=1)
        start = {"start_idx": self.start_idx, "code_chip": 0, "code_frac": 0, "sec_idx": 0,
                 "period_idx": 0, "carr_phase": self.carr_phase}
        shadow = {"code_rate": CODE_RATE, "carr_rate": self.carr_rate & 0xFFFF_FFFF,
                  "profile": 0, "tap_spacing": 0}
        return cfg, start, shadow


def composite(sats, n_total: int, comp_bits: int, seed: int):
    """Quantized band samples (i, q: int64) of the satellites in noise."""
    lim = (1 << (comp_bits - 1)) - 1
    amp = 0.5 * lim
    rng = np.random.default_rng(seed)
    x = np.zeros(n_total, dtype=np.complex128)
    for sat in sats:
        x += amp * sat.replica(n_total) * np.exp(2j * np.pi * sat.theta(n_total))
    x += rng.normal(0.0, 0.25 * lim, n_total) + 1j * rng.normal(0.0, 0.25 * lim, n_total)

    def level(v):
        return np.clip(2 * np.floor(v / 2.0) + 1, -lim, lim).astype(np.int64)
    return level(x.real), level(x.imag)


def prompt_profile(num_fingers: int) -> list:
    """Finger 0 the prompt (+1 on tap 0), the others zero."""
    return [[1] + [0] * 15] + [[0] * 16 for _ in range(num_fingers - 1)]
