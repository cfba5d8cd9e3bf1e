"""Accumulator saturation, against values worked out by hand from the specification.

Both registers start at zero, so every chip is 0 and every replica bit is +1. With I = +15,
Q = -15, carrier rate 0 and phase 0 (table entry 0: c = 63, s = 3), a finger of weights
+2, +2, +2, +2 has F = +8, so a pre-integration window of 16 samples (handset) gives
u = (1920, -1920) and m = (1920*63 - 1920*3, -1920*63 - 1920*3) = (115200, -126720). The epoch
is 1094 chips at 1/256 chip per sample = 280064 samples = 17504 windows: I reaches
17504 * 115200 = 2016460800, Q would reach -2218106880 and saturates at
-(2^31 - 1). A finger with the opposite weights mirrors both; a finger of zero weights stays
0. The epoch's acc_overflow flag is set, the next epoch (the same input) sets it again.
"""

import numpy as np

import acg_model
from acg_model import params

LIM = 2**31 - 1


def test_lane_saturation():
    cfg = acg_model.make_chan_cfg(None, code_len=1094, epoch_periods=1, lfsr_a_len=5,
                                  lfsr_b_len=5, lfsr_a_taps=0b10100, lfsr_b_taps=0b11000,
                                  lfsr_a_init=0, lfsr_b_init=0)
    start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0}
    shadow = {"code_rate": 1 << 24, "carr_rate": 0, "profile": 0, "tap_spacing": 3}
    plus = [2, 2, 2, 2] + [0] * 12
    minus = [-2, -2, -2, -2] + [0] * 12
    zero = [0] * 16
    profiles = [[plus, minus, zero, [0] * 8 + [2, 0, 2, 0, 2, 0, 2, 0]]]
    n = 2 * 280064
    s_i = np.full(n, 15)
    s_q = np.full(n, -15)
    outs = acg_model.LaneModel("handset", num_fingers=4).run_channel(
        s_i, s_q, cfg, start, [(0, shadow)], profiles, n_epochs=2)
    assert len(outs) == 2
    for e, out in enumerate(outs):
        assert out["start_idx"] == e * 280064 and out["end_idx"] == (e + 1) * 280064
        assert out["acc_i"] == [2016460800, -2016460800, 0, 2016460800]
        assert out["acc_q"] == [-LIM, LIM, 0, -LIM]
        assert out["flags"] & params.FLAG_ACC_OVERFLOW
        assert not out["flags"] & params.FLAG_PARTIAL
