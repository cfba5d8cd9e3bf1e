"""The vectorized lane against the slow re-derivation over random channels: random register
settings or memory codes, secondary codes, BOC, start phases, rates, profiles, tap spacings,
both configurations with every legal pre-integration window length, loop-closed channels, and
host commits, loop updates and late loop updates at random boundaries."""

import numpy as np
import pytest

import acg_model
from acg_model import params
from slow_lane import SlowLane


def random_weights(rng):
    weights = [0] * 16
    for tap in rng.choice(16, size=int(rng.integers(0, 5)), replace=False):
        weights[int(tap)] = int(rng.choice([-2, -1, 1, 2]))
    return weights


def random_shadow(rng, num_profiles):
    return {"code_rate": int(rng.integers(int(0.2 * 2**32), params.CODE_RATE_MAX + 1)),
            "carr_rate": int(rng.integers(0, 1 << 32)),
            "profile": int(rng.integers(0, num_profiles)),
            "tap_spacing": int(rng.integers(0, 4))}


@pytest.mark.parametrize("seed", range(40))
def test_lane_random_sweep(seed):
    rng = np.random.default_rng(5000 + seed)
    acg = dict(params.CONFIGS["handset" if seed % 2 else "wearable"])
    nf = acg["num_fingers"]
    # N = L * W, W a power of two from 1 to num_fingers.
    acg["preint_samples"] = acg["lane_samples"] * int(rng.choice([w for w in (1, 2, 4, 8)
                                                                  if w <= nf]))
    code_len = int(rng.integers(2, 120))
    mcode = None
    fields = {"code_len": code_len, "epoch_periods": int(rng.integers(1, 4)),
              "boc_en": int(rng.integers(0, 2)), "loop_closed": int(rng.integers(0, 2))}
    if rng.integers(0, 3) == 0:
        fields.update(code_src=1, mcode_slot=int(rng.integers(0, acg["mcode_slots"])))
        mcode = [rng.integers(0, 2, 4096).astype(np.uint8) for _ in range(acg["mcode_slots"])]
    else:
        for reg in ("a", "b"):
            length = int(rng.integers(2, 15))
            fields[f"lfsr_{reg}_len"] = length
            fields[f"lfsr_{reg}_taps"] = int(rng.integers(0, 1 << length))
            fields[f"lfsr_{reg}_init"] = int(rng.integers(0, 1 << length))
        fields["lfsr_a_short"] = int(rng.choice([0, int(rng.integers(1, 50))]))
    sec = rng.integers(0, 2, int(rng.integers(0, 9))) if rng.integers(0, 2) else None
    cfg = acg_model.make_chan_cfg(None, sec_chips=sec, **fields)
    at_boundary = rng.integers(0, 4) == 0
    start = {"start_idx": int(rng.integers(0, 40)),
             "code_chip": 0 if at_boundary else int(rng.integers(0, code_len)),
             "code_frac": 0 if at_boundary else int(rng.integers(0, 1 << 32)),
             "sec_idx": int(rng.integers(0, len(sec))) if sec is not None and len(sec) > 1 else 0,
             "period_idx": 0 if at_boundary else int(rng.integers(0, fields["epoch_periods"])),
             "carr_phase": int(rng.integers(0, 1 << 32))}
    shadows = [(0, random_shadow(rng, acg["num_profiles"]))]
    for epoch in sorted(set(int(e) for e in rng.integers(0, 8, 3))):
        shadows.append((epoch, random_shadow(rng, acg["num_profiles"])))
    loops = [(int(e), {"code_rate": int(rng.integers(int(0.2 * 2**32), params.CODE_RATE_MAX)),
                       "carr_rate": int(rng.integers(0, 1 << 32))})
             for e in sorted(set(int(e) for e in rng.integers(1, 8, 3)))]
    late = sorted(set(int(e) for e in rng.integers(1, 8, 2)))
    profiles = [[random_weights(rng) for _ in range(nf)] for _ in range(acg["num_profiles"])]
    lim = (1 << (acg["sbuf_comp_bits"] - 1)) - 1
    n = 6000
    s_i = rng.integers(-lim, lim + 1, n)
    s_q = rng.integers(-lim, lim + 1, n)
    n_epochs = 8
    model = acg_model.LaneModel(acg, loop_present=True).run_channel(
        s_i, s_q, cfg, start, shadows, profiles, mcode, n_epochs, loop_updates=loops,
        late_epochs=late)
    ref = SlowLane(acg["lane_samples"], nf, acg["preint_samples"]).run(
        s_i.tolist(), s_q.tolist(), cfg, start, shadows, profiles, mcode, n_epochs,
        loop_updates=loops, late_epochs=late)
    assert len(ref) >= 3
    assert model == ref
