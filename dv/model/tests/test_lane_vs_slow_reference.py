"""The model's vectorized lane against the sample-by-sample re-derivation (slow_lane.py): every
field of every epoch output must be equal, over scenarios that cover partial first epochs,
truncated last groups and windows, A short cycles, BOC, secondary codes, memory codes, shadow
commits, loop updates, late updates of a loop-closed channel, carrier wraps in both
directions, overruns inside a window, and pre-integration windows of one, two, four and eight
lane groups with carrier rates at and beyond the residual-carrier limit."""

import numpy as np
import pytest

import acg_model
from acg_model import params
from slow_lane import SlowLane

SCENARIOS = []


def scenario(fn):
    SCENARIOS.append(fn)
    return fn


def random_profiles(rng, num_profiles, num_fingers):
    profiles = []
    for _ in range(num_profiles):
        fingers = []
        for _ in range(num_fingers):
            weights = [0] * 16
            for tap in rng.choice(16, size=int(rng.integers(1, 5)), replace=False):
                weights[int(tap)] = int(rng.choice([-2, -1, 1, 2]))
            fingers.append(weights)
        profiles.append(fingers)
    return profiles


def random_lfsr(rng, a_len, b_len, code_len, short=0):
    return {
        "lfsr_a_len": a_len, "lfsr_a_taps": int(rng.integers(1, 1 << a_len)) | (1 << (a_len - 1)),
        "lfsr_a_init": int(rng.integers(1, 1 << a_len)), "lfsr_a_short": short,
        "lfsr_b_len": b_len, "lfsr_b_taps": int(rng.integers(1, 1 << b_len)) | (1 << (b_len - 1)),
        "lfsr_b_init": int(rng.integers(1, 1 << b_len)), "code_len": code_len,
    }


def shadow(rng, profile=0, spacing=None, rate_lo=0.3, rate_hi=0.625):
    return {
        "code_rate": int(rng.uniform(rate_lo, rate_hi) * 2**32),
        "carr_rate": int(rng.integers(-(1 << 28), 1 << 28)) & 0xFFFFFFFF,
        "profile": profile,
        "tap_spacing": int(rng.integers(0, 4)) if spacing is None else spacing,
    }


def samples(rng, n, comp_bits):
    lim = (1 << (comp_bits - 1)) - 1
    return rng.integers(-lim, lim + 1, n), rng.integers(-lim, lim + 1, n)


@scenario
def lfsr_partial_handset(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 6, 6, 63), epoch_periods=2)
    start = {"start_idx": 37, "code_chip": 17, "code_frac": int(rng.integers(0, 1 << 32)),
             "sec_idx": 0, "period_idx": 1, "carr_phase": int(rng.integers(0, 1 << 32))}
    return dict(acg="handset", cfg=cfg, start=start, shadows=[(0, shadow(rng))], n_epochs=4,
                n_samples=2000)


@scenario
def lfsr_short_boc_secondary_wearable(rng):
    sec = rng.integers(0, 2, 5)
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 5, 7, 40, short=9), sec_chips=sec,
                                  epoch_periods=1, boc_en=1)
    start = {"start_idx": 0, "code_chip": 3, "code_frac": 0, "sec_idx": 3, "period_idx": 0,
             "carr_phase": 0}
    return dict(acg="wearable", cfg=cfg, start=start, shadows=[(0, shadow(rng))], n_epochs=8,
                n_samples=1500)


@scenario
def memory_code_with_secondary(rng):
    mcode = [rng.integers(0, 2, params.MCODE_SLOT_CHIPS).astype(np.uint8) for _ in range(4)]
    cfg = acg_model.make_chan_cfg(None, sec_chips=[1, 0, 1], code_src=1, mcode_slot=2,
                                  code_len=100, epoch_periods=3, boc_en=1)
    start = {"start_idx": 5, "code_chip": 99, "code_frac": 0xFFFF0000, "sec_idx": 1,
             "period_idx": 2, "carr_phase": 0xFFFFFF00}
    return dict(acg="wearable", cfg=cfg, start=start, shadows=[(0, shadow(rng, profile=3))],
                n_epochs=3, n_samples=3200, mcode=mcode)


@scenario
def shadows_loop_updates_and_late(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 4, 5, 30), epoch_periods=1, loop_closed=1)
    start = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 12345}
    shadows = [
        (0, shadow(rng, profile=0)),
        (0, {"carr_rate": 0x7000_0000}),              # a commit while starting
        (1, shadow(rng, profile=5, spacing=1)),
        (2, {"tap_spacing": 3}),
        (3, shadow(rng, profile=2)),                  # overrides the loop update for B_3
        (6, {"profile": 7}),                          # overrides the loop update for B_6
    ]
    loop = [(3, {"code_rate": 0x6000_0000, "carr_rate": 0x100}),
            (4, {"code_rate": 0x5000_0000, "carr_rate": 0xFFFF_0000}),
            (5, {"code_rate": 0x4000_0000, "carr_rate": 0x0}),
            (6, {"code_rate": 0x3000_0000, "carr_rate": 0x0}),
            (7, {"code_rate": 0x7000_0000, "carr_rate": 0x8000_0000})]
    return dict(acg="handset", cfg=cfg, start=start, shadows=shadows, n_epochs=9,
                n_samples=2000, loop_updates=loop, late_epochs=[5])


@scenario
def boundary_start_negative_carrier(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 8, 8, 50), epoch_periods=2)
    start = {"start_idx": 16, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 100}
    sh = shadow(rng)
    sh["carr_rate"] = (-(1 << 30) - 12345) & 0xFFFFFFFF
    return dict(acg="handset", cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=3,
                n_samples=1100)


@scenario
def period_start_inside_epoch(rng):
    # Code phase zero but period 1 of 3: not a boundary, so the first epoch is partial.
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 6, 9, 45), epoch_periods=3)
    start = {"start_idx": 8, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 1,
             "carr_phase": 0}
    return dict(acg="wearable", cfg=cfg, start=start, shadows=[(0, shadow(rng))], n_epochs=3,
                n_samples=1500)


@scenario
def overrun_in_third_epoch(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 7, 7, 60), epoch_periods=1)
    start = {"start_idx": 3, "code_chip": 10, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0}
    sh = {"code_rate": 0x8000_0000, "carr_rate": 0x0100_0000, "profile": 1, "tap_spacing": 0}
    # Epoch 0 ends at 3 + 100, epoch 1 at 223; the overrun group starts 5 groups into epoch 2.
    return dict(acg="handset", cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=5,
                n_samples=600, overrun_idx=223 + 5 * 8, expect_epochs=3)


@scenario
def overrun_at_start(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 7, 7, 60), epoch_periods=1)
    start = {"start_idx": 64, "code_chip": 1, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 7}
    return dict(acg="wearable", cfg=cfg, start=start, shadows=[(0, shadow(rng))], n_epochs=2,
                n_samples=300, overrun_idx=64, expect_epochs=1)


@scenario
def gps_ca_code_two_epochs(rng):
    cfg = acg_model.make_chan_cfg(acg_model.gps_ca_gen_cfg(5), epoch_periods=1)
    start = {"start_idx": 0, "code_chip": 1000, "code_frac": 1 << 31, "sec_idx": 0,
             "period_idx": 0, "carr_phase": 0}
    sh = {"code_rate": 0x8000_0000 + 1234, "carr_rate": 0x0040_0000, "profile": 0,
          "tap_spacing": 1}
    return dict(acg="handset", cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=2,
                n_samples=4200)


@scenario
def code_rate_max(rng):
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 5, 5, 31), epoch_periods=4)
    start = {"start_idx": 2, "code_chip": 30, "code_frac": 0xFFFFFFFF, "sec_idx": 0,
             "period_idx": 3, "carr_phase": 0x80000000}
    sh = {"code_rate": params.CODE_RATE_MAX, "carr_rate": 0x7FFFFFFF, "profile": 2,
          "tap_spacing": 2}
    return dict(acg="handset", cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=3,
                n_samples=800)


@scenario
def window_of_one_group_handset(rng):
    # N = L = 8 (W = 1): every lane group is a window; odd epoch lengths cut the last one.
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 6, 7, 37), epoch_periods=1)
    start = {"start_idx": 11, "code_chip": 5, "code_frac": 0x1234_5678, "sec_idx": 0,
             "period_idx": 0, "carr_phase": 0xC000_0000}
    sh = {"code_rate": 0x5555_5555, "carr_rate": (1 << 26) - 1, "profile": 1, "tap_spacing": 0}
    return dict(acg="handset", preint=8, cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=5,
                n_samples=700)


@scenario
def window_of_four_groups_handset(rng):
    # N = 32 at L = 8 (W = 4), a negative rate at the limit 2^32 / (8 N), an overrun mid-window.
    # 132 chips at 3/8 chip per sample: epochs of 352 samples, the first (from chip 3) of 344.
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 9, 9, 132), epoch_periods=1)
    start = {"start_idx": 40, "code_chip": 3, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0x0000_0100}
    sh = {"code_rate": 0x6000_0000, "carr_rate": (-(1 << 24)) & 0xFFFFFFFF, "profile": 0,
          "tap_spacing": 1}
    return dict(acg="handset", preint=32, cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=4,
                n_samples=1800, overrun_idx=40 + 344 + 352 + 13 * 8, expect_epochs=3)


@scenario
def window_of_one_group_wearable(rng):
    # N = L = 4 (W = 1) with a carrier far above the limit (every window sees a large turn).
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 5, 6, 23), epoch_periods=2, boc_en=1)
    start = {"start_idx": 0, "code_chip": 7, "code_frac": 0, "sec_idx": 0, "period_idx": 1,
             "carr_phase": 0x8000_0000}
    sh = {"code_rate": 0x3000_0000, "carr_rate": 0x2345_6789, "profile": 2, "tap_spacing": 3}
    return dict(acg="wearable", preint=4, cfg=cfg, start=start, shadows=[(0, sh)], n_epochs=4,
                n_samples=900)


@scenario
def window_of_four_groups_wearable_odd_rate(rng):
    # N = 16 at L = 4 (W = 4), odd negative rates (floor(rate / 2) rounds towards minus
    # infinity), host commits and loop updates changing the rate between epochs.
    cfg = acg_model.make_chan_cfg(random_lfsr(rng, 7, 5, 29), epoch_periods=1, loop_closed=1)
    start = {"start_idx": 6, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
             "carr_phase": 0xFFFF_FFFF}
    sh = {"code_rate": 0x4444_4444, "carr_rate": (-(1 << 25) + 1) & 0xFFFFFFFF, "profile": 1,
          "tap_spacing": 0}
    shadows = [(0, sh), (3, {"carr_rate": (-12345) & 0xFFFFFFFF})]
    loop = [(2, {"code_rate": 0x4000_0001, "carr_rate": (-(1 << 25) - 1) & 0xFFFFFFFF}),
            (5, {"code_rate": 0x4100_0000, "carr_rate": 0x01FF_FFFF}),
            (6, {"code_rate": 0x4200_0000, "carr_rate": 0x0000_0003})]
    return dict(acg="wearable", preint=16, cfg=cfg, start=start, shadows=shadows, n_epochs=8,
                n_samples=1300, loop_updates=loop, late_epochs=[6])


@pytest.mark.parametrize("build", SCENARIOS, ids=[f.__name__ for f in SCENARIOS])
def test_lane_matches_slow_reference(build):
    rng = np.random.default_rng(1000 + SCENARIOS.index(build))
    sc = build(rng)
    acg = dict(params.CONFIGS[sc["acg"]], preint_samples=sc.get("preint", 16))
    nf = acg["num_fingers"]
    profiles = random_profiles(rng, acg["num_profiles"], nf)
    s_i, s_q = samples(rng, sc["n_samples"], acg["sbuf_comp_bits"])
    kwargs = {k: sc[k] for k in ("loop_updates", "late_epochs", "overrun_idx") if k in sc}
    model = acg_model.LaneModel(acg, loop_present=True).run_channel(
        s_i, s_q, sc["cfg"], sc["start"], sc["shadows"], profiles, sc.get("mcode"),
        sc["n_epochs"], **kwargs)
    ref = SlowLane(acg["lane_samples"], nf, acg["preint_samples"]).run(
        s_i.tolist(), s_q.tolist(), sc["cfg"], sc["start"], sc["shadows"], profiles,
        sc.get("mcode"), sc["n_epochs"], loop_updates=kwargs.get("loop_updates", ()),
        late_epochs=kwargs.get("late_epochs", ()), overrun_idx=kwargs.get("overrun_idx"))
    assert len(ref) == sc.get("expect_epochs", sc["n_epochs"])
    assert len(model) == len(ref)
    for m, r in zip(model, ref):
        assert m == r
