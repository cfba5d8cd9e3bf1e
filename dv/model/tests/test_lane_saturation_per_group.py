"""Saturation applies once per pre-integration window, to the window's mixed value, not to each
lane group or sample: values worked out by hand.

All replica bits are +1 (both registers start at zero), the carrier is fixed at table entry 0
(c = 63, s = 3) and a finger of weights +2, +2, +2, +2 has F = +8. On the handset (L = 8,
N = 16) a window of sixteen samples at I = +15, Q = 0 has u = (1920, 0) and adds
m = (120960, -5760). The epoch is 1113 chips at 1/256 chip per sample = 284928 samples = 17808
windows: 17753 full +15 windows bring I to 17753 * 120960 = 2147402880; one window of twelve
+15 and four -15 samples adds u = (960, 0), m = (60480, -2880), to 2147463360, 20287 below the
limit; each of the 54 windows after it has eight +15 then eight -15 samples and adds 0.
Saturating per lane group would clamp in the first of them (its first group alone adds 60480);
per window nothing saturates.
"""

import numpy as np

import acg_model
from acg_model import params


def test_lane_saturation_per_window():
    cfg = acg_model.make_chan_cfg(None, code_len=1113, epoch_periods=1, lfsr_a_len=3,
                                  lfsr_b_len=3, lfsr_a_taps=0b110, lfsr_b_taps=0b101,
                                  lfsr_a_init=0, lfsr_b_init=0)
    start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0}
    shadow = {"code_rate": 1 << 24, "carr_rate": 0, "profile": 0, "tap_spacing": 0}
    plus = [2, 2, 2, 2] + [0] * 12
    minus = [-2, -2, -2, -2] + [0] * 12
    full, mixed = 17753, 54
    s_i = np.concatenate((np.full(16 * full, 15), [15] * 12 + [-15] * 4,
                          np.tile([15] * 8 + [-15] * 8, mixed)))
    s_q = np.zeros_like(s_i)
    assert len(s_i) == 1113 * 256
    lane = acg_model.LaneModel("handset", num_fingers=4)
    assert lane.preint_samples == 16
    outs = lane.run_channel(s_i, s_q, cfg, start, [(0, shadow)], [[plus, minus, plus, minus]],
                            n_epochs=1)
    assert len(outs) == 1
    out = outs[0]
    assert out["end_idx"] == 1113 * 256
    assert out["acc_i"] == [2147463360, -2147463360] * 2
    q = full * 5760 + 2880
    assert out["acc_q"] == [-q, q] * 2
    assert not out["flags"] & params.FLAG_ACC_OVERFLOW
