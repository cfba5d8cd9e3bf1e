"""The carrier phase of a pre-integration window is the phase of its centre sample, against
values worked out by hand (architecture page, "Carrier NCO and mixing").

Wearable (L = 4, N = 16). All replica bits are +1 (both registers start at zero), a finger of
the single weight +1 on tap 0 has F = +1, and the samples are I = +1, Q = 0, so a window of M
samples has u = (M, 0) and adds m = (M c, -M s). The code has 5 chips at 1/4 chip per sample:
epochs of 20 samples, a full window (M = 16: q = 7, r = 1) and a cut one (M = 4: q = 1, r = 1).

Epoch 0, rate R = 2^23, theta(0) = 0xFA000007. Window 0: theta_c = theta(0) + 7 R + R / 2 =
0xFDC00007, k = 63 (COS 63, SIN -3): m = (1008, 48); its first sample would give k = 62
(62, -9). Window 1: theta(16) = 0x02000007 after the wrap, theta_c = + 1.5 R = 0x02C00007,
k = 0 (63, 3): m = (252, -12). Accumulators (1260, 36); the epoch ends at 0x04000007 with one
whole carrier cycle.

Epoch 1, a host commit sets the rate to -1. Window 0: theta_c = 0x04000007 - 7 + floor(-1 / 2)
= 0x04000007 - 8 = 0x03FFFFFF, k = 0: m = (1008, -48); rounding -1/2 towards zero instead would
give 0x04000000, k = 1 (62, 9). Window 1: theta(36) = 0x03FFFFF7, theta_c = 0x03FFFFF5, k = 0:
m = (252, -12). Accumulators (1260, -60); the phase ends at 0x03FFFFF3, still one cycle.
"""

import numpy as np

import acg_model
from acg_model import params


def test_lane_window_centre_phase():
    assert (acg_model.COS_TABLE[[62, 63, 0, 1]].tolist(),
            acg_model.SIN_TABLE[[62, 63, 0, 1]].tolist()) == ([62, 63, 63, 62], [-9, -3, 3, 9])
    cfg = acg_model.make_chan_cfg(None, code_len=5, epoch_periods=1, lfsr_a_len=3,
                                  lfsr_b_len=3, lfsr_a_taps=0b110, lfsr_b_taps=0b101,
                                  lfsr_a_init=0, lfsr_b_init=0)
    start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0xFA00_0007}
    shadow = {"code_rate": 1 << 30, "carr_rate": 1 << 23, "profile": 0, "tap_spacing": 0}
    finger = [1] + [0] * 15
    zero = [0] * 16
    lane = acg_model.LaneModel("wearable")
    assert lane.preint_samples == 16
    s_i = np.ones(40, dtype=np.int64)
    s_q = np.zeros(40, dtype=np.int64)
    outs = lane.run_channel(s_i, s_q, cfg, start, [(0, shadow), (1, {"carr_rate": 0xFFFF_FFFF})],
                            [[finger, zero, zero, zero]], n_epochs=2)
    assert [(o["start_idx"], o["end_idx"]) for o in outs] == [(0, 20), (20, 40)]
    assert outs[0]["acc_i"][0] == 1260 and outs[0]["acc_q"][0] == 36
    assert outs[0]["carr_phase"] == 0x0400_0007 and outs[0]["carr_cycles"] == 1
    assert outs[1]["acc_i"][0] == 1260 and outs[1]["acc_q"][0] == -60
    assert outs[1]["carr_phase"] == 0x03FF_FFF3 and outs[1]["carr_cycles"] == 1
    assert outs[1]["flags"] == params.FLAG_SHADOW_HOST
    assert outs[0]["acc_i"][1:] == [0, 0, 0]
